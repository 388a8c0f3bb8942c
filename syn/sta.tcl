set unit $::env(UNIT)
set out $::env(OUT)
set period 1875

foreach lib [lsort [glob $out/lib/*.lib]] {
  read_liberty $lib
}
foreach lib $::env(MACRO_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $unit

# a module without i_clk is timed against a virtual clock
set clock_port [get_ports -quiet i_clk]
if {[llength $clock_port]} {
  create_clock -name clk -period $period $clock_port
} else {
  create_clock -name clk -period $period
}
set data_inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay [expr {0.2 * $period}] -clock clk $data_inputs
set_output_delay [expr {0.2 * $period}] -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset is not buffered before placement, so its fanout would hide the
# data paths. The flow times it after buffering.
set resets [get_ports -quiet *rst_n*]
if {[llength $resets]} {
  set_false_path -from $resets
}

set report [open $out/timing.txt w]
puts $report "worst slack max [sta::format_time [sta::worst_slack_cmd max] 1]"
close $report
report_checks -path_delay max -digits 1 -fields {fanout cap slew} >> $out/timing.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format summary >> $out/timing.txt

# Worst slack, endpoint count and failing endpoints of every instance,
# counting the endpoints of the instances below it. The first row, with an
# empty name, is the whole netlist.
set units [dict create]
foreach pin [sta::endpoints] {
  set slack [sta::endpoint_slack $pin clk max]
  if {$slack eq "Inf" || $slack eq "-Inf"} {
    continue
  }
  set name [get_full_name $pin]
  set path [lrange [split $name /] 0 end-2]
  set instances [list {}]
  for {set depth 1} {$depth <= [llength $path]} {incr depth} {
    lappend instances [join [lrange $path 0 [expr {$depth - 1}]] /]
  }
  foreach instance $instances {
    if {[dict exists $units $instance]} {
      lassign [dict get $units $instance] worst worst_pin count failing
    } else {
      lassign [list $slack $name 0 0] worst worst_pin count failing
    }
    incr count
    if {$slack < 0} {
      incr failing
    }
    if {$slack < $worst} {
      set worst $slack
      set worst_pin $name
    }
    dict set units $instance [list $worst $worst_pin $count $failing]
  }
}
# an endpoint with the net its cell drives, which keeps the register's name
proc register_name {pin_name} {
  set pin [get_pins -quiet $pin_name]
  if {![llength $pin]} {
    return $pin_name
  }
  set cell [get_cells -of_objects $pin]
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net]} {
      return "$pin_name ([get_full_name $net])"
    }
  }
  return $pin_name
}

set report [open $out/units.txt w]
puts $report "instance\tworst slack\tendpoints\tfailing\tworst endpoint"
foreach instance [lsort [dict keys $units]] {
  lassign [dict get $units $instance] worst worst_pin count failing
  puts $report [format "%s\t%.1f\t%d\t%d\t%s" $instance $worst $count $failing \
    [register_name $worst_pin]]
}
close $report

# the worst path into each unit and each part of a unit
set paths [open $out/unit_paths.txt w]
close $paths
foreach instance [lsort [dict keys $units]] {
  if {$instance eq "" || [llength [split $instance /]] > 2} {
    continue
  }
  set worst_pin [lindex [dict get $units $instance] 1]
  set paths [open $out/unit_paths.txt a]
  puts $paths "instance $instance"
  close $paths
  report_checks -path_delay max -to [get_pins $worst_pin] -digits 1 -fields {fanout cap slew} \
    >> $out/unit_paths.txt
}
