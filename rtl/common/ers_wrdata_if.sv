// ers_wrdata_if: dense byte stream of one write channel, producer to write engine.
// Bytes 0..nbytes-1 of data are valid (byte 0 in bits 7:0); the write engine places them at the
// command's destination alignment. last marks the final beat of a command: the beats of one
// command carry exactly its len bytes. Every beat but the last of a command is full.
// Handshake: valid/ready, payload stable while valid and not ready.
interface ers_wrdata_if #(
    parameter int DW = 128
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [DW-1:0] data;
  logic [$clog2(DW/8):0] nbytes;
  logic last;

  modport src(output valid, output data, output nbytes, output last, input ready);
  modport dst(input valid, input data, input nbytes, input last, output ready);
  modport mon(input valid, input data, input nbytes, input last, input ready);
endinterface
