// Enterprise configuration: 16 symbols per cycle, t up to 16, eight queues, two solvers.
-F ../ers.f
-GP=16
-GT_MAX=16
-GN_QUEUES=8
-GN_SOLVERS=2
-GN_SLOTS=4
-GAXI_DW=128
-GAXI_MAX_RD=16
-GAXI_MAX_WR=8
-GN_PROFILES=8
-GTRACE_DEPTH=1024
