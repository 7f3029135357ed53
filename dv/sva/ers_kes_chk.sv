// ers_kes_chk: control properties of one key-equation solver, bound into every ers_kes.
// A codeword is only taken while the solver is idle or in the cycle its offered result is
// taken (in.ready only then); the iteration counter never runs
// past the iteration count (n-k)-e and the BM length never exceeds it; the locator part of the array
// never holds a nonzero coefficient above the errata BM length L+e when the result is
// offered; a solver is idle in the cycle after its result is taken.
module ers_kes_chk #(
    parameter int CW = 6,
    parameter int NL = 33
) (
    input logic          clk,
    input logic          rst,
    // input handshake and solver state
    input logic          in_ready,
    input logic          fire_in,
    input logic          idle,
    // iterations and iterations left
    input logic          bm_iter,
    input logic [CW-1:0] left,
    input logic [CW-1:0] r_idx,
    input logic [CW-1:0] bm_len,
    // result offered (any, and not an overflow), its flags and length
    input logic          offer,
    input logic          res_offer,
    input logic [NL-1:0] lam_nz,
    input logic [CW-1:0] errata_len,
    // result taken by the bank's output register
    input logic          res_take
);
  a_ready_idle :
  assert property (@(posedge clk) disable iff (rst) in_ready |-> idle || offer)
  else $error("ers_kes: in.ready while the solver is busy");

  a_take_idle :
  assert property (@(posedge clk) disable iff (rst) fire_in |-> idle || res_take)
  else $error("ers_kes: codeword taken while busy and its result not leaving");

  a_iter_range :
  assert property (@(posedge clk) disable iff (rst) bm_iter |-> left != '0)
  else $error("ers_kes: iteration index past the iteration count");

  a_bm_len :
  assert property (@(posedge clk) disable iff (rst) bm_iter |-> bm_len <= r_idx)
  else $error("ers_kes: BM length exceeds the iteration index");

  a_no_coef_above_len :
  assert property (@(posedge clk) disable iff (rst) res_offer |->
      (lam_nz >> (errata_len + CW'(1))) == '0)
  else $error("ers_kes: locator coefficient above the BM length");

  a_taken_idle :
  assert property (@(posedge clk) disable iff (rst) res_take && !fire_in |=> idle)
  else $error("ers_kes: solver not idle after its result was taken");
endmodule
