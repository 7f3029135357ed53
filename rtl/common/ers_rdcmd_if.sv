// ers_rdcmd_if: a read command to the read engine: len bytes from byte address addr on one read
// stream, for one job slot. Any address is legal, and any length from 1 byte below 2^27 on a
// data stream (a job's count times its codeword bytes) or up to the prefetch depth's
// descriptors on the descriptor stream; the engine splits into INCR bursts of at most 16 beats
// that never cross 4 KB.
// Handshake: valid/ready, payload stable while valid and not ready.
interface ers_rdcmd_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  rd_stream_e stream;
  logic [JOB_W-1:0] slot;
  logic [ADDR_W-1:0] addr;
  logic [LEN_W-1:0] len;

  modport src(output valid, output stream, output slot, output addr, output len, input ready);
  modport dst(input valid, input stream, input slot, input addr, input len, output ready);
  modport mon(input valid, input stream, input slot, input addr, input len, input ready);
endinterface
