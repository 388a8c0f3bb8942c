yosys -import

set unit $::env(UNIT)
set out $::env(OUT)
set libs [lsort [glob $out/lib/*.lib]]
set seq_lib [lsearch -inline -glob $libs *SEQ*]

# cells and macros as black boxes, so that instances of the macros and of
# the clock gate cell resolve and check knows every pin direction
read_liberty -overwrite -lib {*}$libs {*}$::env(MACRO_LIBS)

set slang_args [list --top $unit]
foreach filelist $::env(FILELISTS) {
  lappend slang_args -f $filelist
}
foreach param $::env(PARAMS) {
  lappend slang_args -G $param
}

# A whole build is kept hierarchical, so that the cells of every unit can be
# read off. Resource sharing is left out there because its SAT pass ran for
# over ten minutes on the register block alone.
set hierarchical [expr {[info exists ::env(HIERARCHY)] && $::env(HIERARCHY) ne ""}]
if {$hierarchical} {
  lappend slang_args --keep-hierarchy
}
read_slang {*}$slang_args
hierarchy -top $unit -check

if {$hierarchical} {
  synth -top $unit -noshare
} else {
  synth -top $unit -flatten
}
opt_clean -purge

# the platform keeps fractional drive strengths and scan and clock gate cells
# out of mapping
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
dfflegalize -cell {$_DFF_P_} 01 -cell {$_DFF_N_} 01
dfflibmap -liberty $seq_lib {*}$dont_use
# abc buffers and sizes against the driver and load the flow assumes
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -D 1875 -constr $out/abc.constr -script $::env(ABC_SCRIPT) {*}$liberty_args {*}$dont_use
opt_clean -purge

hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
# ports stay buses, so that a testbench connects to the netlist by name
splitnets
opt_clean -purge

set stat_args $liberty_args
foreach lib $::env(MACRO_LIBS) {
  lappend stat_args -liberty $lib
}
tee -o $out/stat.txt stat -top $unit {*}$stat_args
check -assert
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
