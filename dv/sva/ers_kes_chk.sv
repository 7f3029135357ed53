// ers_kes_chk: control properties of one key-equation solver, bound into every ers_kes.
// A codeword is only taken while the solver is idle or in the cycle of its promised last
// iteration (in.ready only then); a result is only offered when the bank takes it (the
// promise); the iteration counter never runs past the iteration count and the BM length never
// exceeds the iteration index; a result without hazard has no nonzero error locator (sigma)
// coefficient above its BM length L; a solver is idle in the cycle after its result left
// unless a new codeword was taken in that cycle; a skip token runs no solver iteration (one
// step left after its load, as an overflow codeword).
module ers_kes_chk #(
    parameter int CW = 6,
    parameter int NS = 17
) (
    input logic          clk,
    input logic          rst,
    // input handshake and solver state
    input logic          in_ready,
    input logic          fire_in,
    input logic          in_skip,
    input logic          idle,
    // iterations and iterations left
    input logic          bm_iter,
    input logic [CW-1:0] left,
    input logic [CW-1:0] r_idx,
    input logic [CW-1:0] bm_len,
    // result offered, the bank's ready, sigma's nonzero flags, hazard and final BM length L
    input logic          res_offer,
    input logic          out_ready,
    input logic [NS-1:0] sig_flags,
    input logic          hazard,
    input logic [CW-1:0] sig_len
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_ready_idle :
  assert property (@(posedge clk) disable iff (chk_off) in_ready |-> idle || res_offer)
  else $error("ers_kes: in.ready while the solver is busy");

  a_take_idle :
  assert property (@(posedge clk) disable iff (chk_off) fire_in |-> idle || res_offer)
  else $error("ers_kes: codeword taken while busy and its result not leaving");

  a_offer_taken :
  assert property (@(posedge clk) disable iff (chk_off) res_offer |-> out_ready)
  else $error("ers_kes: result offered without the bank's promise to take it");

  a_iter_range :
  assert property (@(posedge clk) disable iff (chk_off) bm_iter |-> left != '0)
  else $error("ers_kes: iteration past the iteration count");

  a_bm_len :
  assert property (@(posedge clk) disable iff (chk_off) bm_iter |-> bm_len <= r_idx)
  else $error("ers_kes: BM length exceeds the iteration index");

  a_no_coef_above_len :
  assert property (@(posedge clk) disable iff (chk_off) res_offer && !hazard |->
      (sig_flags >> (sig_len + CW'(1))) == '0)
  else $error("ers_kes: sigma coefficient above the BM length");

  a_skip_no_iter :
  assert property (@(posedge clk) disable iff (chk_off) fire_in && in_skip |=> left == CW'(1))
  else $error("ers_kes: skip token loaded with solver iterations");

  a_taken_idle :
  assert property (@(posedge clk) disable iff (chk_off) res_offer && !fire_in |=> idle)
  else $error("ers_kes: solver not idle after its result left");
endmodule
