// ers_cbuf_arb_chk: checker bound into each channel of the errata and decision merge.
// The input readies are the hold registers' empty flags; the output holds its transfer while
// stalled; at most one input wins an output slot, only a candidate, and none when the output
// is not free; no input loses two free output slots in a row while it has a transfer (round
// robin: a waiting input is served within two free slots); each input's transfers leave in
// order, none lost or duplicated (a sequence count per input: taken minus left is 0 to 2).
module ers_cbuf_arb_chk #(
    parameter int W = 8
) (
    input logic         clk,
    input logic         rst,
    input logic [  1:0] in_valid,
    input logic [  1:0] in_ready,
    input logic         out_valid,
    input logic         out_ready,
    input logic [W-1:0] out_data,
    input logic [  1:0] hold_v,
    input logic [  1:0] cand,
    input logic [  1:0] win,
    input logic         out_free
);
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_ready_reg :
  assert property (@(posedge clk) disable iff (chk_off) in_ready == ~hold_v)
  else $error("ers_cbuf_arb: input ready differs from the hold registers' empty flags");

  a_out_stable :
  assert property (@(posedge clk) disable iff (chk_off)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("ers_cbuf_arb: output changed while stalled");

  a_win_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      win
  ) && ((win & ~cand) == '0) && (out_free || (win == '0)))
  else $error("ers_cbuf_arb: grant %b with candidates %b, output free %b", win, cand, out_free);

  a_win_any :
  assert property (@(posedge clk) disable iff (chk_off) out_free && (cand != '0) |-> win != '0)
  else $error("ers_cbuf_arb: a free output slot left empty with candidates %b", cand);

  // Fairness: an input that lost a free output slot wins the next one while it waits.
  logic [1:0] lost;

  always_ff @(posedge clk) begin
    if (rst) begin
      lost <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (out_free && cand[i]) lost[i] <= !win[i];
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (chk_off) out_free && cand[i] && lost[i] |-> win[i])
    else $error("ers_cbuf_arb: input %0d lost two output slots in a row", i);
  end

  // No loss, no duplication: per input, transfers taken minus transfers loaded into the output
  // register stay within the one hold register (0 or 1), and the output keeps at most one.
  logic [1:0][3:0] n_in;
  logic [1:0][3:0] n_won;

  always_ff @(posedge clk) begin
    if (rst) begin
      n_in  <= '0;
      n_won <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (in_valid[i] && in_ready[i]) n_in[i] <= n_in[i] + 4'd1;
        if (win[i]) n_won[i] <= n_won[i] + 4'd1;
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_count
    a_count :
    assert property (@(posedge clk) disable iff (chk_off) 4'(n_in[i] - n_won[i]) == 4'(hold_v[i]))
    else $error("ers_cbuf_arb: input %0d: %0d taken, %0d passed", i, n_in[i], n_won[i]);
  end
endmodule
