`verilator_config

// package constants are shared by all units and each unit uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/vb_pkg.sv"

// The queue fields and ports match a C++ library word, which the generated
// model renames in its C++ only.
lint_off -rule SYMRSVDWORD -file "*" -match "*C++ common word: 'queue'"
