// ers_evt_if: a per-job-slot event pulse between units (for example: the last codeword of a job
// has passed the output merge). One cycle of valid per event; no ready: the receiver takes
// every pulse.
interface ers_evt_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic [JOB_W-1:0] slot;

  modport src(output valid, output slot);
  modport dst(input valid, input slot);
endinterface
