# OpenSTA script of make pnr: the timing budget of every unit pin, from the whole top's timing.
# Reads the libraries (slow corner WC, fast corner BC), the hierarchical netlist of the whole top
# and syn/ers.sdc (the whole top, ideal clocks), and gives each pin p of every unit instance laid
# out on its own (u_<unit>, except the clock pins) a due time t(p), in ps after the ideal edge of
# the pin's clock:
#   t(p) = G + rho * a(p) + W * c(p) + F * (c(p) - 1 at an input, c(p) at an output)
# a(p) is the slow corner's latest arrival (worse of rise and fall) at the leaf pin that drives
# the net of p in the whole top; G is the launching piece's allowance for what its layout adds
# to every launch (the launching flop's clock arrival against the piece's reference flop, its
# clock-to-Q under the real load, its wire to the pin); rho lets each piece's logic grow by that
# factor in its layout (placement, wire, buffers); c(p) is the number of times the paths that
# reach p cross ers_top from unit to unit (a wire, or the top's own logic): 0 at an output that
# the unit's flops launch, 1 + the largest c of the unit outputs that reach an input through
# ers_top (1 where only the top's flops or ports reach it), and at an output that inputs of its
# unit reach through the unit's logic (a feedthrough) the largest c of those inputs; W is the
# allowance at each crossing for the wire between the units and the top's cells on it (the
# wires are in no piece: syn/pnr/unit.tcl). c is counted on the netlist's
# timing graph, from each pin back to the flops and ports of the whole top. The last term gives
# F to each unit that the paths to p pass through from an input to an output (every crossing
# but the last into the unit of p): a piece sees a BUFx2 driving its inputs and 2 fF on its
# outputs, which add to a feedthrough's short path what no share of the whole top's delay
# covers (the monitor's lane and context fields, 33 ps and more of the piece's 48 ps before
# layout, with 39 ps of rho * a).
# The capture margin of p is r(p) - t(p), r(p) = a(p) + slack(p) at the driving leaf pin (the
# whole top's required time there, with the clock uncertainty of the capturing flop): every path
# from p meets its capture while each piece meets its share of it. A pin that only a constant
# reaches has its own rule (below); a pin whose driver reaches no timed endpoint has no margin.
# Environment: ERS_ROOT, ERS_NETLIST (the whole top's netlist), ERS_UNITS (the pieces of make
# pnr; ers_top, the top's piece, has no pins of its own), ERS_LIBS and ERS_BC_LIBS (the flow's
# libraries of the two corners), ERS_BUDGET (the budget file written), ERS_BUDGET_RPT (a report
# of every pin's figures, optional).
# The budget file: one line per pin "unit pin direction clock t", then comment lines ("#") with
# the summary. Exits 1 if a pin has no budget or a capture margin below zero.

# The launch allowance, the growth of each piece's logic in its layout, the top's wire at each
# crossing and a feedthrough's own boundary (ps). The smallest capture margin (the summary)
# bounds their sum along the tightest path. G, not rho, covers a launch: a share of the whole
# top's clock-to-Q (about 100 ps) is a few picoseconds, and a flop's output in a laid-out unit
# took about 200 ps from its clock pin (a clock-to-Q of 127 ps under its load and a buffer).
# With rho = 1 the allowances are all additive; a piece's logic grows in its layout within the
# slack its paths have beyond them.
set ers_launch 120.0
set ers_rho 1.0
set ers_wire 100.0
set ers_thru 50.0

define_corners WC BC
foreach lib $::env(ERS_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(ERS_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(ERS_NETLIST)
link_design ers_top
read_sdc $::env(ERS_ROOT)/syn/ers.sdc
# Arrivals and slacks are read from the pins below once the timing is updated.
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

set ers_fail 0
proc ers_error { msg } {
  global ers_fail
  puts "budget: $msg"
  set ers_fail 1
}

# The unit instances (every instance below ers_top that is not a library cell, u_<unit> of the
# module "ers_<unit>$ers_top.u_<unit>") and their pins, without the clock pins (syn/pnr/unit.tcl
# leaves those out of the top's piece). Each unit of ERS_UNITS must be one of them.
set ers_insts {}
foreach cell [get_cells *] {
  if { [get_property $cell is_hierarchical] } {
    set inst [get_full_name $cell]
    lappend ers_insts [lindex [split [get_property $cell ref_name] "\$"] 0] $inst
  }
}
foreach unit $::env(ERS_UNITS) {
  if { $unit ne "ers_top" && [lsearch -exact $ers_insts $unit] < 0 } {
    ers_error "no instance of $unit in ers_top"
  }
}
if { ![info exists ers_clock_unc] } {
  ers_error "syn/ers.sdc sets no ers_clock_unc"
  set ers_clock_unc 0
}
array set ers_unit_inst {}
set ers_pins {}
foreach {unit inst} $ers_insts {
  set ers_unit_inst([get_cells $inst]) 1
  foreach pin [get_pins $inst/*] {
    set name [string range [get_full_name $pin] [string length $inst/] end]
    if { [lsearch -exact {clk core_clk reg_clk} $name] >= 0 } {
      continue
    }
    lappend ers_pins [list $unit $inst $name [get_property $pin direction] $pin]
  }
}

# c at a leaf vertex: the largest number of unit input pins crossed by a path of the timing graph
# that ends there, from a flop's output (the clock-to-output arc is not followed) or a port of
# ers_top. A depth-first walk with an explicit stack; a vertex met again while it waits for its
# fan-in is on a combinational loop.
array set ers_c {}
array set ers_open {}
proc ers_parent { pin } {
  return [sta::Instance_parent [sta::Pin_instance $pin]]
}
proc ers_fanin { v } {
  global ers_unit_inst
  set fanin {}
  set it [sta::Vertex_in_edge_iterator $v]
  while { [sta::VertexInEdgeIterator_has_next $it] } {
    set e [sta::VertexInEdgeIterator_next $it]
    # "from -> to role", the role followed by the arc's condition, if any.
    regexp {^\S+ -> \S+ (.*)$} [sta::Edge_to_string $e] -> desc
    if { $desc eq "wire" } {
      # The units are the instances below ers_top: a wire into a unit from outside it crosses
      # one of its input pins.
      set to [ers_parent [sta::Edge_to_pin $e]]
      set from [ers_parent [sta::Edge_from_pin $e]]
      set inc [expr {[info exists ers_unit_inst($to)] && $from ne $to}]
      lappend fanin [sta::Edge_from $e] $inc
    } elseif { [regexp {^(combinational|tristate enable|tristate disable)} $desc] } {
      lappend fanin [sta::Edge_from $e] 0
    }
  }
  sta::VertexInEdgeIterator_finish $it
  return $fanin
}
proc ers_crossings { v0 } {
  global ers_c ers_open
  set stack [list $v0]
  while { [llength $stack] > 0 } {
    set v [lindex $stack end]
    if { [info exists ers_c($v)] } {
      set stack [lreplace $stack end end]
      continue
    }
    set ers_open($v) 1
    set best 0
    set wait 0
    foreach {from inc} [ers_fanin $v] {
      if { [info exists ers_c($from)] } {
        set best [expr {max($best, $ers_c($from) + $inc)}]
      } elseif { [info exists ers_open($from)] } {
        ers_error "combinational loop through [get_full_name [sta::Vertex_pin $from]]"
        set ers_c($from) 0
      } else {
        lappend stack $from
        set wait 1
      }
    }
    if { !$wait } {
      set ers_c($v) $best
      unset ers_open($v)
      set stack [lreplace $stack end end]
    }
  }
  return $ers_c($v0)
}

# The pin's clock: the clock of the arrivals at its driver (of the only one, or the core clock
# where a crossing's synchronizer sees both).
proc ers_clock_of { drvr } {
  set clks {}
  foreach clk [get_property $drvr clock_domains] {
    lappend clks [get_name $clk]
  }
  set clks [lsort -unique $clks]
  if { [llength $clks] == 1 } {
    return [lindex $clks 0]
  } elseif { [lsearch -exact $clks core_clk] >= 0 } {
    return core_clk
  }
  return ""
}

set ers_inf 1e29
proc ers_num { x } {
  global ers_inf
  if { ![string is double -strict $x] || abs($x) > $ers_inf } {
    return ""
  }
  return $x
}

set period(core_clk) [get_property [get_clocks core_clk] period]
set period(reg_clk) [get_property [get_clocks reg_clk] period]
# The bus of a pin (its name without the bit index) and its interface (up to the last dot).
proc ers_bus_name { name } {
  regsub {\[[0-9]+\]$} $name {} bus
  return $bus
}
proc ers_if_name { name } {
  set dot [string last . $name]
  return [expr {$dot < 0 ? [ers_bus_name $name] : [string range $name 0 [expr {$dot - 1}]]}]
}

# First the figures of every pin from the whole top's timing, then the budgets.
set ers_fig {}
foreach entry $ers_pins {
  lassign $entry unit inst name dir pin
  set udir [expr {$dir eq "input" ? "in" : "out"}]
  set net [get_nets -quiet -of_objects $pin]
  set drvrs {}
  if { [llength $net] > 0 } {
    set drvrs [sta::net_driver_pins $net]
  }
  if { [llength $drvrs] != 1 } {
    ers_error "$unit $name: [llength $drvrs] drivers"
    continue
  }
  set drvr [lindex $drvrs 0]
  set arr ""
  set req ""
  foreach rf {rise fall} {
    set a [ers_num [get_property $drvr arrival_max_$rf]]
    set s [ers_num [get_property $drvr slack_max_$rf]]
    if { $a ne "" } {
      set arr [expr {$arr eq "" ? $a : max($arr, $a)}]
      if { $s ne "" } {
        set req [expr {$req eq "" ? $a + $s : min($req, $a + $s)}]
      }
    }
  }
  # A path to an input crosses it; one to an output crosses an input of the unit unless the
  # driver is inside the unit.
  set vtx [lindex [sta::Pin_vertices $drvr] 0]
  set cross [expr {$dir eq "input" || [ers_parent $drvr] ne [get_cells $inst]}]
  set c [expr {[ers_crossings $vtx] + $cross}]
  # A driver with no load has no required time (OpenSTA gives it the edge).
  set it [sta::Vertex_out_edge_iterator $vtx]
  if { ![sta::VertexOutEdgeIterator_has_next $it] } {
    set req ""
  }
  sta::VertexOutEdgeIterator_finish $it
  set clk [expr {$arr eq "" ? "" : [ers_clock_of $drvr]}]
  if { $arr ne "" && $clk eq "" } {
    ers_error "$unit $name: no clock of its arrival"
  }
  set const [expr {$arr eq "" && [lsearch -exact {0 1} [sta::pin_sim_logic_value $drvr]] >= 0}]
  lappend ers_fig [list $unit $name $udir $clk $arr $req $c $const [get_full_name $drvr]]
  if { $clk ne "" } {
    lappend ers_clks($unit/[ers_bus_name $name]) $clk
    lappend ers_clks($unit/[ers_if_name $name]) $clk
    lappend ers_clks($unit) $clk
  }
}

set lines {}
set rpt {}
set n_pins 0
set n_const 0
set worst_margin ""
set worst_where ""
set n_thru 0
foreach fig $ers_fig {
  lassign $fig unit name udir clk arr req c const dname
  if { $arr eq "" } {
    # A pin that no timed path reaches: a constant (a tie cell, or logic that OpenSTA finds
    # constant from one), valid from the clock edge (a = 0). Its clock is that of its bus, else
    # of its interface, else of its unit's other pins. Any other untimed pin fails.
    if { !$const } {
      ers_error "$unit $name: no timed arrival at $dname, not a constant"
      continue
    }
    incr n_const
    foreach key [list $unit/[ers_bus_name $name] $unit/[ers_if_name $name] $unit] {
      if { [info exists ers_clks($key)] } {
        set clks [lsort -unique $ers_clks($key)]
        if { [llength $clks] == 1 } {
          set clk $clks
          break
        }
      }
    }
    if { $clk eq "" } {
      ers_error "$unit $name: a constant of no clock"
      continue
    }
    set arr 0.0
  }
  set t [expr {$ers_launch + $ers_rho * $arr + $ers_wire * $c + \
    $ers_thru * ($c - ($udir eq "in"))}]
  set margin [expr {$req eq "" ? "" : $req - $t}]
  if { $t > $period($clk) - $ers_clock_unc } {
    ers_error "$unit $name: due time [format %.1f $t] past its clock's period"
  }
  if { $udir eq "out" && $c > 0 } {
    incr n_thru
  }
  lappend lines [format "%s %s %s %s %.1f" $unit $name $udir $clk $t]
  lappend rpt [format "%-14s %-40s %-3s %-8s t %8.1f a %8s c %d r %8s margin %8s drv %s" $unit \
    $name $udir $clk $t [expr {$const ? "const" : [format %.1f $arr]}] $c \
    [expr {$req eq "" ? "-" : [format %.1f $req]}] \
    [expr {$margin eq "" ? "-" : [format %.1f $margin]}] $dname]
  incr n_pins
  if { $margin ne "" } {
    if { $worst_margin eq "" || $margin < $worst_margin } {
      set worst_margin $margin
      set worst_where "$unit $name"
    }
    if { $margin < 0 } {
      ers_error "$unit $name: capture margin [format %.1f $margin]"
    }
  }
}
if { $n_pins != [llength $ers_pins] } {
  ers_error "[expr {[llength $ers_pins] - $n_pins}] pins without a budget"
}

set fp [open $::env(ERS_BUDGET) w]
puts $fp [join $lines "\n"]
set summary [list \
  "pins $n_pins (constants $n_const, outputs reached from the unit's inputs $n_thru)" \
  "G $ers_launch rho $ers_rho W $ers_wire F $ers_thru" \
  "smallest capture margin [expr {$worst_margin eq "" ? "-" : [format %.1f $worst_margin]}]\
 ps at $worst_where"]
foreach line $summary {
  puts $fp "# $line"
  puts "budget: $line"
}
close $fp
if { [info exists ::env(ERS_BUDGET_RPT)] && $::env(ERS_BUDGET_RPT) ne "" } {
  set fp [open $::env(ERS_BUDGET_RPT) w]
  puts $fp [join $rpt "\n"]
  close $fp
}
if { $n_pins == 0 } {
  ers_error "no unit pin"
}
if { $ers_fail } {
  puts "budget: FAIL"
  exit 1
}
puts "budget: PASS"
