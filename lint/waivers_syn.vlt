`verilator_config

// The synthesis view leaves the assertions out, so the signals and input bits
// that only assertions read are unused there. The simulation view keeps the
// assertions and still checks every unused signal.
lint_off -rule UNUSEDSIGNAL
