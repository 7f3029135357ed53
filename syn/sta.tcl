# Static timing and area of the synthesized netlist (OpenSTA): setup and hold at the slow
# corner, hold also at the fast corner.
# Environment: ERS_WORK (the configuration's flow folder), ERS_ROOT, CONFIG, ERS_UNIT (a unit
# synthesized on its own, optional), ERS_LIBS (the flow's LIB_FILES of the slow corner),
# ERS_BC_LIBS (those of the fast corner). Stops when a library list is empty.
# Writes timing.rpt, paths.json and area.rpt in the current folder; syn/summary.py reads them.
set work $::env(ERS_WORK)
set top ers_top
set nick ers_$::env(CONFIG)
if { [info exists ::env(ERS_UNIT)] && $::env(ERS_UNIT) ne "" } {
  set top $::env(ERS_UNIT)
  set nick ${top}_$::env(CONFIG)
}
# The flow's synthesis result (the netlist that make pnr and make gate read too).
set netlist $work/results/asap7/$nick/base/1_2_yosys.v
foreach var {ERS_LIBS ERS_BC_LIBS} {
  if { ![info exists ::env($var)] || [string trim $::env($var)] eq "" } {
    puts "sta.tcl: $var is empty (the libraries of a corner are missing)"
    exit 1
  }
}
define_corners WC BC
foreach lib $::env(ERS_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(ERS_BC_LIBS) {
  read_liberty -corner BC $lib
}
file delete -force timing.rpt paths.json area.rpt
read_verilog $netlist
link_design $top
read_sdc $::env(ERS_ROOT)/syn/ers.sdc

proc mark { file name } {
  set fp [open $file a]
  puts $fp "=== section: $name"
  close $fp
}

# The netlist before placement has no buffer trees: the synchronized resets drive thousands
# of flops from one cell. Their paths are timed in a path group of their own, reported apart
# from the data paths' groups (the layout buffers them and times them with the rest).
set rst_cells [get_cells -hierarchical -quiet *rst_sync*rst_out*]
if { $top ne "ers_top" } {
  # A unit on its own: its reset inputs stand for the synchronizers' outputs.
  set rst_cells [get_ports -quiet {rst core_rst reg_rst}]
}
mark timing.rpt reset_paths
if { [llength $rst_cells] > 0 } {
  group_path -name reset -from $rst_cells
  foreach {check min_max} {setup max hold min} {
    set fp [open timing.rpt a]
    puts $fp "reset $check"
    close $fp
    report_checks -corner WC -path_group reset -path_delay $min_max -format end \
      -group_path_count 3 -endpoint_path_count 1 -digits 1 >> timing.rpt
  }
} else {
  set fp [open timing.rpt a]
  puts $fp "no reset synchronizer found"
  close $fp
}
mark timing.rpt worst_slack_per_group
# The clocks of the design (a unit on its own has the core clock only, the register block both):
# syn/summary.py requires the three groups of each.
set fp [open timing.rpt a]
puts $fp "clocks [lsort [lmap c [get_clocks *] {get_name $c}]]"
close $fp
foreach g {core_clk reg_clk} {
  if { [llength [get_clocks -quiet $g]] == 0 } {
    continue
  }
  set fp [open timing.rpt a]
  puts $fp "group $g setup"
  close $fp
  report_checks -corner WC -path_group $g -path_delay max -format end -group_path_count 1 \
    -digits 1 >> timing.rpt
  set fp [open timing.rpt a]
  puts $fp "group $g hold"
  close $fp
  report_checks -corner WC -path_group $g -path_delay min -format end -group_path_count 1 \
    -digits 1 >> timing.rpt
  set fp [open timing.rpt a]
  puts $fp "group $g hold_fast"
  close $fp
  report_checks -corner BC -path_group $g -path_delay min -format end -group_path_count 1 \
    -digits 1 >> timing.rpt
}
mark timing.rpt worst_paths_full
report_checks -corner WC -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 >> timing.rpt
# Constraint check: unclocked registers, ports without a delay, unconstrained endpoints, loops;
# syn/summary.py fails on any line in this section (an empty check passes).
mark timing.rpt check_setup
sta::redirect_file_append_begin timing.rpt
check_setup -verbose -no_clock -no_input_delay -no_output_delay -unconstrained_endpoints \
  -multiple_clock -loops -generated_clocks
sta::redirect_file_end
mark timing.rpt end

# The 40 worst endpoints of each data path group, one path each, with start and end points.
set data_groups {}
foreach clk [get_clocks *] {
  lappend data_groups [get_name $clk]
}
report_checks -corner WC -path_group $data_groups -path_delay max \
  -group_path_count 40 -endpoint_path_count 1 -unique_paths_to_endpoint -format json > paths.json

# Area: every leaf cell with its hierarchical name, library cell and area.
mark area.rpt cells
set fp [open area.rpt a]
set cell_area [dict create]
foreach inst [get_cells -hierarchical *] {
  set ref [get_property $inst ref_name]
  if { ![dict exists $cell_area $ref] } {
    set lc [get_lib_cells -quiet */$ref]
    dict set cell_area $ref [expr { [llength $lc] ? [get_property [lindex $lc 0] area] : "" }]
  }
  set a [dict get $cell_area $ref]
  if { $a ne "" } {
    puts $fp "[get_full_name $inst] $ref $a"
  }
}
close $fp
mark area.rpt end
