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

// The response crossing of the register bridge is free whenever the register file's answer is
// passed on: one access is in flight, both halves of the crossing restart together on either
// reset, and the answer of an access cut by reg_rst is dropped before the crossing. Its ready
// output is asserted by the register block's bound checker, not used by the logic.
lint_off -rule UNUSEDSIGNAL -file "*ers_regs_axil.sv" -match "*rsp_cdc_free*"

// Every interface takes the clock and reset of its domain so that the valid/ready checkers
// bound into the interfaces (dv/sva) can sample them; the RTL units use their own ports.
lint_off -rule UNUSEDSIGNAL -file "*common/ers_*_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*common/ers_*_if.sv" -match "*'rst'*"

// The codeword buffer pairs errata rows and decisions with its codewords by arrival order (the
// Chien search emits them in the order it received codewords); the row index and context are
// carried for the bound checkers, which compare them with the buffer's own order.
lint_off -rule UNUSEDSIGNAL -file "*common/ers_errata_if.sv" -match "*'row'*"
lint_off -rule UNUSEDSIGNAL -file "*common/ers_errata_if.sv" -match "*'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*common/ers_dec_if.sv" -match "*'ctx'*"

// Status records: the reserved bytes are written as zero by the gatherer, which also takes the
// codeword index from the record itself, so the context's index and profile are not read.
lint_off -rule UNUSEDSIGNAL -file "*common/ers_rec_if.sv" -match "*'rec'*"
lint_off -rule UNUSEDSIGNAL -file "*common/ers_rec_if.sv" -match "*'ctx'*"

// The rebuild unit takes n-k from the profile table's nk entry; the k field of the profile
// configuration is not needed there.
lint_off -rule UNUSEDSIGNAL -file "*ers_rbd_const.sv" -match "*'pl_cfg'*"
