// tb_prof_table: unit-bench driver of an ers_prof_if profile table from flat ports.
// The bench writes every table entry as one packed vector per field (profile 0 in the low bits,
// element e of profile p at element index p*COUNT+e); this module only maps them onto the
// interface. No logic, no state.
module tb_prof_table
  import ers_pkg::*;
#(
    parameter  int P          = 16,
    parameter  int T_MAX      = 16,
    parameter  int N_PROFILES = 8,
    localparam int CFG_W      = $bits(prof_cfg_t),
    localparam int NC         = 2 * T_MAX + 1
) (
    // flat table, one vector per field
    input logic            [       N_PROFILES*2-1:0] state,
    input logic            [   N_PROFILES*CFG_W-1:0] cfg,
    input logic            [   N_PROFILES*CNT_W-1:0] nk,
    input logic            [       N_PROFILES*5-1:0] pad,
    input logic            [  N_PROFILES*BEAT_W-1:0] beats,
    input logic            [  N_PROFILES*BEAT_W-1:0] enc_beats,
    input logic            [   N_PROFILES*CWB_W-1:0] cw_bytes,
    input logic            [   N_PROFILES*CWB_W-1:0] msg_bytes,
    input logic            [       N_PROFILES*8-1:0] bmp_bytes,
    input logic            [ N_PROFILES*P*SYM_W-1:0] syn_scale0,
    input logic            [   N_PROFILES*SYM_W-1:0] syn_step,
    input logic            [   N_PROFILES*SYM_W-1:0] pos_top,
    input logic            [N_PROFILES*NC*SYM_W-1:0] chien_off,
    input logic            [ N_PROFILES*P*SYM_W-1:0] forney0,
    input logic            [   N_PROFILES*SYM_W-1:0] forney_step,
    input logic            [N_PROFILES*NC*SYM_W-1:0] gen,
    // profile-unit side of the interface
          ers_prof_if.prof                           prof
);
  for (genvar i = 0; i < N_PROFILES; i++) begin : g_state
    assign prof.state[i] = prof_state_e'(state[2*i+:2]);
  end
  assign prof.cfg         = cfg;
  assign prof.nk          = nk;
  assign prof.pad         = pad;
  assign prof.beats       = beats;
  assign prof.enc_beats   = enc_beats;
  assign prof.cw_bytes    = cw_bytes;
  assign prof.msg_bytes   = msg_bytes;
  assign prof.bmp_bytes   = bmp_bytes;
  assign prof.syn_scale0  = syn_scale0;
  assign prof.syn_step    = syn_step;
  assign prof.pos_top     = pos_top;
  assign prof.chien_off   = chien_off;
  assign prof.forney0     = forney0;
  assign prof.forney_step = forney_step;
  assign prof.gen         = gen;
endmodule
