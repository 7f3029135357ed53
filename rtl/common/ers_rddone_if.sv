// ers_rddone_if: a read command has received all its R beats, read engine to queue manager.
// resp is the worst RRESP of the command's R beats (a dummy beat counts as OKAY); stream and
// slot name the command. One pulse per command; no ready: the queue manager takes every pulse.
// With the per-job count of issued commands it tells the queue manager that no read of a job is
// outstanding.
interface ers_rddone_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  rd_stream_e stream;
  logic [JOB_W-1:0] slot;
  logic [1:0] resp;

  modport src(output valid, output stream, output slot, output resp);
  modport dst(input valid, input stream, input slot, input resp);
endinterface
