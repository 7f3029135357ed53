`verilator_config
// Waivers for Verilator -Wall, each with its reason.

// The packages define the complete set of field constants, codes and register offsets of the
// specification; each configuration and unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*/rtl/common/ers_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/common/ers_reg_pkg.sv"
