// ers_rbd_rows: errata row emitter of the rebuild unit. Takes the e values of one rebuilt
// codeword with a copy of its job's row constants (so that the next job's constants may be
// computed meanwhile) and sends the rows that hold a position, ascending, one a cycle: row
// rl[k] for k = 0..nrows-1, val[l] = the value of the position j with rank k and lane l (at
// most one). A codeword with no position sends one all-zero row 0 (nrows = 1, no lane).
// The decision (ok, UNC_NONE, n_err 0, n_era e, rbd, unchecked) is offered at the load.
// Timing: load in cycle c (ld, with free); rows valid from c+2, one a cycle while errata.ready;
// free again in the cycle its last row goes into the output register, when the decision has been
// taken or is taken in that cycle, so the next codeword's first row follows the last one with no
// gap (initiation interval nrows: at P = 32 a codeword of 8 rows every 8 cycles).
// Handshakes: errata and dec valid/ready from output registers.
module ers_rbd_rows
  import ers_pkg::*;
#(
    parameter  int P      = 16,
    parameter  int T_MAX  = 16,
    localparam int NE     = 2 * T_MAX,
    localparam int LANE_W = $clog2(P),
    localparam int ROW_W  = $clog2(1024 / P),
    localparam int RK_W   = (NE > 1) ? $clog2(NE) : 1,
    localparam int NR_W   = $clog2(NE + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst,
    // codeword load
    output logic                                     free,
    input  logic                                     ld,
    input  sym_t             [   NE-1:0]             ld_val,
    input  logic             [   NE-1:0]             ld_lmask,
    input  logic             [   NE-1:0][  RK_W-1:0] ld_rank,
    input  logic             [   NE-1:0][LANE_W-1:0] ld_lane,
    input  logic             [   NE-1:0][ ROW_W-1:0] ld_rl,
    input  logic             [ NR_W-1:0]             ld_nrows,
    input  logic             [CNT_W-1:0]             ld_e,
    input  logic                                     ld_unchecked,
    input  cw_ctx_t                                  ld_ctx,
    // outputs
           ers_errata_if.src                         errata,
           ers_dec_if.src                            dec
);
  if (P < 2 || (1 << LANE_W) != P) begin : g_bad_p
    $fatal(1, "ers_rbd_rows: P must be a power of two, at least 2");
  end
  if (BEAT_W < ROW_W) begin : g_bad_row
    $fatal(1, "ers_rbd_rows: rows of 1024/P do not fit the row field");
  end

  logic re_v;
  sym_t [NE-1:0] v;
  logic [NE-1:0] lm;
  logic [NE-1:0][RK_W-1:0] rk;
  logic [NE-1:0][LANE_W-1:0] ln;
  logic [NE-1:0][ROW_W-1:0] rl;
  logic [NR_W-1:0] nrows;
  cw_ctx_t ctx;
  logic [NR_W-1:0] k;  // next row to send
  logic emit;
  logic emit_last;
  logic [P-1:0][SYM_W-1:0] row_val;

  // The load may come in the cycle of the last row's emission and of the decision's take: both
  // output registers then take their last transfer of the codeword as the new one is loaded.
  assign free      = (!re_v || emit_last) && (!dec.valid || dec.ready);
  assign emit      = re_v && (!errata.valid || errata.ready);
  assign emit_last = emit && (k == nrows - NR_W'(1));

  always_comb begin
    for (int l = 0; l < P; l++) begin
      row_val[l] = '0;
      for (int j = 0; j < NE; j++) begin
        if (lm[j] && rk[j] == k[RK_W-1:0] && ln[j] == LANE_W'(l)) row_val[l] = row_val[l] | v[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      re_v         <= 1'b0;
      errata.valid <= 1'b0;
      dec.valid    <= 1'b0;
    end else begin
      if (ld) re_v <= 1'b1;
      else if (emit_last) re_v <= 1'b0;
      if (emit) errata.valid <= 1'b1;
      else if (errata.ready) errata.valid <= 1'b0;
      if (ld) dec.valid <= 1'b1;
      else if (dec.ready) dec.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ld) begin
      v     <= ld_val;
      lm    <= ld_lmask;
      rk    <= ld_rank;
      ln    <= ld_lane;
      rl    <= ld_rl;
      nrows <= ld_nrows;
      ctx   <= ld_ctx;
      k     <= '0;
    end else if (emit) begin
      k <= k + NR_W'(1);
    end
    if (emit) begin
      errata.row  <= BEAT_W'(rl[k[RK_W-1:0]]);
      errata.val  <= row_val;
      errata.last <= (k == nrows - NR_W'(1));
      errata.ctx  <= ctx;
    end
    if (ld) begin
      dec.ok        <= 1'b1;
      dec.reason    <= UNC_NONE;
      dec.n_err     <= '0;
      dec.n_era     <= ld_e;
      dec.rbd       <= 1'b1;
      dec.unchecked <= ld_unchecked;
      dec.ctx       <= ld_ctx;
    end
  end
endmodule
