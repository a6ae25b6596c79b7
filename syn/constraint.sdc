# Mahina-LEC timing constraints

# Define the 384 MHz clock in picoseconds
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# Give the feed-through ports their own arrival times
# A few unit outputs follow unit inputs through logic alone, and these nets
# chain across up to three units in one cycle: the idle flags through mh_norm
# and mh_filt to every tail unit, nlp_busy through mh_frame to mh_regs and
# its read data, and the active channel configuration from mh_regs through
# mh_frame and mh_tone. The cycle is split along each chain instead of in
# half, so every feed-through has its own budget in the unit runs. Each value
# is the time, as a fraction of the period, by which the signal is valid at
# the unit boundary. The configuration comes straight from flops.
array set port_arrival {
  cfg_enable 0.30
  cfg_wideband 0.30
  cfg_tone_enable 0.30
  dtd_idle 0.45
  tone_idle 0.45
  nlp_idle 0.45
  nlp_busy 0.30
  rec_ready 0.58
  rec_taken 0.66
  tone_disable 0.45
  tone_nlp_off 0.45
  frame_accept 0.50
  frame_reject 0.50
  engine_busy 0.50
  frame_load_valid 0.50
}

proc port_base_name { port } {
  regsub {\[[0-9]+\]$} [get_name $port] {} name
  return $name
}

# Sort the ports
# The block ports keep their names inside the units, so one set of budgets
# serves mh_lec and every unit as the top. A unit port with any other name
# faces another unit.
set reset_inputs {}
set strobe_inputs {}
set stream_inputs {}
set ready_inputs {}
set apb_inputs {}
set unit_inputs {}
set chain_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if { $name eq "rst_n" } {
    lappend reset_inputs $port
  } elseif { $name eq "frame_strobe" } {
    lappend strobe_inputs $port
  } elseif { [regexp {^s_(rin|sin)_t} $name] } {
    lappend stream_inputs $port
  } elseif { [regexp {^m_(sout|rout)_tready} $name] } {
    lappend ready_inputs $port
  } elseif { [regexp {^s_apb_} $name] } {
    lappend apb_inputs $port
  } elseif { [info exists port_arrival([port_base_name $port])] } {
    lappend chain_inputs $port
  } else {
    lappend unit_inputs $port
  }
}

set ready_outputs {}
set stream_outputs {}
set apb_outputs {}
set irq_outputs {}
set unit_outputs {}
set chain_outputs {}
foreach port [all_outputs] {
  set name [get_name $port]
  if { [regexp {^s_(rin|sin)_tready} $name] } {
    lappend ready_outputs $port
  } elseif { [regexp {^m_(sout|rout)_} $name] } {
    lappend stream_outputs $port
  } elseif { [regexp {^s_apb_} $name] } {
    lappend apb_outputs $port
  } elseif { $name eq "irq" } {
    lappend irq_outputs $port
  } elseif { [info exists port_arrival([port_base_name $port])] } {
    lappend chain_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# Pick the flop that the port budgets are measured from
# Once the clock is propagated, every port budget starts from the clock at this
# flop instead of the ideal edge, because the clock tree of the block is
# balanced. The flops of the neighbouring units and of the integrator then see
# the same clock as the flops of the top, so the two halves of a path between
# units still add up to the period. Any flop serves, and the first by name is
# taken so that runs repeat.
set register_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend register_clock_pins [get_full_name $pin]
}
set reference_pin [get_pins [lindex [lsort $register_clock_pins] 0]]

# Apply a delay to a group only when the top has such ports
proc group_input_delay { min_max delay ports } {
  global reference_pin
  if { [llength $ports] > 0 } {
    set_input_delay -clock clk -reference_pin $reference_pin $min_max $delay $ports
  }
}

proc group_output_delay { min_max delay ports } {
  global reference_pin
  if { [llength $ports] > 0 } {
    set_output_delay -clock clk -reference_pin $reference_pin $min_max $delay $ports
  }
}

# Model the drivers and loads outside the block
# The load is in fF and matches the one the platform gives ABC.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

# Minimum input delays
# Every input is launched by a flop on clk, outside the block or in the
# neighbouring unit. The minimum is the fastest clock-to-output of such a flop
# with a short wire.
group_input_delay -min 25 $reset_inputs
group_input_delay -min 25 $strobe_inputs
group_input_delay -min 25 $stream_inputs
group_input_delay -min 25 $ready_inputs
group_input_delay -min 25 $apb_inputs
group_input_delay -min 25 $unit_inputs
group_input_delay -min 25 $chain_inputs

# Maximum input delays
# The integrator delivers rst_n from its own reset synchronizer through a
# buffered reset tree, and the flow's repair step buffers the net again inside
# the block. The strobe comes registered from the PCM highway framer. Both
# cross the SoC, so they get 30 percent of the cycle, the same as the stream
# and APB inputs from registers in the sample interface and the APB bridge.
group_input_delay -max [expr {0.30 * $clk_period}] $reset_inputs
group_input_delay -max [expr {0.30 * $clk_period}] $strobe_inputs
group_input_delay -max [expr {0.30 * $clk_period}] $stream_inputs
group_input_delay -max [expr {0.30 * $clk_period}] $apb_inputs

# A sink may drive tready from its FIFO state through logic, so it gets half
# the cycle.
group_input_delay -max [expr {0.50 * $clk_period}] $ready_inputs

# A path between two units is split in half at the unit boundary. The driving
# unit is held to half the cycle by its output delay below, so the receiving
# unit may assume the signal arrives half a cycle after the edge.
group_input_delay -max [expr {0.50 * $clk_period}] $unit_inputs

# A feed-through input arrives at its own time from the table above.
foreach port $chain_inputs {
  group_input_delay -max [expr {$port_arrival([port_base_name $port]) * $clk_period}] $port
}

# Minimum output delays
# Every output is captured by a flop on clk outside the block or in the
# neighbouring unit, whose hold time is covered by the wire to it.
group_output_delay -min 0 $ready_outputs
group_output_delay -min 0 $stream_outputs
group_output_delay -min 0 $apb_outputs
group_output_delay -min 0 $irq_outputs
group_output_delay -min 0 $unit_outputs
group_output_delay -min 0 $chain_outputs

# Maximum output delays
# The tready outputs, s_apb_pready and s_apb_pslverr pass rst_n or psel
# through a gate, so input and output budgets must leave room for it.
group_output_delay -max [expr {0.30 * $clk_period}] $ready_outputs
group_output_delay -max [expr {0.30 * $clk_period}] $apb_outputs

# Stream outputs and irq leave from flops, gated with rst_n, to the packetizer
# and the interrupt controller.
group_output_delay -max [expr {0.30 * $clk_period}] $stream_outputs
group_output_delay -max [expr {0.30 * $clk_period}] $irq_outputs

# The receiving unit gets the other half of the cycle. The two halves add up
# to the whole cycle, so a path that passes both unit checks also meets the
# clock across the boundary.
group_output_delay -max [expr {0.50 * $clk_period}] $unit_outputs

# A feed-through output must be valid at its own time from the table above,
# which leaves the receiving unit the rest of the cycle.
foreach port $chain_outputs {
  group_output_delay -max [expr {(1.0 - $port_arrival([port_base_name $port])) * $clk_period}] \
    $port
}
