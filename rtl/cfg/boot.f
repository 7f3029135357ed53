// Boot configuration: 4 symbols per cycle, t up to 4, two queues, one solver.
-F ../ers.f
-GP=4
-GT_MAX=4
-GN_QUEUES=2
-GN_SOLVERS=1
-GN_SLOTS=2
-GAXI_DW=32
-GAXI_MAX_RD=4
-GAXI_MAX_WR=4
-GN_PROFILES=2
-GTRACE_DEPTH=16
