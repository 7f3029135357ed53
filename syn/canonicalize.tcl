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
