// ers_cbuf_arb: merges the errata rows and the decisions of two sources (0: Chien search,
// 1: rebuild unit) into the one errata and one decision stream of the codeword buffer. Both are
// slot-addressed (ctx.buf_slot), so the merge needs no order between the sources; each source's
// own order is kept. Per stream (two instances of ers_cbuf_arb_ch): a register stage on the
// output and a one-entry hold register per input, so every ready is a register and no path
// runs from the buffer's ready to a source.
// Arbitration per transfer (a row or a decision), round robin: when both sources have a
// transfer for the output register, the one not served last goes; a source alone goes at once.
// Fairness: with the output draining, a waiting source is served within two cycles; a source
// alone passes at one transfer a cycle, and both together share the output one for one.
// Latency: one cycle (input handshake to output valid), with no backpressure.
// Handshakes: valid/ready on all ports; in*.ready are registers (high while the input's hold
// register is empty); out.valid and payload are registers.
module ers_cbuf_arb
  import ers_pkg::*;
#(
    parameter int P = 16,
    localparam int ERR_W = BEAT_W + P * SYM_W + 1 + $bits(cw_ctx_t),
    localparam int DEC_W = 1 + $bits(unc_reason_e) + 2 * CNT_W + 2 + $bits(cw_ctx_t)
) (
    input logic             clk,
    input logic             rst,
    // errata rows
          ers_errata_if.dst errata_csee,  // source 0: Chien search (every row of a codeword)
          ers_errata_if.dst errata_rbd,   // source 1: rebuild unit (sparse rows)
          ers_errata_if.src errata,       // to the codeword buffer
    // decisions
          ers_dec_if.dst    dec_csee,     // source 0: Chien search
          ers_dec_if.dst    dec_rbd,      // source 1: rebuild unit
          ers_dec_if.src    dec           // to the codeword buffer
);
  logic [      1:0]            e_in_valid;
  logic [      1:0]            e_in_ready;
  logic [      1:0][ERR_W-1:0] e_in_data;
  logic [ERR_W-1:0]            e_out_data;
  logic [      1:0]            d_in_valid;
  logic [      1:0]            d_in_ready;
  logic [      1:0][DEC_W-1:0] d_in_data;
  logic [DEC_W-1:0]            d_out_data;

  // ---------------------------------------------------------------- errata rows
  assign e_in_valid = {errata_rbd.valid, errata_csee.valid};
  assign e_in_data[0] = {errata_csee.row, errata_csee.val, errata_csee.last, errata_csee.ctx};
  assign e_in_data[1] = {errata_rbd.row, errata_rbd.val, errata_rbd.last, errata_rbd.ctx};
  assign errata_csee.ready = e_in_ready[0];
  assign errata_rbd.ready = e_in_ready[1];

  ers_cbuf_arb_ch #(
      .W(ERR_W)
  ) u_err (
      .clk      (clk),
      .rst      (rst),
      .in_valid (e_in_valid),
      .in_ready (e_in_ready),
      .in_data  (e_in_data),
      .out_valid(errata.valid),
      .out_ready(errata.ready),
      .out_data (e_out_data)
  );

  assign {errata.row, errata.val, errata.last, errata.ctx} = e_out_data;

  // ---------------------------------------------------------------- decisions
  assign d_in_valid = {dec_rbd.valid, dec_csee.valid};
  assign d_in_data[0] = {
    dec_csee.ok,
    dec_csee.reason,
    dec_csee.n_err,
    dec_csee.n_era,
    dec_csee.rbd,
    dec_csee.unchecked,
    dec_csee.ctx
  };
  assign d_in_data[1] = {
    dec_rbd.ok,
    dec_rbd.reason,
    dec_rbd.n_err,
    dec_rbd.n_era,
    dec_rbd.rbd,
    dec_rbd.unchecked,
    dec_rbd.ctx
  };
  assign dec_csee.ready = d_in_ready[0];
  assign dec_rbd.ready = d_in_ready[1];

  ers_cbuf_arb_ch #(
      .W(DEC_W)
  ) u_dec (
      .clk      (clk),
      .rst      (rst),
      .in_valid (d_in_valid),
      .in_ready (d_in_ready),
      .in_data  (d_in_data),
      .out_valid(dec.valid),
      .out_ready(dec.ready),
      .out_data (d_out_data)
  );

  assign {dec.ok, dec.reason, dec.n_err, dec.n_era, dec.rbd, dec.unchecked, dec.ctx} = d_out_data;
endmodule
