# Yosys script of make pnr: takes one unit out of the hierarchical gate-level netlist of the
# whole top (make synth keeps the unit-sized modules), so that the unit is laid out with the
# parameters of the configuration and is the same logic as in the top.
# Environment: ERS_NETLIST (the top's netlist), ERS_UNIT (the unit's module, e.g. ers_enc),
# ERS_UNIT_NETLIST (the netlist written). The synthesized module of the unit instance
# u_<unit> of ers_top is named "<unit>$ers_top.u_<unit>"; it becomes the top, under the name
# of the unit, with its submodules. Library cells stay instances of undefined modules.
set netlist $::env(ERS_NETLIST)
set unit $::env(ERS_UNIT)
set inst "u_[string range $unit 4 end]"
set module "${unit}\$ers_top.${inst}"

set fd [open $netlist r]
set text [read $fd]
close $fd
if { [string first "module \\$module" $text] < 0 } {
  puts "unit.tcl: no module $module in $netlist (the unit was not kept as a module)"
  exit 1
}
unset text

yosys read_verilog -noblackbox $netlist
yosys hierarchy -top "\\$module"
yosys rename "\\$module" $unit
yosys write_verilog -noattr -nohex -nodec $::env(ERS_UNIT_NETLIST)
