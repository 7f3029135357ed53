`verilator_config
// What the unit bench reaches through VPI: the signals of its top module tb_rbd, nothing inside
// the design under test (the checkers report by $error), so that Verilator optimises the rest.
public_flat_rw -module "tb_rbd" -var "*"
