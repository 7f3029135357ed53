# Hook of the flow's final report (POST_FINAL_REPORT_TCL) for make pnr. Runs in OpenROAD on
# the routed and filled design with its parasitics, and writes 6_ers_pnr.rpt next to the flow's
# reports: the routed and unrouted signal nets, the worst setup and hold slack at each corner
# (scene) of CORNERS, and OpenSTA's check of unclocked registers, ports without a delay,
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
close $ers_out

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
