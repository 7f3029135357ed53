// ers_prof_chk: checker bound into ers_prof.
// Register bus: ack is a one-cycle answer to a held request; the error pulses come with an
// erroring ack. Lock: no release of a profile whose use count is zero, no count overflow, an
// acquire only of a valid profile. Tables: a profile's constants and fields do not change while
// it stays valid; a valid profile has no pending computation.
module ers_prof_chk #(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input logic                                                                clk,
    input logic                                                                rst,
    // register bus
    input logic                                                                req,
    input logic                                                                ack,
    input logic                                                                err,
    input logic                                                                err_locked,
    input logic                                                                err_bad,
    // lock
    input logic                                                                acq_valid,
    input logic                 [ers_pkg::PROF_W-1:0]                          acq_prof,
    input logic                                                                rel_valid,
    input logic                 [ers_pkg::PROF_W-1:0]                          rel_prof,
    input logic                 [     N_PROFILES-1:0][               7:0]      use_cnt,
    input logic                 [     N_PROFILES-1:0]                          pend,
    // table
    input ers_pkg::prof_state_e [     N_PROFILES-1:0]                          state,
    input ers_pkg::prof_cfg_t   [     N_PROFILES-1:0]                          cfg,
    input logic                 [     N_PROFILES-1:0][ers_pkg::CNT_W-1:0]      nk,
    input logic                 [     N_PROFILES-1:0][ers_pkg::CWB_W-1:0]      cw_bytes,
    input logic                 [     N_PROFILES-1:0][             P-1:0][9:0] syn_scale0,
    input logic                 [     N_PROFILES-1:0][         2*T_MAX:0][9:0] chien_off,
    input logic                 [     N_PROFILES-1:0][             P-1:0][9:0] forney0,
    input logic                 [     N_PROFILES-1:0][         2*T_MAX:0][9:0] gen
);
  import ers_pkg::*;

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (rst) ack |=> !ack)
  else $error("ers_prof: ack longer than one cycle");

  a_ack_req :
  assert property (@(posedge clk) disable iff (rst) ack |-> req)
  else $error("ers_prof: ack without a request");

  a_err_locked_ack :
  assert property (@(posedge clk) disable iff (rst) err_locked |-> ack && err)
  else $error("ers_prof: err_locked without an erroring ack");

  a_err_bad_ack :
  assert property (@(posedge clk) disable iff (rst) err_bad |-> ack && err)
  else $error("ers_prof: err_bad without an erroring ack");

  a_acq_valid_profile :
  assert property (@(posedge clk) disable iff (rst)
      acq_valid |-> (int'(acq_prof) < N_PROFILES) && (state[acq_prof] == PS_VALID))
  else $error("ers_prof: acquire of a profile that is not valid");

  a_rel_range :
  assert property (@(posedge clk) disable iff (rst) rel_valid |-> int'(rel_prof) < N_PROFILES)
  else $error("ers_prof: release of a profile index out of range");

  for (genvar p = 0; p < N_PROFILES; p++) begin : g_prof
    logic acq_p;
    logic rel_p;
    assign acq_p = acq_valid && (int'(acq_prof) == p);
    assign rel_p = rel_valid && (int'(rel_prof) == p);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (rst) rel_p && !acq_p |-> use_cnt[p] != '0)
    else $error("ers_prof: release of profile %0d with use count 0", p);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (rst) acq_p && !rel_p |-> use_cnt[p] != '1)
    else $error("ers_prof: use count of profile %0d overflows", p);

    a_valid_not_pending :
    assert property (@(posedge clk) disable iff (rst) state[p] == PS_VALID |-> !pend[p])
    else $error("ers_prof: profile %0d valid with a pending computation", p);

    a_locked_valid :
    assert property (@(posedge clk) disable iff (rst) use_cnt[p] != '0 |-> state[p] == PS_VALID)
    else $error("ers_prof: profile %0d in use but not valid", p);

    a_stable_while_valid :
    assert property (@(posedge clk) disable iff (rst) state[p] == PS_VALID && $past(
        state[p] == PS_VALID
    ) |-> $stable(
        cfg[p]
    ) && $stable(
        nk[p]
    ) && $stable(
        cw_bytes[p]
    ) && $stable(
        syn_scale0[p]
    ) && $stable(
        chien_off[p]
    ) && $stable(
        forney0[p]
    ) && $stable(
        gen[p]
    ))
    else $error("ers_prof: constants of profile %0d changed while valid", p);
  end
endmodule
