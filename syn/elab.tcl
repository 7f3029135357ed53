# Elaboration check: read one configuration with read_slang, then fail on any latch,
# combinational loop, undriven net or net with several drivers.

set cfg [lindex $argv 0]
set top [lindex $argv 1]
yosys read_slang -F rtl/cfg/$cfg.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
