# Mahina-LEC timing constraints

current_design mh_lec

# Define the 384 MHz clock in picoseconds
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# Group the ports
set stream_inputs [get_ports {s_rin_tvalid s_rin_tdata* s_rin_tuser* s_sin_tvalid s_sin_tdata* s_sin_tuser*}]
set ready_inputs [get_ports {m_sout_tready m_rout_tready}]
set apb_inputs [get_ports {s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* s_apb_pwdata*}]
set stream_outputs [get_ports {m_sout_tvalid m_sout_tdata* m_sout_tuser* m_rout_tvalid m_rout_tdata* m_rout_tuser*}]
set apb_outputs [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]

# Model the drivers and loads outside the block
# The load is in fF and matches the one the platform gives ABC.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

# Minimum input delays
# Every input is launched by a flop on clk outside the block. The minimum is
# the fastest clock-to-output of such a flop with a short wire.
set_input_delay -clock clk -min 25 [get_ports rst_n]
set_input_delay -clock clk -min 25 [get_ports frame_strobe]
set_input_delay -clock clk -min 25 $stream_inputs
set_input_delay -clock clk -min 25 $ready_inputs
set_input_delay -clock clk -min 25 $apb_inputs

# Maximum input delays
# The reset comes from the integrator's reset synchronizer and the strobe from
# the PCM highway framer, both registered, with routing across the SoC.
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] [get_ports frame_strobe]

# Stream and APB inputs come from registers in the sample interface and the
# APB bridge.
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $stream_inputs
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $apb_inputs

# A sink may drive tready from its FIFO state through logic, so it gets half
# the cycle.
set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $ready_inputs

# Minimum output delays
# Every output is captured by a flop on clk outside the block, whose hold time
# is covered by the wire to it.
set_output_delay -clock clk -min 0 [get_ports {s_rin_tready s_sin_tready}]
set_output_delay -clock clk -min 0 $stream_outputs
set_output_delay -clock clk -min 0 $apb_outputs
set_output_delay -clock clk -min 0 [get_ports irq]

# Maximum output delays
# The tready outputs, s_apb_pready and s_apb_pslverr pass rst_n or psel
# through a gate, so input and output budgets must leave room for it.
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [get_ports {s_rin_tready s_sin_tready}]
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $apb_outputs

# Stream outputs and irq leave from flops, gated with rst_n, to the packetizer
# and the interrupt controller.
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $stream_outputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [get_ports irq]
