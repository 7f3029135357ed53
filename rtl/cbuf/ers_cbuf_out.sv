// ers_cbuf_out: correction stage, output buffer and parity reports of the codeword buffer.
// The row issued in cycle t has its RAM words (codeword row and errata row) in t+1; the corrected
// row is codeword XOR errata (errata of a correctable codeword's rows that their source sent),
// lanes not valid set to zero, written into the output FIFO at the end of t+1: out valid in t+2.
// A row whose decision was not known at its issue (the first row of a release) takes ok from the
// decision taken in this cycle, or holds (cor_hold, the RAM outputs keep their words while
// nothing is read) until the decision is taken; a decision that discards the codeword turns the
// row into its one empty beat (eof, no valid lane, ctx.discard).
// Parity: a row written into the FIFO uses its codeword word when it was read and is not the
// empty beat, its errata word when the errata are applied (ok, row read); a used word whose
// parity check failed is reported on perr_valid[0] (codeword buffer) or [1] (errata store) in
// the cycle after the FIFO write, with the word address and the codeword's job slot.
// Credits: a row is issued only while the correction register and the FIFO together hold fewer
// than OUT_DEPTH rows, so the FIFO never overflows; OUT_DEPTH = 3 covers the issue-to-pop loop
// and gives one row per cycle with out_ready high. The erasure flags are not passed on (era 0).
// Handshake: out is valid/ready from the FIFO storage; out_credit is a function of registers.
module ers_cbuf_out
  import ers_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                     clk,
    input  logic                                     rst,
    // issued row
    input  logic                                     issue,
    input  logic                                     iss_sof,
    input  logic                                     iss_eof,
    input  logic    [         P-1:0]                 iss_lane_vld,
    input  logic                                     iss_known,
    input  logic                                     iss_ok,
    input  cw_ctx_t                                  iss_ctx,
    input  logic                                     iss_rd,        // codeword row read
    input  logic                                     iss_erd,       // errata row read
    input  logic    [PAR_ADDR_W-1:0]                 iss_addr,      // codeword buffer word
    input  logic    [PAR_ADDR_W-1:0]                 iss_eaddr,     // errata store word
    output logic                                     out_credit,
    output logic                                     cor_hold,
    // owed decision taken in this cycle (the first row waits for it)
    input  logic                                     owed_take,
    input  logic                                     take_ok,
    input  logic                                     owed_disc,
    // RAM read data (one cycle after the issue)
    input  sym_t    [         P-1:0]                 cw_rd_data,
    input  sym_t    [         P-1:0]                 err_rd_data,
    input  logic                                     cw_rd_perr,    // a byte failed parity
    input  logic                                     err_rd_perr,   // a byte failed parity
    // parity error reports: 0 codeword buffer, 1 errata store
    output logic    [           1:0]                 perr_valid,
    output logic    [           1:0][PAR_ADDR_W-1:0] perr_addr,
    output logic    [     JOB_W-1:0]                 perr_slot,
    // output stream (ers_sym_if source fields)
    output logic                                     out_valid,
    input  logic                                     out_ready,
    output sym_t    [         P-1:0]                 out_sym,
    output logic    [         P-1:0]                 out_era,
    output logic    [         P-1:0]                 out_lane_vld,
    output logic                                     out_sof,
    output logic                                     out_eof,
    output cw_ctx_t                                  out_ctx
);
  localparam int OUT_DEPTH = 3;
  localparam int OCNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_W = P * SYM_W + P + 2 + $bits(cw_ctx_t);

  logic                     cor_valid;
  logic                     cor_sof;
  logic                     cor_eof;
  logic    [         P-1:0] cor_lane_vld;
  logic                     cor_known;
  logic                     cor_ok;
  cw_ctx_t                  cor_ctx;
  logic                     cor_fire;
  logic                     eff_ok;
  logic                     err_apply;
  logic                     to_empty;  // the waiting row becomes an empty beat
  logic    [         P-1:0] eff_lane_vld;
  cw_ctx_t                  eff_ctx;
  sym_t    [         P-1:0] cor_sym;
  logic    [    OCNT_W-1:0] fifo_count;
  logic                     fifo_wr_ready;
  logic                     unused_wr_ready;
  logic    [     OUT_W-1:0] fifo_wr_data;
  logic    [     OUT_W-1:0] fifo_rd_data;
  logic                     cor_rd;
  logic                     cor_erd;
  logic    [PAR_ADDR_W-1:0] cor_addr;
  logic    [PAR_ADDR_W-1:0] cor_eaddr;
  logic                     cw_used;  // the row written now uses its codeword word
  logic                     err_used;  // and its errata word

  assign out_credit = (OCNT_W'(cor_valid) + fifo_count) < OCNT_W'(OUT_DEPTH);
  assign cor_fire = cor_valid && (cor_known || owed_take);
  assign cor_hold = cor_valid && !cor_fire;
  assign eff_ok = cor_known ? cor_ok : take_ok;
  // A row that its source did not send was not read: its errata values are zero.
  assign err_apply = eff_ok && cor_erd;
  assign to_empty = !cor_known && owed_disc;
  assign eff_lane_vld = to_empty ? '0 : cor_lane_vld;

  always_comb begin : p_eff_ctx
    eff_ctx = cor_ctx;
    if (to_empty) eff_ctx.discard = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) cor_valid <= 1'b0;
    else cor_valid <= issue || cor_hold;
  end

  // Enabled by the issue only: a held row keeps its registers (no issue while holding).
  always_ff @(posedge clk) begin
    if (issue) begin
      cor_sof      <= iss_sof;
      cor_eof      <= iss_eof;
      cor_lane_vld <= iss_lane_vld;
      cor_known    <= iss_known;
      cor_ok       <= iss_ok;
      cor_ctx      <= iss_ctx;
      cor_rd       <= iss_rd;
      cor_erd      <= iss_erd;
      cor_addr     <= iss_addr;
      cor_eaddr    <= iss_eaddr;
    end
  end

  always_comb begin : p_correct
    for (int l = 0; l < P; l++) begin
      cor_sym[l] = eff_lane_vld[l] ? (cw_rd_data[l] ^ (err_apply ? err_rd_data[l] : '0)) : '0;
    end
  end

  assign fifo_wr_data = {cor_sym, eff_lane_vld, cor_sof, cor_eof || to_empty, eff_ctx};
  // The credits guarantee room for every write (the bound checker asserts wr_ready).
  assign unused_wr_ready = fifo_wr_ready;

  ers_fifo #(
      .W    (OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(cor_fire),
      .wr_ready(fifo_wr_ready),
      .wr_data (fifo_wr_data),
      .rd_valid(out_valid),
      .rd_ready(out_ready),
      .rd_data (fifo_rd_data),
      .count   (fifo_count)
  );

  assign {out_sym, out_lane_vld, out_sof, out_eof, out_ctx} = fifo_rd_data;
  assign out_era = '0;

  // ---------------------------------------------------------------- parity error reports
  // Words read and not used (a discarded row, errata of a codeword not corrected) never report.
  assign cw_used = cor_fire && cor_rd && !to_empty;
  assign err_used = cor_fire && err_apply && !to_empty;

  always_ff @(posedge clk) begin
    if (rst) perr_valid <= '0;
    else perr_valid <= {err_used && err_rd_perr, cw_used && cw_rd_perr};
  end

  always_ff @(posedge clk) begin
    if (cor_fire) begin
      perr_addr[0] <= cor_addr;
      perr_addr[1] <= cor_eaddr;
      perr_slot    <= cor_ctx.slot;
    end
  end
endmodule
