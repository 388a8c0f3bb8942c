# the flow reads clk_period from this line for the abc delay target
set clk_period 1875
set clock_port [get_ports -quiet i_clk]

# a block without i_clk is timed against a virtual clock
if {[llength $clock_port]} {
  create_clock -name core_clock -period $clk_period $clock_port
} else {
  create_clock -name core_clock -period $clk_period
}

# Inputs without a load have no path and are left out. OpenSTA keeps a tag for
# the delay of every input and looks them up in one hash bucket, so the 11,000
# unused inputs of vb_err would make each timing update take minutes.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  set net [get_nets -quiet [get_full_name $port]]
  if {[llength $net] && [llength [get_pins -quiet -of_objects $net]]} {
    lappend data_inputs $port
  }
}

# The I/O delays start at the clock pin of one flip-flop, so that they include
# the insertion delay of the clock tree at each corner, as the registers
# outside the unit would. From the clock port the minimum input delay would end
# before the clock reached any sink, and every input bit into a RAM macro would
# take a hold buffer.
set flops {}
if {[llength $clock_port]} {
  foreach cell [all_registers -edge_triggered -cells] {
    if {[string match DFF* [get_property $cell ref_name]]} {
      lappend flops [get_full_name $cell]
    }
  }
}
set reference_option {}
if {[llength $flops]} {
  set reference_option [list -reference_pin [get_pins [lindex [lsort $flops] 0]/CLK]]
}
set_input_delay -max [expr {0.20 * $clk_period}] -clock core_clock {*}$reference_option $data_inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock core_clock {*}$reference_option $data_inputs
set_output_delay -max [expr {0.20 * $clk_period}] -clock core_clock {*}$reference_option [all_outputs]
set_output_delay -min [expr {0.05 * $clk_period}] -clock core_clock {*}$reference_option [all_outputs]

# port conditions of syn/sta.tcl
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
