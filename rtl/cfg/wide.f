// Wide configuration (next release): 32 symbols per cycle, t up to 16, eight queues, four
// solvers, eight codeword buffer slots, 256-bit AXI.
-F ../ers.f
-GP=32
-GT_MAX=16
-GN_QUEUES=8
-GN_SOLVERS=4
-GN_SLOTS=8
-GAXI_DW=256
-GAXI_MAX_RD=16
-GAXI_MAX_WR=8
-GN_PROFILES=8
-GTRACE_DEPTH=1024
