# Yosys script of make pnr: takes one unit out of the hierarchical gate-level netlist of the
# whole top (make synth keeps the unit-sized modules), so that the unit is laid out with the
# parameters of the configuration and is the same logic as in the top.
# Environment: ERS_NETLIST (the top's netlist), ERS_UNIT (the unit's module, e.g. ers_enc),
# ERS_UNIT_NETLIST (the netlist written). The synthesized module of the unit instance
# u_<unit> of ers_top is named "<unit>$ers_top.u_<unit>"; it becomes the top, under the name
# of the unit, with its submodules. Library cells stay instances of undefined modules.
# ERS_UNIT = ers_top takes the top's own logic instead: the module ers_top with every unit
# instance cut out, holding the top's own cells (the reset synchronizers, the forks, gates, and
# a tie cell for a constant on a unit pin, a cell that the assembly needs placed) and the nets
# that reach them. A net of the top with no cell of the top on it (a wire from unit pins or
# ports of ers_top to unit pins or ports, a broadcast among them) is a wire of the assembly
# and no part of the piece. Each unit pin on a net of the top's cells
# becomes a port of the piece named "u_<unit>.<pin>" (an input where the unit drives the net),
# a bus whole: a bus with one bit on such a net keeps its other bits, and the nets of those
# bits with every port on them, as wires through the piece (port, buffer, port). The ports of
# ers_top go the same way. The units' clock pins are left out (the clock tree of the assembled
# design reaches them). The units cut out are listed, a module a line, in units.txt beside
# ERS_UNIT_NETLIST (what syn/pnr/summary.py checks the pieces against).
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
  set cut {}
  foreach name [tee -q -s result.string select -list "ers_top/t:*\$ers_top.u_*" %M] {
    if { [string first / $name] < 0 } {
      lappend cut [lindex [split $name \$] 0]
    }
  }
  set cut [lsort -unique $cut]
  if { [llength $units] == 0 || [llength $cut] == 0 } {
    puts "unit.tcl: no unit instance in ers_top of $netlist"
    exit 1
  }
  expose -evert {*}$units
  delete ers_top/x:u_*.clk ers_top/x:u_*.core_clk ers_top/x:u_*.reg_clk
  # The unit modules go with their instances; as at the end of the flow's synthesis, constants
  # get a tie cell.
  hierarchy -top ers_top
  splitnets
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  # The nets at a cell of the top (one bit each after splitnets) and the ports aliased to them,
  # then the nets and ports aliased to a bit of a port kept, until nothing is added.
  select -set kept ers_top/c:* %x ers_top/w:* %i %a
  set n -1
  while { $n != [llength [tee -q -s result.string select -list @kept]] } {
    set n [llength [tee -q -s result.string select -list @kept]]
    select -set kept @kept ers_top/x:* %i %a @kept %u
  }
  set all [llength [tee -q -s result.string select -list ers_top/x:*]]
  select -set drop ers_top/x:* @kept %d
  set dropped [llength [tee -q -s result.string select -list @drop]]
  if { $dropped > 0 } {
    delete -port @drop
  }
  opt_clean -purge
  # The nets between two ports get a buffer each.
  insbuf -buf BUFx2_ASAP7_75t_R A Y
  set cells [llength [tee -q -s result.string select -list ers_top/c:*]]
  puts "unit.tcl: ers_top: [expr {$all - $dropped}] of $all ports kept (a bus as one),\
    $cells cells, [llength $cut] units cut out"
} else {
  yosys rename "\\$module" $unit
}
write_verilog -noattr -nohex -nodec $::env(ERS_UNIT_NETLIST)
if { $unit eq "ers_top" } {
  set fd [open [file join [file dirname $::env(ERS_UNIT_NETLIST)] units.txt] w]
  puts $fd [join $cut "\n"]
  close $fd
}
