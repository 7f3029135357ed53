// ers_prof_chk: checker bound into ers_prof.
// Register bus: ack is a one-cycle answer to a held request; err_locked comes with an erroring
// ack, err_bad (a failed commit) with an ack without error. Lock: no release of a profile whose
// use count is zero, no count overflow, an acquire only of a valid profile. Tables: a profile's
// fields and constants do not change while it stays valid; a valid profile has no pending
// computation.
module ers_prof_chk #(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input logic clk,
    input logic rst,
    // register bus
    input logic req,
    input logic ack,
    input logic err,
    input logic err_locked,
    input logic err_bad,
    // lock
    input logic acq_valid,
    input logic [ers_pkg::PROF_W-1:0] acq_prof,
    input logic rel_valid,
    input logic [ers_pkg::PROF_W-1:0] rel_prof,
    input logic [N_PROFILES-1:0][7:0] use_cnt,
    input logic [N_PROFILES-1:0] pend,
    // table
    input ers_pkg::prof_state_e [N_PROFILES-1:0] state,
    input ers_pkg::prof_cfg_t [N_PROFILES-1:0] cfg,
    input logic [N_PROFILES-1:0][ers_pkg::CNT_W-1:0] nk,
    input logic [N_PROFILES-1:0][4:0] pad,
    input logic [N_PROFILES-1:0][ers_pkg::BEAT_W-1:0] beats,
    input logic [N_PROFILES-1:0][ers_pkg::BEAT_W-1:0] enc_beats,
    input logic [N_PROFILES-1:0][ers_pkg::CWB_W-1:0] cw_bytes,
    input logic [N_PROFILES-1:0][ers_pkg::CWB_W-1:0] msg_bytes,
    input logic [N_PROFILES-1:0][7:0] bmp_bytes,
    input logic [N_PROFILES-1:0][P-1:0][ers_pkg::SYM_W-1:0] syn_scale0,
    input logic [N_PROFILES-1:0][ers_pkg::SYM_W-1:0] syn_step,
    input logic [N_PROFILES-1:0][ers_pkg::SYM_W-1:0] pos_top,
    input logic [N_PROFILES-1:0][2*T_MAX:0][ers_pkg::SYM_W-1:0] chien_off,
    input logic [N_PROFILES-1:0][P-1:0][ers_pkg::SYM_W-1:0] forney0,
    input logic [N_PROFILES-1:0][ers_pkg::SYM_W-1:0] forney_step,
    input logic [N_PROFILES-1:0][2*T_MAX:0][ers_pkg::SYM_W-1:0] gen
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  import ers_pkg::*;

  // Bits of one profile's fields and constants.
  localparam int CFG_W = $bits(prof_cfg_t);
  localparam int NSYM = 2 * P + 2 * (2 * T_MAX + 1) + 3;
  localparam int TW = CFG_W + CNT_W + 5 + 2 * BEAT_W + 2 * CWB_W + 8 + NSYM * SYM_W;

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (chk_off) ack |=> !ack)
  else $error("ers_prof: ack longer than one cycle");

  a_ack_req :
  assert property (@(posedge clk) disable iff (chk_off) ack |-> req)
  else $error("ers_prof: ack without a request");

  a_err_locked_ack :
  assert property (@(posedge clk) disable iff (chk_off) err_locked |-> ack && err)
  else $error("ers_prof: err_locked without an erroring ack");

  a_err_bad_ack :
  assert property (@(posedge clk) disable iff (chk_off) err_bad |-> ack && !err)
  else $error("ers_prof: err_bad without an error-free ack");

  a_acq_valid_profile :
  assert property (@(posedge clk) disable iff (chk_off)
      acq_valid |-> (int'(acq_prof) < N_PROFILES) && (state[acq_prof] == PS_VALID))
  else $error("ers_prof: acquire of a profile that is not valid");

  a_rel_range :
  assert property (@(posedge clk) disable iff (chk_off) rel_valid |-> int'(rel_prof) < N_PROFILES)
  else $error("ers_prof: release of a profile index out of range");

  for (genvar p = 0; p < N_PROFILES; p++) begin : g_prof
    logic acq_p;
    logic rel_p;
    assign acq_p = acq_valid && (int'(acq_prof) == p);
    assign rel_p = rel_valid && (int'(rel_prof) == p);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (chk_off) rel_p && !acq_p |-> use_cnt[p] != '0)
    else $error("ers_prof: release of profile %0d with use count 0", p);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (chk_off) acq_p && !rel_p |-> use_cnt[p] != '1)
    else $error("ers_prof: use count of profile %0d overflows", p);

    a_valid_not_pending :
    assert property (@(posedge clk) disable iff (chk_off) state[p] == PS_VALID |-> !pend[p])
    else $error("ers_prof: profile %0d valid with a pending computation", p);

    a_locked_valid :
    assert property (@(posedge clk) disable iff (chk_off) use_cnt[p] != '0 |-> state[p] == PS_VALID)
    else $error("ers_prof: profile %0d in use but not valid", p);

    // Fields and constants of profile p as one vector, and their value in the previous cycle.
    logic [TW-1:0] table_p;
    logic [TW-1:0] table_q;
    logic valid_p;
    logic valid_q;
    assign table_p = {
      cfg[p],
      nk[p],
      pad[p],
      beats[p],
      enc_beats[p],
      cw_bytes[p],
      msg_bytes[p],
      bmp_bytes[p],
      syn_scale0[p],
      syn_step[p],
      pos_top[p],
      chien_off[p],
      forney0[p],
      forney_step[p],
      gen[p]
    };
    assign valid_p = (state[p] == PS_VALID);

    always_ff @(posedge clk) begin
      if (rst) valid_q <= 1'b0;
      else valid_q <= valid_p;
      table_q <= table_p;
    end

    a_stable_while_valid :
    assert property (@(posedge clk) disable iff (chk_off) valid_p && valid_q |-> table_p == table_q)
    else $error("ers_prof: constants of profile %0d changed while valid", p);
  end
endmodule
