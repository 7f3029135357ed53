// ers_wrdone_if: write engine to queue manager: command completions and write errors.
// wrdone (valid, chan, slot, resp): a write command has all its B responses; resp is the worst
// BRESP of the command's bursts. One pulse per command, in command order per channel.
// Write error (err, err_chan, err_slot, err_resp): a data or status burst of job slot err_slot
// on channel err_chan was answered err_resp (SLVERR or DECERR). One pulse per such burst, never
// after its command's wrdone (with it, or before it for an earlier burst); completion entries
// never pulse it. The queue manager fails the job at once, as after a read error.
// No ready: the queue manager takes every pulse.
interface ers_wrdone_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  // command completion
  logic valid;
  wr_chan_e chan;
  logic [JOB_W-1:0] slot;
  logic [1:0] resp;
  // write error of a data or status burst
  logic err;
  wr_chan_e err_chan;
  logic [JOB_W-1:0] err_slot;
  logic [1:0] err_resp;

  modport src(
      output valid,
      output chan,
      output slot,
      output resp,
      output err,
      output err_chan,
      output err_slot,
      output err_resp
  );
  modport dst(
      input valid,
      input chan,
      input slot,
      input resp,
      input err,
      input err_chan,
      input err_slot,
      input err_resp
  );
endinterface
