// ers_rddata_if: read data of one stream, in command order, read engine to its consumer.
// The beats of a command cover the bus-aligned range from addr rounded down to the bus width
// up to addr+len; the consumer drops the bytes outside [addr, addr+len) itself (it knows the
// command). first/last mark the command's first and last beat. resp is the beat's RRESP; after
// an error the engine still delivers every beat of the command (data then undefined). perr: the
// beat failed its parity check in the reorder buffer (data undefined; reported on the read
// engine's ers_perr_if, which fails a data stream's job; the consumer treats the beat as bad).
// Handshake: valid/ready, payload stable while valid and not ready.
interface ers_rddata_if #(
    parameter int DW = 128
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [DW-1:0] data;
  logic [1:0] resp;
  logic perr;
  logic first;
  logic last;
  logic [JOB_W-1:0] slot;

  modport src(
      output valid,
      output data,
      output resp,
      output perr,
      output first,
      output last,
      output slot,
      input ready
  );
  modport dst(
      input valid,
      input data,
      input resp,
      input perr,
      input first,
      input last,
      input slot,
      output ready
  );
  modport mon(
      input valid,
      input data,
      input resp,
      input perr,
      input first,
      input last,
      input slot,
      input ready
  );
endinterface
