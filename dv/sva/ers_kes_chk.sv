// ers_kes_chk: control properties of one key-equation solver, bound into every ers_kes.
// A codeword is only taken while the solver is idle; the plain-syndrome division never
// outlives its codeword; every syndrome the evaluator reads has been stored; the iteration
// index stays below the iteration count and the BM length never exceeds it; the evaluator
// runs between 1 and n-k steps; a solver is idle in the cycle after its result is taken.
module ers_kes_chk #(
    parameter int CW = 6
) (
    input logic          clk,
    input logic          rst,
    // input handshake and solver state
    input logic          in_ready,
    input logic          fire_in,
    input logic          idle,
    // codeword attributes
    input logic [CW-1:0] nk,
    input logic [CW-1:0] n_era,
    input logic [CW-1:0] iters,
    // iterations
    input logic          bm_iter,
    input logic          bm_last,
    input logic [CW-1:0] r_idx,
    input logic [CW-1:0] bm_len,
    // syndrome reads of the evaluator and the division's write index
    input logic [CW-1:0] rd_first,
    input logic [CW-1:0] rd_idx,
    input logic [CW-1:0] div_left,
    input logic [CW-1:0] div_wr_idx,
    // evaluator
    input logic          ev_step,
    input logic          ev_last,
    input logic [CW-1:0] ev_left,
    // result taken by the bank's output register
    input logic          res_take
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_ready_idle :
  assert property (@(posedge clk) disable iff (chk_off) in_ready |-> idle)
  else $error("ers_kes: in.ready while the solver is busy");

  a_take_idle :
  assert property (@(posedge clk) disable iff (chk_off) fire_in |-> idle)
  else $error("ers_kes: codeword taken while busy");

  a_div_done :
  assert property (@(posedge clk) disable iff (chk_off) idle |-> div_left == '0)
  else $error("ers_kes: syndrome division still running when the solver is idle");

  a_iter_range :
  assert property (@(posedge clk) disable iff (chk_off) bm_iter |-> r_idx < iters)
  else $error("ers_kes: iteration index past the iteration count");

  a_bm_len :
  assert property (@(posedge clk) disable iff (chk_off) bm_iter |-> bm_len <= r_idx)
  else $error("ers_kes: BM length exceeds the iteration index");

  a_first_stored :
  assert property (@(posedge clk) disable iff (chk_off) bm_last && n_era != '0 |->
      rd_first < div_wr_idx)
  else $error("ers_kes: evaluator starts on a syndrome not yet stored");

  a_next_stored :
  assert property (@(posedge clk) disable iff (chk_off) ev_step && !ev_last |-> rd_idx < div_wr_idx)
  else $error("ers_kes: evaluator reads a syndrome not yet stored");

  a_ev_len :
  assert property (@(posedge clk) disable iff (chk_off) ev_step |-> ev_left != '0 && ev_left <= nk)
  else $error("ers_kes: evaluator step count out of range");

  a_taken_idle :
  assert property (@(posedge clk) disable iff (chk_off) res_take |=> idle)
  else $error("ers_kes: solver not idle after its result was taken");
endmodule
