# Etna-RS timing constraints (ASAP7: time unit ps). One file for every configuration, for
# synthesis (make synth) and layout (make pnr), of the top level and of each unit laid out on
# its own (make pnr): a unit has the core clock on its port clk, and only the register block
# has both clocks.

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
set_clock_uncertainty 50 [all_clocks]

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
# AXI4 manager, interrupt and AXI4-Lite ports: the outside logic takes 30 % of the period
# before an input and after an output.
set io_frac 0.3
proc ers_ports { names } {
  return [get_ports $names]
}
if { $ers_top } {
  set core_in [ers_ports {m_axi_awready m_axi_wready m_axi_bid m_axi_bresp m_axi_bvalid
    m_axi_arready m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid}]
  set core_out [ers_ports {m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize m_axi_awburst
    m_axi_awlock m_axi_awcache m_axi_awprot m_axi_awvalid m_axi_wdata m_axi_wstrb m_axi_wlast
    m_axi_wvalid m_axi_bready m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst
    m_axi_arlock m_axi_arcache m_axi_arprot m_axi_arvalid m_axi_rready}]
  set reg_in [ers_ports {s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata s_axil_wstrb
    s_axil_wvalid s_axil_bready s_axil_araddr s_axil_arprot s_axil_arvalid s_axil_rready}]
  set reg_out [ers_ports {s_axil_awready s_axil_wready s_axil_bresp s_axil_bvalid
    s_axil_arready s_axil_rdata s_axil_rresp s_axil_rvalid irq_cq irq_error irq_halt}]
} else {
  # A unit on its own: the neighbouring units (or the pins of the top) take the same fraction
  # of the period before each input and after each output. The register block's AXI4-Lite,
  # interrupt and register-reset ports are on reg_clk; every other port but the clocks
  # (interface signals, the synchronized core reset) is on core_clk.
  set core_in {}
  set core_out {}
  set reg_in {}
  set reg_out {}
  foreach port [all_inputs -no_clocks] {
    if { [string match {s_axil_*} [get_name $port]] || [get_name $port] == "reg_rst" } {
      lappend reg_in $port
    } else {
      lappend core_in $port
    }
  }
  foreach port [all_outputs] {
    if { [string match {s_axil_*} [get_name $port]] || [string match {irq_*} [get_name $port]] } {
      lappend reg_out $port
    } else {
      lappend core_out $port
    }
  }
}
set_input_delay [expr {$io_frac * $core_period}] -clock core_clk $core_in
set_output_delay [expr {$io_frac * $core_period}] -clock core_clk $core_out
if { [llength $reg_in] > 0 } {
  set_input_delay [expr {$io_frac * $reg_period}] -clock reg_clk $reg_in
}
if { [llength $reg_out] > 0 } {
  set_output_delay [expr {$io_frac * $reg_period}] -clock reg_clk $reg_out
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_in $reg_in]
set_load 2.0 [concat $core_out $reg_out]

# Reset inputs of the top: asserted asynchronously, released through the reset synchronizers.
# The input delay is given so that the ports are constrained; the paths from them are
# asynchronous. A unit has none (its reset inputs are the synchronizers' outputs, timed above).
if { $ers_top } {
  set_input_delay [expr {$io_frac * $core_period}] -clock core_clk [get_ports core_rst_n]
  set_input_delay [expr {$io_frac * $reg_period}] -clock reg_clk [get_ports reg_rst_n]
  set_false_path -from [get_ports {core_rst_n reg_rst_n}]
}
