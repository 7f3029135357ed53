# Etna-RS timing constraints (ASAP7: time unit ps). One file for every configuration, for
# synthesis (make synth) and layout (make pnr), of the top level, of each unit laid out on its
# own and of the top's own logic laid out without the units (make pnr): a unit has the core
# clock on its port clk, and only the register block has both clocks.

# ---------------------------------------------------------------- clocks
# core_clk runs the engine at 500 MHz; reg_clk the register port at 100 MHz. They are
# asynchronous to each other.
set core_period 2000
set reg_period 10000
set ers_top [expr {[llength [get_ports -quiet core_rst_n]] > 0}]
set ers_core_clk_port [expr {[llength [get_ports -quiet core_clk]] > 0 ? "core_clk" : "clk"}]
set ers_has_reg_clk [expr {[llength [get_ports -quiet reg_clk]] > 0}]
create_clock -name core_clk -period $core_period [get_ports $ers_core_clk_port]
if { $ers_has_reg_clk } {
  create_clock -name reg_clk -period $reg_period [get_ports reg_clk]
} else {
  # A unit without the port reg_clk (every unit but the register block) runs on the core
  # clock alone: reg_clk is not created, and the clock group and the crossing limits below,
  # which only exist between the two clocks, are skipped.
}
# Clock uncertainty: jitter, and the skew between the clock pins of separately laid-out pieces.
set ers_clock_unc 50
set_clock_uncertainty $ers_clock_unc [all_clocks]

# The clocks are asynchronous, but their crossing paths stay timed (-allow_paths) so that the
# max-delay limits below apply to them. A crossing path that ends at no synchronizer's first flop
# is timed as a path of the capturing clock at the clocks' closest edges (2 ns apart: the reg_clk
# period is a multiple of the core_clk period), with a hold check, not flagged: the register
# block's reset synchronizers that take the other domain's reset are such paths (the output flop
# of ers_rst_sync samples its reset input so that the reset asserts at once), timed so, which is
# no looser than the crossing limit.
if { $ers_has_reg_clk } {
  set_clock_groups -asynchronous -allow_paths -name core_reg \
    -group [get_clocks core_clk] -group [get_clocks reg_clk]
}

# ---------------------------------------------------------------- clock-domain crossings
# Every crossing of the design goes through the common cells: the first flop of a two-flop
# synchronizer (ers_sync2, register "meta"), and the data register of a handshake crossing
# (ers_cdc_handshake, dst_data taking src_hold, held stable for two destination cycles before
# the synchronized toggle lets it be captured). Each is limited to one core_clk period, so
# that the settling time of the synchronizer and the data's skew against its toggle stay
# within a cycle of the faster clock; hold is not timed on them (the source holds its value).
set cdc_limit $core_period
# The D pins of the registers named exactly REG (any bit), in flattened (".") or kept ("/")
# hierarchy: a plain *meta* pattern would also take registers such as the Chien search's
# sh_meta, and lift the clock constraint and hold check from core-domain paths.
proc ers_cdc_pins { reg } {
  set re [string map [list @R $reg] {(^|[./])@R(\\?\[[0-9]+\\?\])?(\$[^/]*)?/D$}]
  set pins {}
  foreach pin [get_pins -hierarchical -quiet *${reg}*/D] {
    if { [regexp $re [get_full_name $pin]] } {
      lappend pins $pin
    }
  }
  return $pins
}
set sync_d [ers_cdc_pins meta]
set hs_d [ers_cdc_pins dst_data]
# Only paths that cross (launched by one clock, captured by the other) get the limit: a
# synchronizer's own-domain inputs (its reset, a reset port of the register block laid out on
# its own) stay timed at their clock's period.
foreach {from to} [expr {$ers_has_reg_clk ? {core_clk reg_clk reg_clk core_clk} : {}}] {
  foreach cdc_d [list $sync_d $hs_d] {
    if { [llength $cdc_d] > 0 } {
      set_max_delay $cdc_limit -ignore_clock_latency -from [get_clocks $from] -through $cdc_d \
        -to [get_clocks $to]
      set_false_path -hold -from [get_clocks $from] -through $cdc_d -to [get_clocks $to]
    }
  }
}

# ---------------------------------------------------------------- ports
# The ports of ers_top: the outside logic takes io_frac of the period before an input and after
# an output. Its minimum is a launch by a flop of the library (ers_launch_min below).
set io_frac 0.3
# make pnr lays the design out in pieces: each unit alone, and the top's own logic (the reset
# synchronizers, the forks and the gates of the error events) alone, with the units cut out:
# its ports are the unit pins ("u_<unit>.<pin>") and the ports of ers_top on the nets of its
# cells. Each unit pin has a due time t in the budget file that make pnr writes from the whole
# top's timing (syn/pnr/budget.tcl, which says how t is found), named by the environment
# variable ERS_BUDGET: the time after its clock's ideal edge by which the pin's data is valid.
# The piece that drives the pin has it as its output's budget, the piece that receives it
# starts there: a piece's input has the input delay t, its output the output delay
# period - ers_clock_unc - t, so that along a path through several pieces the clock uncertainty
# is counted once, at the flop that captures the data. A unit pin on a net of the top's piece
# is a port of that piece too, of the other direction, so both pieces of the boundary see the
# same t. A wire between units, or between a port of ers_top and a unit, is in no piece: the
# budget of the unit input that it reaches allots it W (syn/pnr/budget.tcl), and a unit output
# that drives a port of ers_top has its capture margin for it. The reset pins are pins of their
# clock as any other. The budgets hold when the top's clock tree reaches every unit's flops at
# one time.
# Minimum delays: the fastest launch, clock-to-Q of DFFHQNx1_ASAP7_75t_R at the fast corner
# (asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib, CLK to QN falling, 32.2 ps at the smallest slew and
# load of its table). Every input has it as its minimum input delay: its data changes no
# earlier than that launch, which the flop that captures it checks, with the clock uncertainty.
# Every output has the minimum output delay ers_clock_unc - ers_launch_min, so that its hold
# check (uncertainty included) demands that launch and no more: along a path through several
# pieces the uncertainty is counted once for hold, at the capturing flop, and every output
# driven by a flop, or by an input through logic, meets it without delay cells.
set ers_launch_min 32

# The delays of a port: the maximum delay max (ps) and the minimum delays above, on clock clk,
# from the clock's edge at its port, or at the reference pin ref where one is given.
proc ers_delay { port max clk dir {ref ""} } {
  global ers_launch_min ers_clock_unc
  set at [expr {$ref eq "" ? {} : [list -reference_pin $ref]}]
  if { $dir eq "in" } {
    set_input_delay -max $max -clock $clk {*}$at $port
    set_input_delay -min $ers_launch_min -clock $clk {*}$at $port
  } else {
    set_output_delay -max $max -clock $clk {*}$at $port
    set_output_delay -min [expr {$ers_clock_unc - $ers_launch_min}] -clock $clk {*}$at $port
  }
}
# The reference flop of a piece for each clock: a piece's unit pins take their clock's edge at
# the clock pin of one of its flops (the first by name), so that after the piece's own clock
# tree is built the pins follow its insertion delay. The budgets assume that the top's clock
# tree reaches the reference flops of all pieces at one time, as a clock tree of the assembled
# design that balances each piece's insertion delay would; the skew of a piece's other flops
# against its reference flop is timed in the piece. Before the clock tree (ideal clocks) the
# edge at the reference pin is the edge at the port.
proc ers_ref_pin { clk } {
  set pins [all_registers -edge_triggered -clock_pins -clock [get_clocks $clk]]
  if { [llength $pins] == 0 } {
    return ""
  }
  set names {}
  foreach pin $pins {
    lappend names [get_full_name $pin]
  }
  return [get_pins [lindex [lsort $names] 0]]
}
proc ers_period { clk } {
  global core_period reg_period
  return [expr {$clk eq "reg_clk" ? $reg_period : $core_period}]
}
# The budget file: a line "unit pin direction clock t" for each unit pin (direction in or out,
# as the unit sees it), comment lines starting with "#".
proc ers_read_budget { file } {
  set budget [dict create]
  set fd [open $file r]
  while { [gets $fd line] >= 0 } {
    if { [string match "#*" $line] || [string trim $line] eq "" } {
      continue
    }
    lassign [split $line " "] unit pin dir clk t
    dict set budget "$unit $pin" [list $dir $clk $t]
  }
  close $fd
  return $budget
}
# The delays of a piece's port from the budget of the unit pin unit/pin; dir is the port's
# direction in the piece, udir the pin's direction in the unit.
proc ers_budget_delay { budget port unit pin dir udir } {
  global ers_clock_unc ers_ref
  if { ![dict exists $budget "$unit $pin"] } {
    error "syn/ers.sdc: no budget for $unit $pin"
  }
  lassign [dict get $budget "$unit $pin"] bdir clk t
  if { $bdir ne $udir } {
    error "syn/ers.sdc: $unit $pin is an $udir pin, its budget is for an $bdir pin"
  }
  if { $dir eq "in" } {
    ers_delay $port $t $clk in $ers_ref($clk)
  } else {
    ers_delay $port [expr {[ers_period $clk] - $ers_clock_unc - $t}] $clk out $ers_ref($clk)
  }
}

set ers_design [current_design]
set ers_piece [expr {!$ers_top || [llength [get_ports -quiet u_*]] > 0}]
# make pnr gives each piece the budget file; a unit synthesized on its own (make synth UNIT=...)
# has none and takes io_frac of the period outside every port instead.
set ers_budgeted [expr {$ers_piece && [info exists ::env(ERS_BUDGET)] && $::env(ERS_BUDGET) ne ""}]
if { $ers_budgeted } {
  set ers_budget [ers_read_budget $::env(ERS_BUDGET)]
  foreach clk [all_clocks] {
    set ers_ref([get_name $clk]) [ers_ref_pin [get_name $clk]]
  }
}
if { $ers_top } {
  # ers_top, or the top's own logic laid out alone: the ports of ers_top. In the top's piece they
  # take their clock's edge at the piece's reference flop, as its unit pins do: the logic outside
  # the engine is clocked by the assembled design's tree at the time that tree reaches the
  # pieces' reference flops (integration guide, "Layout"), so that the engine's ports and its
  # unit pins are timed on one clock edge. The whole top (ideal clocks) takes the port's edge.
  proc ers_top_ref { clk } {
    global ers_piece ers_ref
    if { !$ers_piece } {
      return ""
    }
    if { ![info exists ers_ref($clk)] } {
      error "syn/ers.sdc: the top's piece needs the budget file (ERS_BUDGET)"
    }
    return $ers_ref($clk)
  }
  foreach {clk dir names} {
    core_clk in {m_axi_awready m_axi_wready m_axi_bid m_axi_bresp m_axi_bvalid m_axi_arready
      m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid}
    core_clk out {m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize m_axi_awburst m_axi_awlock
      m_axi_awcache m_axi_awprot m_axi_awvalid m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_wvalid
      m_axi_bready m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst m_axi_arlock
      m_axi_arcache m_axi_arprot m_axi_arvalid m_axi_rready}
    reg_clk in {s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata s_axil_wstrb
      s_axil_wvalid s_axil_bready s_axil_araddr s_axil_arprot s_axil_arvalid s_axil_rready}
    reg_clk out {s_axil_awready s_axil_wready s_axil_bresp s_axil_bvalid s_axil_arready
      s_axil_rdata s_axil_rresp s_axil_rvalid irq_cq irq_error irq_halt}
  } {
    # The top's piece has only the ports of ers_top that reach its own cells: the others are
    # wires to a unit, timed in the unit's piece at the unit pin's budget.
    set ports [get_ports {*}[expr {$ers_piece ? "-quiet" : ""}] $names]
    if { [llength $ports] > 0 } {
      ers_delay $ports [expr {$io_frac * [ers_period $clk]}] $clk $dir [ers_top_ref $clk]
    }
  }
  # Reset inputs: asserted asynchronously, released through the reset synchronizers of their
  # clocks, which they reach through no other logic; they are timed as inputs of those clocks
  # with no exception, so that each synchronizer stays next to its port.
  ers_delay [get_ports core_rst_n] [expr {$io_frac * $core_period}] core_clk in \
    [ers_top_ref core_clk]
  ers_delay [get_ports reg_rst_n] [expr {$io_frac * $reg_period}] reg_clk in [ers_top_ref reg_clk]
  # The top's own logic alone: the unit pins (an output of a unit is an input here).
  if { $ers_piece } {
    if { !$ers_budgeted } {
      error "syn/ers.sdc: the top's piece needs the budget file (ERS_BUDGET)"
    }
    foreach {dir ports} [list in [all_inputs -no_clocks] out [all_outputs]] {
      foreach port $ports {
        set name [get_name $port]
        if { [regexp {^u_([a-z_0-9]+)\.(.*)$} $name -> inst pin] } {
          set udir [expr {$dir eq "in" ? "out" : "in"}]
          ers_budget_delay $ers_budget $port ers_$inst $pin $dir $udir
        }
      }
    }
  }
} elseif { $ers_budgeted } {
  # A unit laid out on its own.
  foreach {dir ports} [list in [all_inputs -no_clocks] out [all_outputs]] {
    foreach port $ports {
      set pin [get_name $port]
      ers_budget_delay $ers_budget $port $ers_design $pin $dir $dir
    }
  }
} else {
  # A unit synthesized on its own: io_frac outside every port, on its clock (the register
  # block's AXI4-Lite, interrupt and register-reset pins are on reg_clk).
  foreach {dir ports} [list in [all_inputs -no_clocks] out [all_outputs]] {
    foreach port $ports {
      set pin [get_name $port]
      set clk core_clk
      foreach pattern {s_axil_* irq_* reg_rst} {
        if { $ers_has_reg_clk && [string match $pattern $pin] } {
          set clk reg_clk
        }
      }
      ers_delay $port [expr {$io_frac * [ers_period $clk]}] $clk $dir
    }
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
