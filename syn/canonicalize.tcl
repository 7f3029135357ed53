# Hook of the flow's canonicalize step (SYNTH_CANONICALIZE_TCL): slang leaves the processes
# unconverted (--no-proc), and they are converted here without proc_prune, as in make elab:
# pruning the redundant assignments of the large unrolled GF processes takes most of the run
# time and removes nothing that opt does not remove later. proc_rom is left out too: the
# constant tables (the GF inverse ROMs) stay logic, as their RTL says, instead of becoming
# memories that the flow's memory limit refuses.
foreach pass {proc_clean proc_rmdead proc_init proc_arst proc_mux proc_dlatch proc_dff
  proc_memwr proc_clean} {
  yosys $pass
}

# Every unit of ers_top stays a module of its own (the flow keeps only modules past
# SYNTH_MINIMUM_KEEP_SIZE otherwise, and a unit that is mostly macros or submodules falls
# below it), so that make pnr can take each unit out of the netlist and lay it out. A unit that
# the configuration does not have (the rebuild unit and the errata merge in enterprise) is
# passed over; make pnr's cut (syn/pnr/unit.tcl) stops on a unit that is not a module.
foreach unit {ers_regs ers_qm ers_prof ers_dm ers_rc ers_enc ers_syn ers_era ers_rbd
  ers_kes_bank ers_csee ers_cbuf_arb ers_cbuf ers_dbg} {
  set unit_module "${unit}\$ers_top.u_[string range $unit 4 end]"
  if { [llength [tee -q -s result.string select -list-mod "=$unit_module"]] > 0 } {
    yosys setattr -mod -set keep_hierarchy 1 "=$unit_module"
  }
}
