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
