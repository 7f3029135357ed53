# Hook of the flow's final report (POST_FINAL_REPORT_TCL) for make pnr. Runs in OpenROAD on
# the routed and filled design with its parasitics, and writes 6_ers_pnr.rpt next to the flow's
# reports: the routed and unrouted signal nets, the worst setup and hold slack at each corner
# (scene) of CORNERS, the violations of the library's slew, capacitance and fanout limits, the
# clock tree's latency (OpenSTA's report_clock_latency: the insertion delay from the clock port
# to the piece's flops), and OpenSTA's check of unclocked registers, ports without a delay,
# unconstrained endpoints, loops and clocks. syn/pnr/summary.py reads it with the router's DRC
# report.
set ers_rpt [file join $::env(REPORTS_DIR) 6_ers_pnr.rpt]
set ers_out [open $ers_rpt w]

# A signal net with two or more pins needs wire; one without it was not routed.
set ers_routed 0
set ers_unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr ers_unrouted
  } else {
    incr ers_routed
  }
}
puts $ers_out "nets routed $ers_routed"
puts $ers_out "nets unrouted $ers_unrouted"

# Worst slack per corner: setup on the max paths, hold on the min paths (ps), in full precision
# (%g): rounded to 0.1 ps, a slack between -0.05 and 0 would read as zero and pass.
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set paths [find_timing_paths -path_delay $min_max -scenes $corner -sort_by_slack \
      -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts $ers_out "slack $corner $check none"
    } else {
      set path [lindex $paths 0]
      puts $ers_out [format "slack %s %s %g %s" $corner $check [get_property $path slack] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# The cells' delays hold within the ranges of their tables: a net past a pin's maximum slew or
# capacitance (or a fanout limit, where the library sets one) is a violation at any corner.
puts $ers_out [format "limits slew %d capacitance %d fanout %d" \
  [sta::max_slew_violation_count] [sta::max_capacitance_violation_count] \
  [sta::max_fanout_violation_count]]
close $ers_out

# The clock tree's insertion delay per clock (latest and earliest arrival at the piece's flops),
# which the assembled design's clock tree must be able to match at every piece.
set ers_lat [open $ers_rpt a]
puts $ers_lat "clock_latency begin"
close $ers_lat
sta::redirect_file_append_begin $ers_rpt
report_clock_latency -digits 1
sta::redirect_file_end
set ers_lat [open $ers_rpt a]
puts $ers_lat "clock_latency end"
close $ers_lat

# Constraint check (its warnings name what is missing); an empty section passes.
set ers_chk [open $ers_rpt a]
puts $ers_chk "check_setup begin"
close $ers_chk
sta::redirect_file_append_begin $ers_rpt
check_setup -verbose -no_clock -no_input_delay -no_output_delay -unconstrained_endpoints \
  -multiple_clock -loops -generated_clocks
sta::redirect_file_end
set ers_chk [open $ers_rpt a]
puts $ers_chk "check_setup end"
close $ers_chk
