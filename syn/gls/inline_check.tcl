yosys -import

# Every cell type that the inlined netlist replaced is proved equal to its
# liberty function, so the assignments compute what synthesis mapped.
read_liberty -ignore_miss_func {*}[lsort [glob $::env(LIB_DIR)/*.lib]]
read_verilog $::env(CHECK)

set source [open $::env(CHECK)]
set cells [regexp -all -inline -line {^module gold_(\S+) } [read $source]]
close $source

set proved 0
foreach {line cell} $cells {
  miter -equiv -flatten -make_assert gold_$cell gate_$cell miter_$cell
  sat -verify -prove-asserts miter_$cell
  incr proved
}
if {!$proved} {
  error "no cell type in $::env(CHECK)"
}
puts "inline check: $proved cell types equal to their liberty functions"
