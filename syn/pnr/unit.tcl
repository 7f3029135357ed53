# Yosys script of make pnr: takes one unit out of the hierarchical gate-level netlist of the
# whole top (make synth keeps the unit-sized modules), so that the unit is laid out with the
# parameters of the configuration and is the same logic as in the top.
# Environment: ERS_NETLIST (the top's netlist), ERS_UNIT (the unit's module, e.g. ers_enc),
# ERS_UNIT_NETLIST (the netlist written). The synthesized module of the unit instance
# u_<unit> of ers_top is named "<unit>$ers_top.u_<unit>"; it becomes the top, under the name
# of the unit, with its submodules. ERS_UNIT = ers_top takes the top's own logic instead: the
# module ers_top with every unit instance cut out, each pin of a unit becoming a port of the
# top named "u_<unit>.<pin>" (an input where the unit drives the net), the units' clock pins
# left out (the clock tree of the assembled design reaches them). Library cells stay instances
# of undefined modules.
yosys -import
set netlist $::env(ERS_NETLIST)
set unit $::env(ERS_UNIT)
set inst "u_[string range $unit 4 end]"
set module "${unit}\$ers_top.${inst}"
if { $unit eq "ers_top" } {
  set module ers_top
} else {
  set fd [open $netlist r]
  set text [read $fd]
  close $fd
  if { [string first "module \\$module" $text] < 0 } {
    puts "unit.tcl: no module $module in $netlist (the unit was not kept as a module)"
    exit 1
  }
  unset text
}

read_verilog -noblackbox $netlist
hierarchy -top "\\$module"
if { $unit eq "ers_top" } {
  set units [tee -q -s result.string select -list "ers_top/t:*\$ers_top.u_*"]
  if { [llength $units] == 0 } {
    puts "unit.tcl: no unit instance in ers_top of $netlist"
    exit 1
  }
  expose -evert {*}$units
  delete ers_top/w:u_*.clk ers_top/w:u_*.core_clk ers_top/w:u_*.reg_clk
  # The unit modules go with their instances; as at the end of the flow's synthesis, the nets
  # between two ports get a buffer each and constants a tie cell.
  hierarchy -top ers_top
  splitnets
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  insbuf -buf BUFx2_ASAP7_75t_R A Y
} else {
  yosys rename "\\$module" $unit
}
write_verilog -noattr -nohex -nodec $::env(ERS_UNIT_NETLIST)
