# Mahina-LEC timing by unit after synthesis

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set corner WC
set units {u_frame u_mem u_filt u_norm u_dtd u_tone u_nlp u_regs}
set groups [concat $units ports top]
set report_file $::env(REPORTS_DIR)/synth_unit_timing.rpt
close [open $report_file w]

proc report_line { text } {
  global report_file
  set stream [open $report_file a]
  puts $stream $text
  close $stream
}

# Name the group of an endpoint from its first path component
proc endpoint_group { pin } {
  global units
  set name [get_full_name $pin]
  if { [regexp {^([^/.\\]+)[/.\\]} $name match top] && [lsearch -exact $units $top] >= 0 } {
    return $top
  }
  if { [sta::Pin_is_top_level_port $pin] } {
    return ports
  }
  return top
}

# Find the worst path to every endpoint at the slow corner
puts "timing: finding the worst setup path of every endpoint at corner $corner"
set path_ends [find_timing_paths -path_delay max -corner $corner \
  -group_path_count 10000000 -endpoint_path_count 1]
puts "timing: [llength $path_ends] endpoints"

foreach group $groups {
  set endpoints($group) 0
  set failing($group) 0
  set total_negative($group) 0.0
  set worst($group) ""
  set worst_pin($group) ""
  set internal($group) ""
}

# Sort the endpoints into units
foreach path_end $path_ends {
  set pin [$path_end pin]
  set group [endpoint_group $pin]
  set slack [sta::time_sta_ui [$path_end slack]]
  incr endpoints($group)
  if { $slack < 0 } {
    incr failing($group)
    set total_negative($group) [expr { $total_negative($group) + $slack }]
  }
  if { $worst($group) eq "" || $slack < $worst($group) } {
    set worst($group) $slack
    set worst_pin($group) $pin
  }
}

# Repeat for paths launched by flops and macros, which leaves out the port
# budgets and shows the logic depth inside the units.
puts "timing: finding the worst path from a flop or macro to every endpoint"
set macros [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
set launch_pins [concat [all_registers -clock_pins] \
  [get_pins -of_objects $macros -filter "direction == input && name == clk"]]
set internal_ends [find_timing_paths -path_delay max -corner $corner -from $launch_pins \
  -group_path_count 10000000 -endpoint_path_count 1]

# Keep the worst bit of every register bus
set register_slacks [dict create]
foreach path_end $internal_ends {
  set pin [$path_end pin]
  set group [endpoint_group $pin]
  set slack [sta::time_sta_ui [$path_end slack]]
  if { $internal($group) eq "" || $slack < $internal($group) } {
    set internal($group) $slack
  }
  regsub -all {\\?\[[0-9]+\\?\]} [get_full_name $pin] {} register
  if { ![dict exists $register_slacks $register] ||
       $slack < [lindex [dict get $register_slacks $register] 0] } {
    dict set register_slacks $register [list $slack $pin]
  }
}

# Write the unit table
report_line "Setup slack by unit of the endpoint, corner $corner, times in ps"
report_line ""
report_line [format "%-8s %10s %10s %10s %12s %10s  %s" unit endpoints failing worst tns \
  internal worst_endpoint]
foreach group $groups {
  if { $endpoints($group) == 0 } {
    continue
  }
  if { $internal($group) eq "" } {
    set internal_text -
  } else {
    set internal_text [format "%.1f" $internal($group)]
  }
  report_line [format "%-8s %10d %10d %10.1f %12.1f %10s  %s" $group $endpoints($group) \
    $failing($group) $worst($group) $total_negative($group) $internal_text \
    [get_full_name $worst_pin($group)]]
}
report_line "end of unit table"

# Append the worst path of each unit
foreach group $groups {
  if { $worst_pin($group) ne "" } {
    puts "timing: worst path of $group"
    report_line "\nWorst path of $group"
    report_checks -path_delay max -corner $corner -to $worst_pin($group) \
      -fields {fanout cap slew} -digits 1 >> $report_file
  }
}

# Append the ten worst endpoints
puts "timing: ten worst endpoints"
report_line "\nTen worst endpoints"
report_checks -path_delay max -corner $corner -group_path_count 10 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report_file

# Append the ten worst registers, one path from a flop or macro each
puts "timing: ten worst registers"
report_line "\nTen worst registers"
set register_list [lsort -real -index 0 [dict values $register_slacks]]
foreach entry [lrange $register_list 0 9] {
  report_checks -path_delay max -corner $corner -from $launch_pins -to [lindex $entry 1] \
    -fields {fanout cap slew} -digits 1 >> $report_file
}

# Check the constraints for missing delays and unclocked flops
report_line "\nConstraint check"
check_setup -verbose >> $report_file
puts "timing: wrote $report_file"
