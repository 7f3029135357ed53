// ers_rec_if: status record of one decoded codeword, codeword buffer to the status-record
// gatherer of the data mover (and monitored by the queue manager for completion counts).
// Issued in release order, one per codeword of decode and combine jobs, discarded codewords
// included (rec.reason = UNC_DISCARDED, the gatherer writes nothing for them).
// Handshake: valid/ready, payload stable while valid and not ready.
interface ers_rec_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  status_rec_t rec;
  cw_ctx_t ctx;

  modport src(output valid, output rec, output ctx, input ready);
  modport dst(input valid, input rec, input ctx, output ready);
  modport mon(input valid, input rec, input ctx, input ready);
endinterface
