// ers_job_if: a dispatched job, queue manager to the packer (and packer to the output merge,
// which learns from it the global order of encode and decode jobs).
// Handshake: valid/ready, one transfer per job in dispatch order, payload stable while stalled.
interface ers_job_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  job_t job;

  modport src(output valid, output job, input ready);
  modport dst(input valid, input job, output ready);
  modport mon(input valid, input job, input ready);
endinterface
