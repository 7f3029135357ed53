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
# max-delay limits below apply to them; a crossing outside the common cells would show as a
# failing path at the clocks' closest edges.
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
# make pnr lays the design out in pieces: each unit alone, and the top's own logic (the forks,
# the reset synchronizers, the wiring between the units) alone, with the units cut out and their
# pins as its ports ("u_<unit>.<pin>"). Every path between two units runs through the top's
# piece, and the budgets along a path add up to the period:
#   launch  from the clock edge to a unit's output pin: clock-to-Q and wire, for an output that
#           a flop drives (a unit boundary is valid/ready with registered outputs);
#   thru    a unit's logic between flops and an output pin, or between an input pin and an
#           output pin (a feedthrough), on top of launch;
#   wire    the top's piece between two unit pins: wire, buffers and the forks' gates;
#   capture from a unit's input pin to the flop that takes it, what is left:
#           period - launch - thru - 2 wire.
# So an input pin has the input delay launch + thru + 2 wire, and an output pin the output delay
# period - launch - thru - wire (an output may take launch + thru). A feedthrough's input pin
# (ers_thru_in) has launch + wire, and the output pins that reach such an input (ers_to_thru)
# the output delay period - launch: they take launch alone, for the feedthrough takes thru. The
# top's piece has at each unit pin the period less the unit's delay there, so that the two
# sides of every pin add up to the period. The budgets hold when the top's clock tree reaches
# every unit's clock pin at one time; each piece counts the clock uncertainty once, for the
# clock and for the skew between the units' clock pins.
set ers_launch_frac 0.2
set ers_thru_frac 0.15
set ers_wire_frac 0.1
# The feedthroughs of the boot netlist's units (input pins on a combinational path to an output
# pin): the monitor's injection stage and release gate (and its injection's profile field), the
# queue manager's monitor information and profile lock request from the profile table, the
# encoder's ready from the context of its input beat. Any input pin of such an interface may
# take the budget.
set ers_thru_in {ers_dbg {pk_dec.* dec_out.* rel_in.* rel_out.* prof.*} ers_qm {prof.*}
  ers_enc {in.*}}
# The unit outputs that reach those inputs, each driven by a flop or through a gate or two: the
# packer's decode and encode streams, the codeword buffer's output, the data mover's ready of
# released codewords, the readies of the decode fork's branches (syndrome computer, erasure
# unit, codeword buffer, Chien search), the profile table.
set ers_to_thru {ers_rc {dec_out.* enc_out.*} ers_cbuf {out.* in.*} ers_dm {dec_in.*}
  ers_syn {in.*} ers_era {in.*} ers_csee {era_flags.*} ers_prof {prof.*}}
# A unit's pins wired to ports of ers_top: the outside logic and the top's wire on either side
# (the AXI4 manager of the data mover, the AXI4-Lite and interrupt ports of the register
# block). The monitor's taps of the AXI4 handshake also see the data mover's outputs, which
# reach the top's ports io_frac of the period before the edge.
set ers_top_io {ers_dm {m_axi_*} ers_regs {s_axil_* irq_*} ers_dbg {axi_*}}
set ers_top_tap {ers_dbg {axi_*}}
# Reset inputs of a unit: driven by the reset synchronizers of the top, whose clock-to-Q and
# reset tree to the unit pins take ers_rst_frac of the core clock's period; the unit's reset
# tree and the reset logic of its flops take the rest. The register block's reg_rst pin, on
# reg_clk, has the same time (not a fraction of reg_clk's period): the block takes reg_rst into
# a core-clock reset synchronizer, a crossing limited to cdc_limit from the launching flop in
# the top to that synchronizer, so the top's part must fit the core clock's budget.
set ers_rst_ports {rst core_rst reg_rst}
set ers_rst_frac 0.4
# Minimum delays: the fastest launch, clock-to-Q of DFFHQNx1_ASAP7_75t_R at the fast corner
# (asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib, CLK to QN falling, 32.2 ps at the smallest slew and
# load of its table). Every input has it as its minimum input delay: its data changes no
# earlier than that launch, which the flop that captures it checks, with the clock uncertainty.
# Every output has the minimum output delay ers_clock_unc - ers_launch_min, so that its hold
# check (uncertainty included) demands that launch and no more: along a path through several
# pieces the uncertainty is counted once for hold, at the capturing flop, and every output
# driven by a flop, or by an input through logic, meets it without delay cells.
set ers_launch_min 32

proc ers_match { name patterns } {
  foreach p $patterns {
    if { [string match $p $name] } {
      return 1
    }
  }
  return 0
}
# Whether a table above lists the pin of the unit.
proc ers_in_table { table unit pin } {
  return [expr {[dict exists $table $unit] && [ers_match $pin [dict get $table $unit]]}]
}
# The maximum delay of a unit's pin as a fraction of its clock's period: the input delay of an
# input, the output delay of an output.
proc ers_unit_frac { unit pin dir } {
  global ers_launch_frac ers_wire_frac ers_thru_frac io_frac ers_top_io ers_top_tap
  global ers_thru_in ers_to_thru ers_rst_ports ers_rst_frac core_period
  set io [ers_in_table $ers_top_io $unit $pin]
  if { $dir eq "in" } {
    if { [ers_match $pin $ers_rst_ports] } {
      return [expr {$ers_rst_frac * $core_period / [ers_pin_period $pin]}]
    } elseif { [ers_in_table $ers_top_tap $unit $pin] } {
      return [expr {1.0 - $io_frac}]
    } elseif { $io } {
      return [expr {$io_frac + $ers_wire_frac}]
    } elseif { [ers_in_table $ers_thru_in $unit $pin] } {
      return [expr {$ers_launch_frac + $ers_wire_frac}]
    }
    return [expr {$ers_launch_frac + $ers_thru_frac + 2 * $ers_wire_frac}]
  }
  if { $io } {
    return [expr {$io_frac + $ers_wire_frac}]
  } elseif { [ers_in_table $ers_to_thru $unit $pin] } {
    return [expr {1.0 - $ers_launch_frac}]
  }
  return [expr {1.0 - $ers_launch_frac - $ers_thru_frac - $ers_wire_frac}]
}
# The register block's AXI4-Lite, interrupt and register-reset pins are on reg_clk; every other
# pin but the clocks is on core_clk.
proc ers_pin_clock { pin } {
  if { [ers_match $pin {s_axil_* irq_* reg_rst}] } {
    return reg_clk
  }
  return core_clk
}
proc ers_pin_period { pin } {
  global core_period reg_period
  return [expr {[ers_pin_clock $pin] eq "reg_clk" ? $reg_period : $core_period}]
}
proc ers_delay { port frac clk dir } {
  global core_period reg_period ers_launch_min ers_clock_unc
  set period [expr {$clk eq "reg_clk" ? $reg_period : $core_period}]
  if { $dir eq "in" } {
    set_input_delay -max [expr {$frac * $period}] -clock $clk $port
    set_input_delay -min $ers_launch_min -clock $clk $port
  } else {
    set_output_delay -max [expr {$frac * $period}] -clock $clk $port
    set_output_delay -min [expr {$ers_clock_unc - $ers_launch_min}] -clock $clk $port
  }
}

set ers_design [current_design]
if { $ers_top } {
  # ers_top, or the top's own logic laid out alone: the ports of ers_top.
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
    set ports [get_ports $names]
    ers_delay $ports $io_frac $clk $dir
  }
  # Reset inputs: asserted asynchronously, released through the reset synchronizers of their
  # clocks, which they reach through no other logic; they are timed as inputs of those clocks
  # with no exception, so that each synchronizer stays next to its port.
  ers_delay [get_ports core_rst_n] $io_frac core_clk in
  ers_delay [get_ports reg_rst_n] $io_frac reg_clk in
  # The top's own logic alone: each unit pin has the period less the unit's delay there (an
  # output of the unit is an input here).
  foreach {dir ports} [list in [all_inputs -no_clocks] out [all_outputs]] {
    foreach port $ports {
      set name [get_name $port]
      if { [regexp {^u_([a-z_0-9]+)\.(.*)$} $name -> inst pin] } {
        set udir [expr {$dir eq "in" ? "out" : "in"}]
        set frac [expr {1.0 - [ers_unit_frac ers_$inst $pin $udir]}]
        ers_delay $port $frac [ers_pin_clock $pin] $dir
      }
    }
  }
} else {
  # A unit on its own.
  foreach {dir ports} [list in [all_inputs -no_clocks] out [all_outputs]] {
    foreach port $ports {
      set pin [get_name $port]
      ers_delay $port [ers_unit_frac $ers_design $pin $dir] [ers_pin_clock $pin] $dir
    }
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
