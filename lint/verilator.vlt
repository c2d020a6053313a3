`verilator_config
// Lint waivers for the whole design, one rule per line, each with its reason. Prefer an inline
// lint_off around the smallest region in the source; a waiver lands here only when it applies
// to a whole file or to every configuration.

// The package's width functions take the whole configuration record and read one or two of
// its fields; the other bits of that argument are unused by design.
lint_off -rule UNUSEDSIGNAL -file "rtl/pkg/axl_pkg.sv" -match "*function variable*"

// The package also serves the testbench and the units linted as their own top (the named
// configurations, limits of other units); one configuration's design uses only part of it.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/axl_pkg.sv"

// The reset synchronizer's flops are asynchronously reset and clocked by design; its output is
// the synchronously deasserted reset of the domain. Verilator sees that output used both as a
// reset and, through the assertion macros' disable conditions, as data. Since the output passes
// the scan test-mode bypass multiplexer (rst_no = test_mode_i ? rst_ni : chain), Verilator
// reports the same net under the name of a unit's reset port that reads it, so the rule is
// waived for the domain reset nets by name as well.
lint_off -rule SYNCASYNCNET -file "rtl/common/axl_rst_sync.sv"
lint_off -rule SYNCASYNCNET -file "rtl/*" -match "*Signal flopped as both synchronous and async: '*.rst_ni'*"
