// ers_wrdone_if: a write command has all its B responses, write engine to queue manager.
// resp is the worst BRESP of the command's bursts. One pulse per command, in command order per
// channel; no ready: the queue manager takes every pulse.
interface ers_wrdone_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  wr_chan_e chan;
  logic [JOB_W-1:0] slot;
  logic [1:0] resp;

  modport src(output valid, output chan, output slot, output resp);
  modport dst(input valid, input chan, input slot, input resp);
endinterface
