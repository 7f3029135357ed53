// ers_jobstat_if: per-slot job state broadcast by the queue manager.
// failed[s] rises when job slot s fails (AXI error) or is aborted, and stays high until the slot
// is dispatched again. Then the read engine issues no new bursts for the slot, the packer marks
// the slot's codewords discard (a cut codeword is completed with dummy beats), the buffer
// releases them without output, and the write engine completes issued bursts with WSTRB = 0.
interface ers_jobstat_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic [N_JOBS-1:0] failed;

  modport src(output failed);
  modport mon(input failed);
endinterface
