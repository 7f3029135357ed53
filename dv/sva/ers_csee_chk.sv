// ers_csee_chk: checker bound into ers_csee.
// Protocol of the three interfaces (ers_chk_vr); the output FIFOs are never written without room
// (the issue credits); a result is taken only while the shadow set is free and never in the
// cycle the shadow set moves into the scan set; errata rows of a codeword come in order 0, 1, ..
// with last on the final row and restart at 0; a decision is offered only after its codeword's
// last errata row has been taken; the decision fields are consistent (reason UNC_NONE exactly
// when ok, no errors counted when not ok).
module ers_csee_chk
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16
) (
    input logic                                clk,
    input logic                                rst,
    // loc (in)
    input logic                                in_valid,
    input logic                                in_ready,
    input logic        [(5*T_MAX+2)*SYM_W-1:0] in_coef,
    input logic        [        2*CNT_W+2-1:0] in_flags,
    input cw_ctx_t                             in_ctx,
    // errata
    input logic                                e_valid,
    input logic                                e_ready,
    input logic        [           BEAT_W-1:0] e_row,
    input logic        [          P*SYM_W-1:0] e_val,
    input logic                                e_last,
    input cw_ctx_t                             e_ctx,
    // dec
    input logic                                d_valid,
    input logic                                d_ready,
    input logic                                d_ok,
    input unc_reason_e                         d_reason,
    input logic        [            CNT_W-1:0] d_n_err,
    input logic        [            CNT_W-1:0] d_n_era,
    input cw_ctx_t                             d_ctx,
    // internals
    input logic                                s2_valid,
    input logic                                err_wr_ready,
    input logic                                dec_wr,
    input logic                                dec_wr_ready,
    input logic                                sh_valid,
    input logic                                load,
    input logic                                start
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  // in_coef: sigma (T_MAX+1), gamma (2*T_MAX+1) and omega (2*T_MAX) coefficients.
  localparam int IN_W = (5 * T_MAX + 2) * SYM_W + 2 * CNT_W + 2 + $bits(cw_ctx_t);
  localparam int E_W = BEAT_W + P * SYM_W + 1 + $bits(cw_ctx_t);
  localparam int D_W = 1 + $bits(unc_reason_e) + 2 * CNT_W + $bits(cw_ctx_t);

  ers_chk_vr #(
      .W   (IN_W),
      .NAME("ers_csee.in")
  ) u_vr_in (
      .clk    (clk),
      .rst    (rst),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_coef, in_flags, in_ctx})
  );
  ers_chk_vr #(
      .W   (E_W),
      .NAME("ers_csee.errata")
  ) u_vr_err (
      .clk    (clk),
      .rst    (rst),
      .valid  (e_valid),
      .ready  (e_ready),
      .payload({e_row, e_val, e_last, e_ctx})
  );
  ers_chk_vr #(
      .W   (D_W),
      .NAME("ers_csee.dec")
  ) u_vr_dec (
      .clk    (clk),
      .rst    (rst),
      .valid  (d_valid),
      .ready  (d_ready),
      .payload({d_ok, d_reason, d_n_err, d_n_era, d_ctx})
  );

  a_err_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) s2_valid |-> err_wr_ready)
  else $error("ers_csee: errata row issued without FIFO room");

  a_dec_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) dec_wr |-> dec_wr_ready)
  else $error("ers_csee: decision written without FIFO room");

  a_in_ready_shadow :
  assert property (@(posedge clk) disable iff (chk_off) in_ready == !sh_valid)
  else $error("ers_csee: in.ready is not the free shadow set");

  a_load_start_excl :
  assert property (@(posedge clk) disable iff (chk_off) !(load && start))
  else $error("ers_csee: result taken while the shadow set moves into the scan set");

  // Row order and decisions after rows, with reference counters.
  logic [BEAT_W-1:0] exp_row;
  logic [      31:0] n_last;
  logic [      31:0] n_dec;

  always_ff @(posedge clk) begin
    if (rst) begin
      exp_row <= '0;
      n_last  <= '0;
      n_dec   <= '0;
    end else begin
      if (e_valid && e_ready) exp_row <= e_last ? '0 : e_row + BEAT_W'(1);
      if (e_valid && e_ready && e_last) n_last <= n_last + 32'd1;
      if (d_valid && d_ready) n_dec <= n_dec + 32'd1;
    end
  end

  a_row_order :
  assert property (@(posedge clk) disable iff (chk_off) e_valid |-> e_row == exp_row)
  else $error("ers_csee: errata row %0d, expected %0d", e_row, exp_row);

  a_dec_after_rows :
  assert property (@(posedge clk) disable iff (chk_off) d_valid |-> (n_dec < n_last))
  else $error("ers_csee: decision offered before its last errata row was taken");

  a_dec_reason :
  assert property (@(posedge clk) disable iff (chk_off) d_valid |-> (d_ok == (d_reason == UNC_NONE)))
  else $error("ers_csee: decision ok and reason disagree");

  a_dec_no_err_count :
  assert property (@(posedge clk) disable iff (chk_off) d_valid && !d_ok |-> d_n_err == '0)
  else $error("ers_csee: errors counted for an uncorrectable codeword");
endmodule
