# Static timing and area of the synthesized netlist at the slow corner (OpenSTA).
# Environment: ERS_WORK (the configuration's flow folder), ERS_ROOT, CONFIG, ERS_LIBS (the
# flow's LIB_FILES of the slow corner). Writes timing.rpt, paths.json and area.rpt in the
# current folder; syn/summary.py reads them.
set work $::env(ERS_WORK)
set nick ers_$::env(CONFIG)
set netlist $work/results/asap7/$nick/base/1_synth.v
if { ![file exists $netlist] } {
  set netlist $work/results/asap7/$nick/base/1_2_yosys.v
}
foreach lib $::env(ERS_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
link_design ers_top
read_sdc $::env(ERS_ROOT)/syn/ers.sdc

# The netlist before placement has no buffer trees: the synchronized resets drive thousands
# of flops from one cell. Their paths are reported apart (the layout buffers them) and left out
# of the data-path reports.
set rst_cells [get_cells -hierarchical -quiet *u_rst_sync*rst_out*]
set fp [open timing.rpt w]
puts $fp "=== section: reset_paths"
if { [llength $rst_cells] > 0 } {
  puts $fp [report_checks -from $rst_cells -path_delay max -format end -group_path_count 3 \
    -endpoint_path_count 1 -digits 1]
  set_false_path -from $rst_cells
} else {
  puts $fp "no reset synchronizer found"
}
puts $fp "=== section: worst_slack_per_group"
foreach g {core_clk reg_clk} {
  set path [find_timing_paths -path_group $g -path_delay max -group_path_count 1]
  if { [llength $path] == 0 } {
    puts $fp "$g none"
  } else {
    puts $fp "$g [format %.1f [get_property [lindex $path 0] slack]]"
  }
}
foreach g {core_clk reg_clk} {
  set path [find_timing_paths -path_group $g -path_delay min -group_path_count 1]
  if { [llength $path] > 0 } {
    puts $fp "$g.hold [format %.1f [get_property [lindex $path 0] slack]]"
  }
}
puts $fp "=== section: worst_paths_full"
puts $fp [report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1]
puts $fp "=== section: end"
close $fp

# The 40 worst endpoints of each group, one path each, with start and end points.
set fp [open paths.json w]
puts $fp [report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format json]
close $fp

# Area: every leaf cell with its hierarchical name, library cell and area.
set fp [open area.rpt w]
puts $fp "=== section: cells"
foreach inst [get_cells -hierarchical *] {
  set lc [get_lib_cells -quiet -of_objects $inst]
  if { $lc eq "" } { continue }
  puts $fp "[get_full_name $inst] [get_name $lc] [get_property $lc area]"
}
puts $fp "=== section: end"
close $fp
