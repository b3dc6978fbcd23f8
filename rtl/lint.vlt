`verilator_config

// package constants serve some builds and later units only
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv"

// arbiter index outputs are left open by name where the one-hot grant is enough
lint_off -rule PINCONNECTEMPTY -file "*dcb_fab_out.sv"

// opcode helpers read only the class bits of their argument
lint_off -rule UNUSEDSIGNAL -file "*dcb_pkg.sv"

// channels and parameters of the filter, containment and registers, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*dcb_top.sv"
lint_off -rule UNUSEDPARAM -file "*dcb_top.sv"
lint_off -rule PINCONNECTEMPTY -file "*dcb_top.sv"
lint_off -rule UNUSEDPARAM -file "*dcb_filter_pkg.sv"
