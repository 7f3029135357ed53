`verilator_config
// What the top-level benches reach through VPI: the ports of ers_top, nothing inside it (the
// checkers report by $error). Everything else stays private, so that Verilator optimises the
// design as a whole.
public_flat_rw -module "ers_top" -var "core_clk"
public_flat_rw -module "ers_top" -var "core_rst_n"
public_flat_rw -module "ers_top" -var "reg_clk"
public_flat_rw -module "ers_top" -var "reg_rst_n"
public_flat_rw -module "ers_top" -var "m_axi_*"
public_flat_rw -module "ers_top" -var "s_axil_*"
public_flat_rw -module "ers_top" -var "irq_*"
