// ers_wrcmd_if: a write command of one write channel: len bytes to byte address addr for one
// job slot. Any address is legal, and any length from 1 byte below 2^27 (one completion entry
// on the completion channel); the write engine splits into INCR bursts of at most 16 beats
// without 4 KB crossing and sets WSTRB on the first and last beats.
// The command's data arrive in order on the channel's ers_wrdata_if.
// Handshake: valid/ready, payload stable while valid and not ready.
interface ers_wrcmd_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [JOB_W-1:0] slot;
  logic [ADDR_W-1:0] addr;
  logic [LEN_W-1:0] len;

  modport src(output valid, output slot, output addr, output len, input ready);
  modport dst(input valid, input slot, input addr, input len, output ready);
  modport mon(input valid, input slot, input addr, input len, input ready);
endinterface
