// ers_cbuf_out: correction stage and output buffer of the codeword buffer.
// The row issued in cycle t has its RAM words (codeword row and errata row) in t+1; the corrected
// row is codeword XOR errata (errata only for a correctable codeword), with the symbols of lanes
// that are not valid set to zero, and is written into the output FIFO at the end of t+1, so out
// is valid in t+2 at the earliest. A row whose codeword decision was not known at its issue (the
// first row of a release) takes ok from the decision taken in this cycle, or holds (cor_hold,
// the RAM outputs keep their words while nothing is read) until the decision is taken.
// Credits: a row is issued only while the correction register and the FIFO together hold fewer
// than OUT_DEPTH rows, so the FIFO never overflows; OUT_DEPTH = 3 covers the issue-to-pop loop
// and gives one row per cycle with out_ready high. The erasure flags are not passed on (era 0).
// Handshake: out is valid/ready from the FIFO storage; out_credit is a function of registers.
module ers_cbuf_out
  import ers_pkg::*;
#(
    parameter int P = 16
) (
    input  logic            clk,
    input  logic            rst,
    // issued row
    input  logic            issue,
    input  logic            iss_sof,
    input  logic            iss_eof,
    input  logic    [P-1:0] iss_lane_vld,
    input  logic            iss_known,
    input  logic            iss_ok,
    input  cw_ctx_t         iss_ctx,
    output logic            out_credit,
    output logic            cor_hold,
    // owed decision taken in this cycle (the first row waits for it)
    input  logic            owed_take,
    input  logic            take_ok,
    // RAM read data (one cycle after the issue)
    input  sym_t    [P-1:0] cw_rd_data,
    input  sym_t    [P-1:0] err_rd_data,
    // output stream (ers_sym_if source fields)
    output logic            out_valid,
    input  logic            out_ready,
    output sym_t    [P-1:0] out_sym,
    output logic    [P-1:0] out_era,
    output logic    [P-1:0] out_lane_vld,
    output logic            out_sof,
    output logic            out_eof,
    output cw_ctx_t         out_ctx
);
  localparam int OUT_DEPTH = 3;
  localparam int OCNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_W = P * SYM_W + P + 2 + $bits(cw_ctx_t);

  logic                 cor_valid;
  logic                 cor_sof;
  logic                 cor_eof;
  logic    [     P-1:0] cor_lane_vld;
  logic                 cor_known;
  logic                 cor_ok;
  cw_ctx_t              cor_ctx;
  logic                 cor_fire;
  logic                 eff_ok;
  sym_t    [     P-1:0] cor_sym;
  logic    [OCNT_W-1:0] fifo_count;
  logic                 fifo_wr_ready;
  logic                 unused_wr_ready;
  logic    [ OUT_W-1:0] fifo_wr_data;
  logic    [ OUT_W-1:0] fifo_rd_data;

  assign out_credit = (OCNT_W'(cor_valid) + fifo_count) < OCNT_W'(OUT_DEPTH);
  assign cor_fire = cor_valid && (cor_known || owed_take);
  assign cor_hold = cor_valid && !cor_fire;
  assign eff_ok = cor_known ? cor_ok : take_ok;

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
    end
  end

  always_comb begin : p_correct
    for (int l = 0; l < P; l++) begin
      cor_sym[l] = cor_lane_vld[l] ? (cw_rd_data[l] ^ (eff_ok ? err_rd_data[l] : '0)) : '0;
    end
  end

  assign fifo_wr_data = {cor_sym, cor_lane_vld, cor_sof, cor_eof, cor_ctx};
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
endmodule
