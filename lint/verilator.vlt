// Lint waivers, each with its reason
`verilator_config

// Register offsets, field positions and reset values are shared with the
// testbenches and the register header, so not every one is used by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/wtb_pkg.sv"

// The top leaves unit outputs open where no unit of this release reads them
// (self-test results, the servo inputs of the cross-check, status strobes).
lint_off -rule PINCONNECTEMPTY -file "*rtl/wtb_top.sv"

// Each raw reset pin feeds its own reset synchronizer and, through a level
// synchronizer, tells the other domain that this domain is in reset.
lint_off -rule SYNCASYNCNET -file "*rtl/wtb_top.sv"
