# OpenSTA script (sta -no_init -exit): the timing of the assembled boot design from the pieces of
# make pnr, at the slow (WC) and fast (BC) corners, with syn/ers.sdc (the whole top's clocks and
# ports) and propagated clocks. It reads the whole top's hierarchical netlist and, for each piece
# laid out (its flow.rc holds 0), the piece's routed netlist (6_final.v) and parasitics
# (6_final.spef, read_spef -path at its instance). A unit's routed module is renamed, in a copy
# under ERS_OUT, to the module of its instance u_<unit> ("<unit>$ers_top.u_<unit>"), which it then
# replaces. The top's piece (ers_top: the top's own cells, with the unit pins on their nets as
# ports "u_<unit>.<pin>") becomes the instance u_top of a copy of the whole top's module, without
# its own cells, whose unit pins that are ports of that piece are wired to it. A piece not laid
# out stays as synthesized: no parasitics, no clock tree. A piece, laid out or not, may join
# ports by a plain assignment, with no cell (an output driven straight by an input, by another
# output, or several outputs by one input): the nets of the top on those ports are made one net
# of ers_top before anything is timed. A net that such an assignment ties to a constant (an
# output "assign x = 1'b0;") has no driver and is not timed.
# What it does not model:
# - The wires between pieces (the top's nets) have no parasitics: each is a star of resistors of
#   ERS_WIRE_R ohm from one node of ERS_WIRE_C fF (default 0 and 0) to its pins (a laid-out
#   piece's pin, ports, cells of pieces as synthesized), written to ERS_OUT/top_wires.spef and read
#   before the pieces' parasitics, so that the driving piece's network and the receiving pieces'
#   are one, and reaches every load. Nets that an assignment in a piece joins are one net with
#   one star to all their pins, the piece's pins at both ends of the assignment among them: the
#   wire through the piece adds the parasitics of the piece's SPEF where it has that net (beside
#   the star, which bypasses its resistance), none where it has not. No placement of the pieces
#   is known.
# - The clock tree of the assembly: the wires from each clock port to the pieces get delays (at
#   each corner on its own) that put the late clock arrival at the reference flop of every
#   laid-out piece (the -reference_pin of its 6_final.sdc, where its unit pins take the clock's
#   edge) at the port's edge, time 0, as a tree that balances the pieces' insertion delays at
#   those flops would, with the logic outside the engine clocked at that time (syn/ers.sdc times
#   the ports of ers_top from that edge). A laid-out piece's wire gets minus its insertion delay
#   at its reference flop, a piece not laid out 0 (its flops take the port's edge). The other
#   flops of a piece keep their skew to its reference flop.
# - Coupling: read_spef grounds the pieces' coupling capacitances (its default).
# Environment: ERS_ROOT (the repository), ERS_NETLIST (the whole top's netlist), ERS_UNITS (the
# pieces of make pnr), ERS_PNR (make pnr's folder of the pieces), ERS_CONFIG (default boot),
# ERS_LIBS and ERS_BC_LIBS (the flow's libraries of the two corners), ERS_OUT (the folder written),
# ERS_BUDGET (the budget file of make pnr, optional: the crossings of the worst setup paths at the
# slow corner are compared with it), ERS_PATHS (the cross-piece paths reported per corner and
# check, default 5), ERS_WIRE_R, ERS_WIRE_C.
# The last line is "assembly: PASS" (every piece laid out, no negative slack: exit 0), or FAIL
# (a negative slack), INCOMPLETE (pieces not laid out) or ERROR (a file, message or check that
# fails, a net between pieces with several drivers or with none that is not a constant, a net
# whose parasitics miss a load); any but PASS exits 1.

proc ers_env { name {default ""} } {
  return [expr {[info exists ::env($name)] && $::env($name) ne "" ? $::env($name) : $default}]
}
set ers_out [ers_env ERS_OUT [pwd]]
set ers_wire_r [ers_env ERS_WIRE_R 0]
set ers_wire_c [ers_env ERS_WIRE_C 0]
set ers_npaths [ers_env ERS_PATHS 5]
file mkdir $ers_out
set ers_errors 0
proc ers_error { msg } {
  global ers_errors
  if { [incr ers_errors] <= 20 } {
    puts "assembly: error: $msg"
  }
}
proc ers_slurp { file } {
  set fd [open $file r]
  set text [read $fd]
  close $fd
  return $text
}
proc ers_write { file text } {
  set fd [open $file w]
  puts -nonewline $fd $text
  close $fd
}
# Runs script; every message that OpenSTA prints meanwhile is an error unless it matches ok.
proc ers_quiet { ok script } {
  sta::redirect_string_begin
  set rc [catch {uplevel 1 $script} msg]
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if { [string trim $line] ne "" && ![regexp -- $ok $line] } {
      ers_error $line
    }
  }
  if { $rc } {
    ers_error $msg
  }
}

# ---------------------------------------------------------------- the pieces
set ers_sha [lindex [exec sha256sum $::env(ERS_NETLIST)] 0]
set ers_real {}
foreach unit $::env(ERS_UNITS) {
  set inst u_[string range $unit 4 end]
  set ers_inst($unit) $inst
  set ers_unit($inst) $unit
  set dir [file join $::env(ERS_PNR) $unit]
  set res [file join $dir results asap7 ${unit}_[ers_env ERS_CONFIG boot] base]
  set rc [expr {[file exists $dir/flow.rc] ? [string trim [ers_slurp $dir/flow.rc]] : "none"}]
  if { $rc ne "0" } {
    puts "assembly: piece $unit: not laid out (flow.rc: [expr {$rc eq "" ? "empty" : $rc}])"
    continue
  }
  set files [list $dir/netlist.sha256 $res/6_final.v $res/6_final.spef $res/6_final.sdc]
  foreach file $files {
    if { ![file exists $file] } {
      ers_error "$unit: no $file"
    }
  }
  if { ![file exists $res/6_final.v] || ![file exists $dir/netlist.sha256] } {
    continue
  }
  if { [lindex [ers_slurp $dir/netlist.sha256] 0] ne $ers_sha } {
    ers_error "$unit: laid out from another netlist than $::env(ERS_NETLIST)"
  }
  set module [expr {$unit eq "ers_top" ? "ers_top_piece" : "\\$unit\$ers_top.$inst"}]
  set text [ers_slurp $res/6_final.v]
  if { [regsub -line "^module\\s+$unit\\s*\\(" $text "module \\$module (" text] != 1 } {
    ers_error "$unit: no module $unit in $res/6_final.v"
    continue
  }
  ers_write $ers_out/$unit.v $text
  if { $unit eq "ers_top" } {
    set re {^\s*(?:input|output|inout)\s+(\[\d+:\d+\]\s+)?\\?(\S+)\s*;}
    set ers_top_ports [regexp -all -inline -line $re $text]
  }
  unset text
  lappend ers_real $unit
  set ers_res($unit) $res
  puts "assembly: piece $unit: laid out ($res)"
}
proc ers_is_real { unit } {
  global ers_real
  return [expr {[lsearch -exact $ers_real $unit] >= 0}]
}
# The piece of a pin: the unit of its instance below ers_top, else ers_top (the top's
# own cells), or "port" for a port of ers_top.
proc ers_piece { name } {
  global ers_unit
  if { [string first / $name] < 0 } {
    return port
  } elseif { [regexp {^(u_[a-z_0-9]+)/} $name -> inst] && [info exists ers_unit($inst)] } {
    return $ers_unit($inst)
  }
  return ers_top
}

# The top's piece laid out: the whole top's module without its own cells, the unit pins that are
# ports of the piece ("u_<unit>.<pin>", a bus whole) on wires of those names to the piece's
# instance u_top, its other ports (of ers_top) on the ports.
if { [ers_is_real ers_top] } {
  set text [ers_slurp $::env(ERS_NETLIST)]
  set start [string first "\nmodule ers_top(" $text]
  set text [string range $text $start [string first "\nendmodule" $text $start]+10]
  set wires {}
  set conns {}
  foreach {- width port} $ers_top_ports {
    set piece_port($port) 1
    if { [string match u_*.* $port] } {
      lappend wires "  wire $width\\$port ;"
    }
    lappend conns "    .\\$port (\\$port )"
  }
  set lines {}
  set skip 0
  set inst ""
  foreach line [split [string trim $text] "\n"] {
    if { [regexp {^\s*\(\*.*\*\)$} $line] } {
      continue
    } elseif { [regexp {^  (\S+) +\S.* \($} $line -> type] } {
      # An instance: a unit's is kept, a cell of the top's is dropped.
      set skip [expr {![string match "\\\\ers_*" $type]}]
      regexp {^  \S+ +(\S+) \($} $line -> inst
    } elseif { !$skip && [regexp {^    \.\\?([^ (]+) ?\((.*)\)(,?)$} $line -> pin - comma] \
      && [info exists piece_port($inst.$pin)] } {
      set line "    .\\$pin (\\$inst.$pin )$comma"
      unset piece_port($inst.$pin)
    } elseif { $line eq "endmodule" } {
      lappend lines "  ers_top_piece u_top (\n[join $conns ",\n"]\n  );"
    }
    if { !$skip } {
      lappend lines $line
    }
    if { $skip && $line eq "  );" } {
      set skip 0
    }
  }
  set lines [linsert $lines [expr {[lsearch -glob $lines "*);"] + 1}] {*}$wires]
  foreach port [array names piece_port u_*] {
    ers_error "ers_top: the piece's port $port is no unit pin of the whole top"
  }
  ers_write $ers_out/ers_top.v "[join $lines "\n"]\n[ers_slurp $ers_out/ers_top.v]"
  unset text lines
}

define_corners WC BC
foreach lib $::env(ERS_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(ERS_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(ERS_NETLIST)
# A module read again replaces the one read before.
foreach unit $ers_real {
  read_verilog $ers_out/$unit.v
}
# The routed netlists may hold physical cells (taps, fillers) that have no timing view.
ers_quiet {module (TAPCELL|FILLER|DECAP)\S* not found\. Creating black box} {
  link_design ers_top
}
foreach cell [get_cells *] {
  if { [get_property $cell is_hierarchical] && ![info exists ers_unit([get_name $cell])] } {
    ers_error "[get_name $cell]: an instance of no piece of ERS_UNITS"
  }
}

# ---------------------------------------------------------------- nets joined in pieces
# OpenSTA keeps the top's nets on ports that a piece joins by an assignment as nets of their own,
# connected through the piece's net. A driver takes the parasitic network of the least-named of
# them (OpenSTA's highest connected net), while each piece's SPEF net and each star below join
# the network of the top net at their own port: the parts on the other nets would be left out of
# the driver's network. So each such set is made one net of ers_top, its highest connected net,
# by moving the pins and ports of the others to it, before the SDC is read and the timing graph
# is built. The piece keeps its assignment: its net, and its SPEF's net through the piece where
# it has one, then lie on that one net, as the star does.
set n_joined 0
set ers_joined {}
foreach net [get_nets *] {
  set name [get_full_name $net]
  set into [$net highest_connected_net]
  set high [get_full_name $into]
  if { $high eq $name } {
    continue
  }
  set pins {}
  set it [$net pin_iterator]
  while { [$it has_next] } {
    lappend pins [$it next]
  }
  $it finish
  # A port of ers_top is on its net through its terminal.
  set it [$net term_iterator]
  while { [$it has_next] } {
    lappend pins [[$it next] pin]
  }
  $it finish
  ers_quiet {^$} {
    foreach pin $pins {
      if { ![disconnect_pin $net $pin] || ![connect_pin $into $pin] } {
        ers_error "[get_full_name $pin]: not moved from net $name to $high"
      }
    }
  }
  dict lappend ers_joined $high $name
  incr n_joined
}
set i 0
dict for {high names} $ers_joined {
  if { [incr i] <= 20 } {
    puts "assembly: net $high takes in [join $names {, }] (joined in a piece)"
  }
}
puts "assembly: assignments in pieces join $n_joined nets of ers_top to\
  [dict size $ers_joined] others"
read_sdc $::env(ERS_ROOT)/syn/ers.sdc

# ---------------------------------------------------------------- parasitics
# The leaf loads of a driver pin (the wires of the timing graph, across the hierarchy).
proc ers_loads { drvr } {
  set loads {}
  set it [sta::Vertex_out_edge_iterator [lindex [sta::Pin_vertices $drvr] end]]
  while { [sta::VertexOutEdgeIterator_has_next $it] } {
    lappend loads [sta::Edge_to_pin [sta::VertexOutEdgeIterator_next $it]]
  }
  sta::VertexOutEdgeIterator_finish $it
  return $loads
}
# A SPEF name: OpenSTA's name (its escapes kept), the other characters that SPEF escapes escaped.
proc ers_spef { name } {
  return [regsub -all {[^A-Za-z0-9_/.\[\]\\]} $name {\\&}]
}
# A SPEF node name: instance path, ":" and port, or a port of ers_top.
proc ers_node { pin } {
  set name [get_full_name $pin]
  if { [string first : $name] >= 0 } {
    ers_error "$name: a name with ':'"
  }
  if { [regexp {^(.*[^\\])/([^/]+)$} $name -> inst port] } {
    return "[ers_spef $inst]:[ers_spef $port]"
  }
  return [ers_spef $name]
}
set ers_clk_srcs {}
foreach clk [all_clocks] {
  lappend ers_clk_srcs {*}[get_property $clk sources]
}
# The top's nets on a laid-out piece's pins, but the clocks (below).
set ers_nets {}
foreach unit $ers_real {
  foreach pin [get_pins $ers_inst($unit)/*] {
    lappend ers_nets [get_full_name [get_nets -of_objects $pin]]
  }
}
set fd [open $ers_out/top_wires.spef w]
puts $fd "*SPEF \"ieee 1481-1999\"\n*DESIGN \"ers_top\"\n*DATE \"\"\n*VENDOR \"\"\n*PROGRAM \"\""
puts $fd "*VERSION \"\"\n*DESIGN_FLOW \"PIN_CAP NONE\"\n*DIVIDER /\n*DELIMITER :"
puts $fd "*BUS_DELIMITER \[\]\n*T_UNIT 1 PS\n*C_UNIT 1 FF\n*R_UNIT 1 OHM\n*L_UNIT 1 HENRY\n"
# A net that an assignment in a piece ties to a constant (no tie cell) has no driver, and every
# pin on it, in every piece, has the constant's value; an undriven net has not.
proc ers_constant { net } {
  set const 1
  set it [$net connected_pin_iterator]
  while { [$it has_next] } {
    if { [sta::pin_sim_logic_value [$it next]] ni {0 1} } {
      set const 0
    }
  }
  $it finish
  return $const
}
set n_wires 0
set n_const 0
foreach name [lsort -unique $ers_nets] {
  set net [get_nets $name]
  set drvrs [sta::net_driver_pins $net]
  if { [llength $drvrs] == 0 && [ers_constant $net] } {
    # Nothing is timed on it: no star. A receiving piece's SPEF net on it makes a network
    # that no driver takes.
    incr n_const
    continue
  }
  if { [llength $drvrs] != 1 } {
    ers_error "net $name: [llength $drvrs] drivers"
    continue
  }
  if { [lsearch -exact $ers_clk_srcs $drvrs] >= 0 } {
    continue
  }
  # Its ends: a laid-out piece's pin on it (the piece's parasitics go on to its cells), and the
  # driver and loads that are in no laid-out piece (ports, cells of pieces as synthesized).
  set ends {}
  foreach pin [get_pins -of_objects $net] {
    if { [get_property $pin is_hierarchical] && [ers_is_real [ers_piece [get_full_name $pin]]] } {
      lappend ends [ers_node $pin]
    }
  }
  foreach pin [concat $drvrs [ers_loads $drvrs]] {
    set pname [get_full_name $pin]
    if { [string first / $pname] < 0 || ![ers_is_real [ers_piece $pname]] } {
      lappend ends [ers_node $pin]
    }
  }
  puts $fd "*D_NET [ers_spef $name] $ers_wire_c\n*CAP\n1 [ers_spef $name]:0 $ers_wire_c\n*RES"
  set i 0
  foreach node [lsort -unique $ends] {
    puts $fd "[incr i] [ers_spef $name]:0 $node $ers_wire_r"
  }
  puts $fd "*END\n"
  incr n_wires
}
close $fd
puts "assembly: $n_wires nets between pieces, wire R $ers_wire_r ohm, C $ers_wire_c fF\
  ($n_const more tied to a constant, no wire)"
ers_quiet {^$} {
  read_spef $ers_out/top_wires.spef
}
foreach unit $ers_real {
  ers_quiet {^$} {
    read_spef -path $ers_inst($unit) $ers_res($unit)/6_final.spef
  }
}

# ---------------------------------------------------------------- clocks
set_propagated_clock [all_clocks]
# The pieces that each clock port reaches (a laid-out piece at its tree's root).
foreach clk [all_clocks] {
  set cname [get_name $clk]
  set ers_src($cname) [get_property $clk sources]
  set ers_cpieces($cname) {}
  foreach pin [ers_loads $ers_src($cname)] {
    dict set ers_cpieces($cname) [ers_piece [get_full_name $pin]] 0.0
  }
}
# Gives the wires from a clock port to the pieces the delays of a dict piece -> ps at a corner,
# as set_assigned_delay -net does, but in one pass over the port's wires.
proc ers_clock_wires { src scene delays } {
  set it [[lindex [$src vertices] end] out_edge_iterator]
  while { [$it has_next] } {
    set edge [$it next]
    set d [dict get $delays [ers_piece [get_full_name [[$edge to] pin]]]]
    foreach arc [$edge timing_arcs] {
      sta::set_arc_delay $edge $arc [sta::find_scene $scene] min_max [expr {$d * 1e-12}]
    }
  }
  $it finish
}
# The late clock arrival (ps) at a reference pin: the capture clock of a hold check at its flop.
proc ers_clock_arrival { ref scene } {
  regexp {^(.*)/[^/]+$} [get_full_name $ref] -> flop
  set pe [lindex [find_timing_paths -to [get_cells $flop] -path_delay min -scenes $scene] 0]
  if { $pe eq "" } {
    ers_error "$flop: no timing path to the reference flop"
    return 0
  }
  return [expr {[$pe target_clk_delay] * 1e12}]
}
array set ers_ref {}
foreach unit $ers_real {
  set sdc [ers_slurp $ers_res($unit)/6_final.sdc]
  set re {get_clocks (\{[^\}]+\}|\S+)\][^\n]*-reference_pin \[get_pins (\{[^\}]+\}|\S+)\]}
  foreach {- cname ref} [regexp -all -inline $re $sdc] {
    lappend ers_ref([string trim $cname "{}"],$unit) [string trim $ref "{}"]
  }
}
foreach scene {WC BC} {
  foreach clk [all_clocks] {
    set cname [get_name $clk]
    ers_clock_wires $ers_src($cname) $scene $ers_cpieces($cname)
    set delays $ers_cpieces($cname)
    foreach unit [dict keys $delays] {
      if { ![ers_is_real $unit] } {
        continue
      }
      set refs [lsort -unique [lindex [array get ers_ref $cname,$unit] 1]]
      if { [llength $refs] != 1 } {
        ers_error "$unit: [llength $refs] reference pins of $cname in its 6_final.sdc"
        continue
      }
      set ref $ers_inst($unit)/[lindex $refs 0]
      if { [llength [get_pins -quiet $ref]] != 1 } {
        ers_error "$unit: no reference pin $ref"
        continue
      }
      set lat [ers_clock_arrival [get_pins $ref] $scene]
      dict set delays $unit [expr {-$lat}]
      puts [format "assembly: %s %s %s: insertion delay %.1f ps at %s" $scene $cname $unit \
        $lat $ref]
    }
    ers_clock_wires $ers_src($cname) $scene $delays
  }
}

# ---------------------------------------------------------------- reports
proc ers_path_line { pe } {
  set sp [get_full_name [get_property $pe startpoint]]
  set ep [get_full_name [get_property $pe endpoint]]
  return [format "%9.1f %-12s -> %-12s %s -> %s" [get_property $pe slack] [ers_piece $sp] \
    [ers_piece $ep] $sp $ep]
}
# Each crossing of a path from one piece to another at a unit's pin, against the pin's budget
# (the arrival after the clock's edge at the reference flops, the due time t of the budget, the
# margin t - arrival).
proc ers_crossings { pe } {
  global ers_budget ers_inst
  set prev ""
  foreach pt [get_property $pe points] {
    set pin [get_property $pt pin]
    set piece [ers_piece [get_full_name $pin]]
    if { $prev ne "" && $piece ne [lindex $prev 1] } {
      foreach {p unit arr dir} [list {*}$prev out $pin $piece [get_property $pt arrival] in] {
        if { $unit in {ers_top port} } {
          continue
        }
        set net [get_full_name [get_nets -of_objects $p]]
        set key "$unit [string range $net [string length $ers_inst($unit)/] end]"
        set line [format "    %-4s %-44s arrival %7.1f" $dir $key $arr]
        if { [info exists ers_budget($key)] } {
          set b $ers_budget($key)
          append line [format " budget %7.1f margin %7.1f" $b [expr {$b - $arr}]]
        }
        puts $line
      }
    }
    set prev [list $pin $piece [get_property $pt arrival]]
  }
}
array set ers_budget {}
if { [ers_env ERS_BUDGET] ne "" } {
  foreach line [split [ers_slurp $::env(ERS_BUDGET)] "\n"] {
    lassign [split $line " "] unit pin dir clk due
    if { ![string match "#*" $line] && $due ne "" } {
      set ers_budget($unit\ $pin) $due
    }
  }
}
# The paths that cross a unit's boundary (through a unit pin but its clocks).
set ers_thru {}
foreach pin [get_pins u_*/*] {
  if { ![regexp {/(clk|core_clk|reg_clk)$} [get_full_name $pin]] } {
    lappend ers_thru $pin
  }
}
set ers_summary {}
set n_neg 0
foreach scene {WC BC} {
  foreach {check md} {setup max hold min} {
    set pe [lindex [find_timing_paths -path_delay $md -scenes $scene -sort_by_slack \
      -group_path_count 1] 0]
    if { $pe eq "" } {
      ers_error "$scene $check: no timing path"
      continue
    }
    set slack [get_property $pe slack]
    lappend ers_summary "$scene $check [format %.1f $slack]"
    if { $slack < 0 } {
      incr n_neg
    }
    puts "assembly: $scene $check worst slack (ps, start piece -> end piece):"
    puts "  [ers_path_line $pe]"
    # Per laid-out piece, the worst path that ends in it.
    foreach unit $ers_real {
      set pe [lindex [find_timing_paths -to [get_cells $ers_inst($unit)/*] -path_delay $md \
        -scenes $scene -sort_by_slack -group_path_count 1] 0]
      if { $pe ne "" } {
        puts "  [ers_path_line $pe] (worst into $unit)"
      }
    }
    # The worst paths from one piece to another: all, and those with an end in a laid-out piece.
    set all {}
    set real {}
    foreach pe [find_timing_paths -through $ers_thru -path_delay $md -scenes $scene \
      -sort_by_slack -group_path_count 1000 -endpoint_path_count 1] {
      set sp [ers_piece [get_full_name [get_property $pe startpoint]]]
      set ep [ers_piece [get_full_name [get_property $pe endpoint]]]
      if { $sp ne $ep && [llength $all] < $ers_npaths } {
        lappend all $pe
      }
      if { $sp ne $ep && ([ers_is_real $sp] || [ers_is_real $ep]) && \
        [llength $real] < $ers_npaths } {
        lappend real $pe
      }
    }
    foreach {what list} [list "" $all ", an end laid out" $real] {
      puts "assembly: $scene $check worst paths between pieces$what:"
      foreach pe $list {
        puts "  [ers_path_line $pe]"
        if { $scene eq "WC" && $check eq "setup" && [array size ers_budget] > 0 } {
          ers_crossings $pe
        }
      }
    }
  }
}
# Every driver's parasitics reach all its loads (OpenSTA's partially unannotated drivers), but
# the clock ports' (their wires have the delays above).
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set text [sta::redirect_string_end]
set partial 0
set clk_names [lmap pin $ers_clk_srcs {get_full_name $pin}]
foreach line [split $text "\n"] {
  if { [string match "Found *" $line] } {
    puts "assembly: $line"
    set partial [string match "*partially*" $line]
  } elseif { $partial && [regexp {^ (\S+)$} $line -> drvr] && $drvr ni $clk_names } {
    ers_error "$drvr: parasitics that miss a load"
  }
}

set synth {}
foreach unit $::env(ERS_UNITS) {
  if { ![ers_is_real $unit] } {
    lappend synth $unit
  }
}
puts "assembly: laid out: $ers_real"
puts "assembly: as synthesized: $synth"
puts "assembly: worst slack (ps): [join $ers_summary {, }]"
if { $ers_errors > 0 } {
  puts "assembly: ERROR ($ers_errors errors)"
  exit 1
} elseif { $n_neg > 0 } {
  puts "assembly: FAIL"
  exit 1
} elseif { [llength $synth] > 0 } {
  puts "assembly: INCOMPLETE"
  exit 1
}
puts "assembly: PASS"
