# Elaboration check: read one configuration with read_slang, then fail on any latch,
# combinational loop, undriven net or net with several drivers.

set cfg [lindex $argv 0]
set top [lindex $argv 1]
# The datapath unrolls its GF multipliers in procedural loops (the encoder's P x 2*T_MAX matrix
# alone needs some 16,000 iterations), above slang's default limit of 4,000 per block.
yosys read_slang -F rtl/cfg/$cfg.f --top $top --unroll-limit 1000000 --no-proc
yosys hierarchy -check -top $top
# The processes are converted here (--no-proc above) without proc_prune: pruning redundant
# assignments of the large unrolled GF processes takes most of the run time and changes nothing
# that the checks below look at.
foreach pass {proc_clean proc_rmdead proc_init proc_arst proc_rom proc_mux proc_dlatch proc_dff
  proc_memwr proc_clean} {
  yosys $pass
}
yosys opt_expr -keepdc
yosys flatten
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
