`verilator_config

// Packages hold the named widths and fields of every interface. A constant that no unit of
// one build reads costs nothing in hardware.
lint_off -rule UNUSEDPARAM -file "*rtl/orw*_pkg.sv"

// Helper functions in packages take a whole packed struct and read only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/orw*_pkg.sv" -match "Bits of function variable are not used*"

// Checkers sample the asynchronous reset in disable iff, which is the intended use.
lint_off -rule SYNCASYNCNET -file "*rtl/chk/*"

// The collectors do not yet read the arbiter's hold, so a squashed request on the port is not
// yet kept by its collector.
lint_off -rule UNUSEDSIGNAL -file "*rtl/orw_top.sv" -match "*'arb_collect_hold'*"
