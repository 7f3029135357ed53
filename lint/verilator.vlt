`verilator_config
// Waivers for Verilator -Wall, each with its reason.

// The packages define the complete set of field constants, codes and register offsets of the
// specification; each configuration and unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*ers_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*ers_reg_pkg.sv"

// AXI4-Lite AWPROT/ARPROT: the register block treats every access alike (no secure or
// privileged registers), so the protection bits are accepted and ignored.
lint_off -rule UNUSEDSIGNAL -file "*ers_top.sv" -match "*s_axil_awprot*"
lint_off -rule UNUSEDSIGNAL -file "*ers_top.sv" -match "*s_axil_arprot*"

// The response crossing of the register bridge is always free when the core side answers
// (one access in flight); its ready output is checked by the bound checker, not used.
lint_off -rule UNUSEDSIGNAL -file "*ers_regs_axil.sv" -match "*rsp_cdc_free*"
