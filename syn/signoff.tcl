# Mahina-LEC layout sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(REPORTS_DIR)/signoff.rpt
close [open $report_file w]

proc report_line { text } {
  global report_file
  set stream [open $report_file a]
  puts $stream $text
  close $stream
}

report_line "design $::env(DESIGN_NAME)"
report_line "parameters {[env_var_or_empty VERILOG_TOP_PARAMS]}"

# Time the routed design with extracted parasitics
set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  puts "signoff: reading $spef"
  read_spef $spef
  report_line "parasitics spef"
} else {
  puts "signoff: no SPEF, estimating parasitics from the global route"
  estimate_parasitics -global_routing
  report_line "parasitics global_route"
}

# Count cells and macros and their area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set physical 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macros
    set area [expr { $area + $inst_area }]
  } elseif { [$master getType] eq "CORE" } {
    incr cells
    set area [expr { $area + $inst_area }]
  } else {
    incr physical
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
set utilization [expr { 100.0 * $area / $core_area }]
puts [format "signoff: %d cells, %d macros, %d physical-only cells, %.1f um2, %.1f%% of the core" \
  $cells $macros $physical $area $utilization]
report_line "cells $cells"
report_line "macros $macros"
report_line "physical_cells $physical"
report_line [format "area_um2 %.1f" $area]
report_line [format "utilization_percent %.1f" $utilization]

# Count routed and unrouted signal nets
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terminals [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terminals < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "signoff: $nets signal nets, $unrouted unrouted"
report_line "signal_nets $nets"
report_line "unrouted_nets $unrouted"

# Find the worst setup and hold slack of every corner
foreach name $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "signoff: $check slack at corner $name"
    set path_ends [find_timing_paths -path_delay $delay -corner $name \
      -group_path_count 10000000 -endpoint_path_count 1]
    set worst ""
    set worst_pin ""
    set failing 0
    foreach path_end $path_ends {
      set slack [sta::time_sta_ui [$path_end slack]]
      if { $slack < 0 } {
        incr failing
      }
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
        set worst_pin [get_full_name [$path_end pin]]
      }
    }
    if { $worst eq "" } {
      error "no $check paths at corner $name"
    }
    report_line [format "slack %s %s %.1f endpoints %d failing %d worst_endpoint %s" \
      $name $check $worst [llength $path_ends] $failing $worst_pin]
  }
}

# Append the clock latency, the worst paths and the constraint check
foreach name $::env(CORNERS) {
  report_line "\nClock latency at corner $name"
  report_clock_latency -scenes $name >> $report_file
  report_line "\nWorst setup path at corner $name"
  report_checks -path_delay max -corner $name -fields {fanout cap slew} -digits 1 >> $report_file
  report_line "\nWorst hold path at corner $name"
  report_checks -path_delay min -corner $name -fields {fanout cap slew} -digits 1 >> $report_file
}
report_line "\nConstraint check"
check_setup -verbose >> $report_file
report_line "end of report"
puts "signoff: wrote $report_file"
