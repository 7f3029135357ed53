// tb_rbd: unit harness of ers_rbd (rebuild unit) with flat ports for the cocotb bench.
// Instantiates the interfaces, the profile-table driver and the unit, and checks the six
// valid/ready interfaces with ers_chk_vr. par_* report the parameters to the bench.
module tb_rbd
  import ers_pkg::*;
#(
    parameter  int P          = 16,
    parameter  int T_MAX      = 16,
    parameter  int N_PROFILES = 8,
    parameter  int NL         = 8,
    localparam int CFG_W      = $bits(prof_cfg_t),
    localparam int CTX_W      = $bits(cw_ctx_t),
    localparam int NC         = 2 * T_MAX + 1,
    localparam int ST_W       = $bits(cpl_status_e),
    localparam int RSN_W      = $bits(unc_reason_e)
) (
    input  logic                           clk,
    input  logic                           rst,
    // bench parameters
    output logic [                    7:0] par_p,
    output logic [                    7:0] par_t_max,
    output logic [                    7:0] par_n_profiles,
    output logic [                    7:0] par_nl,
    output logic [                    7:0] par_ctx_w,
    // profile table (see tb_prof_table)
    input  logic [       N_PROFILES*2-1:0] prof_state,
    input  logic [   N_PROFILES*CFG_W-1:0] prof_cfg,
    input  logic [   N_PROFILES*CNT_W-1:0] prof_nk,
    input  logic [       N_PROFILES*5-1:0] prof_pad,
    input  logic [  N_PROFILES*BEAT_W-1:0] prof_beats,
    input  logic [  N_PROFILES*BEAT_W-1:0] prof_enc_beats,
    input  logic [   N_PROFILES*CWB_W-1:0] prof_cw_bytes,
    input  logic [   N_PROFILES*CWB_W-1:0] prof_msg_bytes,
    input  logic [       N_PROFILES*8-1:0] prof_bmp_bytes,
    input  logic [ N_PROFILES*P*SYM_W-1:0] prof_syn_scale0,
    input  logic [   N_PROFILES*SYM_W-1:0] prof_syn_step,
    input  logic [   N_PROFILES*SYM_W-1:0] prof_pos_top,
    input  logic [N_PROFILES*NC*SYM_W-1:0] prof_chien_off,
    input  logic [ N_PROFILES*P*SYM_W-1:0] prof_forney0,
    input  logic [   N_PROFILES*SYM_W-1:0] prof_forney_step,
    input  logic [N_PROFILES*NC*SYM_W-1:0] prof_gen,
    // position lists in (ers_plist_if)
    input  logic                           plist_valid,
    output logic                           plist_ready,
    input  logic [              JOB_W-1:0] plist_slot,
    input  logic [             PROF_W-1:0] plist_prof,
    input  logic [          NL*LIST_W-1:0] plist_pos,
    input  logic [                 NL-1:0] plist_en,
    input  logic                           plist_last,
    // plain syndromes in (ers_synd_if)
    input  logic                           syn_valid,
    output logic                           syn_ready,
    input  logic [      2*T_MAX*SYM_W-1:0] syn_synd,
    input  logic [              CNT_W-1:0] syn_n_era,
    input  logic [              CTX_W-1:0] syn_ctx,
    // erasure unit output in (ers_kes_if)
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic [      2*T_MAX*SYM_W-1:0] in_tsyn,
    input  logic [           NC*SYM_W-1:0] in_gamma,
    input  logic [              CNT_W-1:0] in_n_era,
    input  logic                           in_overflow,
    input  logic                           in_skip,
    input  logic [              CTX_W-1:0] in_ctx,
    // solver bank input out (ers_kes_if)
    output logic                           kes_valid,
    input  logic                           kes_ready,
    output logic [      2*T_MAX*SYM_W-1:0] kes_tsyn,
    output logic [           NC*SYM_W-1:0] kes_gamma,
    output logic [              CNT_W-1:0] kes_n_era,
    output logic                           kes_overflow,
    output logic                           kes_skip,
    output logic [              CTX_W-1:0] kes_ctx,
    // errata rows out (ers_errata_if)
    output logic                           errata_valid,
    input  logic                           errata_ready,
    output logic [             BEAT_W-1:0] errata_row,
    output logic [            P*SYM_W-1:0] errata_val,
    output logic                           errata_last,
    output logic [              CTX_W-1:0] errata_ctx,
    // decisions out (ers_dec_if)
    output logic                           dec_valid,
    input  logic                           dec_ready,
    output logic                           dec_ok,
    output logic [              RSN_W-1:0] dec_reason,
    output logic [              CNT_W-1:0] dec_n_err,
    output logic [              CNT_W-1:0] dec_n_era,
    output logic                           dec_rbd,
    output logic                           dec_unchecked,
    output logic [              CTX_W-1:0] dec_ctx,
    // job failures out (ers_jobfail_if, no ready)
    output logic                           jobfail_valid,
    output logic [              JOB_W-1:0] jobfail_slot,
    output logic [               ST_W-1:0] jobfail_status
);
  assign par_p          = 8'(P);
  assign par_t_max      = 8'(T_MAX);
  assign par_n_profiles = 8'(N_PROFILES);
  assign par_nl         = 8'(NL);
  assign par_ctx_w      = 8'(CTX_W);

  // The unit and the checkers are held in reset from time zero until the bench's first reset
  // (the random initial state before it is never checked); after that dut_rst follows rst.
  logic chk_off = 1'b1;
  logic dut_rst;
  always @(posedge clk) if (rst) chk_off <= 1'b0;
  assign dut_rst = rst | chk_off;

  ers_prof_if #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) prof_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_plist_if #(
      .NL(NL)
  ) plist_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_synd_if #(
      .T_MAX(T_MAX)
  ) syn_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_kes_if #(
      .T_MAX(T_MAX)
  ) in_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_kes_if #(
      .T_MAX(T_MAX)
  ) kes_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_errata_if #(
      .P(P)
  ) errata_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_dec_if dec_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_jobfail_if jobfail_if (
      .clk(clk),
      .rst(dut_rst)
  );

  assign prof_if.acq_valid = 1'b0;
  assign prof_if.acq_prof  = '0;
  assign prof_if.rel_valid = 1'b0;
  assign prof_if.rel_prof  = '0;

  tb_prof_table #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_prof (
      .state      (prof_state),
      .cfg        (prof_cfg),
      .nk         (prof_nk),
      .pad        (prof_pad),
      .beats      (prof_beats),
      .enc_beats  (prof_enc_beats),
      .cw_bytes   (prof_cw_bytes),
      .msg_bytes  (prof_msg_bytes),
      .bmp_bytes  (prof_bmp_bytes),
      .syn_scale0 (prof_syn_scale0),
      .syn_step   (prof_syn_step),
      .pos_top    (prof_pos_top),
      .chien_off  (prof_chien_off),
      .forney0    (prof_forney0),
      .forney_step(prof_forney_step),
      .gen        (prof_gen),
      .prof       (prof_if.prof)
  );

  assign plist_if.valid  = plist_valid;
  assign plist_if.slot   = plist_slot;
  assign plist_if.prof   = plist_prof;
  assign plist_if.pos    = plist_pos;
  assign plist_if.en     = plist_en;
  assign plist_if.last   = plist_last;
  assign plist_ready     = plist_if.ready;

  assign syn_if.valid    = syn_valid;
  assign syn_if.synd     = syn_synd;
  assign syn_if.n_era    = syn_n_era;
  assign syn_if.ctx      = syn_ctx;
  assign syn_ready       = syn_if.ready;

  assign in_if.valid     = in_valid;
  assign in_if.tsyn      = in_tsyn;
  assign in_if.gamma     = in_gamma;
  assign in_if.n_era     = in_n_era;
  assign in_if.overflow  = in_overflow;
  assign in_if.skip      = in_skip;
  assign in_if.ctx       = in_ctx;
  assign in_ready        = in_if.ready;

  assign kes_valid       = kes_if.valid;
  assign kes_tsyn        = kes_if.tsyn;
  assign kes_gamma       = kes_if.gamma;
  assign kes_n_era       = kes_if.n_era;
  assign kes_overflow    = kes_if.overflow;
  assign kes_skip        = kes_if.skip;
  assign kes_ctx         = kes_if.ctx;
  assign kes_if.ready    = kes_ready;

  assign errata_valid    = errata_if.valid;
  assign errata_row      = errata_if.row;
  assign errata_val      = errata_if.val;
  assign errata_last     = errata_if.last;
  assign errata_ctx      = errata_if.ctx;
  assign errata_if.ready = errata_ready;

  assign dec_valid       = dec_if.valid;
  assign dec_ok          = dec_if.ok;
  assign dec_reason      = dec_if.reason;
  assign dec_n_err       = dec_if.n_err;
  assign dec_n_era       = dec_if.n_era;
  assign dec_rbd         = dec_if.rbd;
  assign dec_unchecked   = dec_if.unchecked;
  assign dec_ctx         = dec_if.ctx;
  assign dec_if.ready    = dec_ready;

  assign jobfail_valid   = jobfail_if.valid;
  assign jobfail_slot    = jobfail_if.slot;
  assign jobfail_status  = jobfail_if.status;

  ers_rbd #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES),
      .NL        (NL)
  ) u_dut (
      .clk    (clk),
      .rst    (dut_rst),
      .prof   (prof_if.user),
      .plist  (plist_if.dst),
      .syn    (syn_if.dst),
      .in     (in_if.dst),
      .kes    (kes_if.src),
      .errata (errata_if.src),
      .dec    (dec_if.src),
      .jobfail(jobfail_if.src)
  );

  ers_chk_vr #(
      .W   (JOB_W + PROF_W + NL * LIST_W + NL + 1),
      .NAME("rbd.plist")
  ) u_chk_plist (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (plist_valid),
      .ready  (plist_ready),
      .payload({plist_slot, plist_prof, plist_pos, plist_en, plist_last})
  );
  ers_chk_vr #(
      .W   (2 * T_MAX * SYM_W + CNT_W + CTX_W),
      .NAME("rbd.syn")
  ) u_chk_syn (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (syn_valid),
      .ready  (syn_ready),
      .payload({syn_synd, syn_n_era, syn_ctx})
  );
  ers_chk_vr #(
      .W   (2 * T_MAX * SYM_W + NC * SYM_W + CNT_W + 2 + CTX_W),
      .NAME("rbd.in")
  ) u_chk_in (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_tsyn, in_gamma, in_n_era, in_overflow, in_skip, in_ctx})
  );
  ers_chk_vr #(
      .W   (2 * T_MAX * SYM_W + NC * SYM_W + CNT_W + 2 + CTX_W),
      .NAME("rbd.kes")
  ) u_chk_kes (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (kes_valid),
      .ready  (kes_ready),
      .payload({kes_tsyn, kes_gamma, kes_n_era, kes_overflow, kes_skip, kes_ctx})
  );
  ers_chk_vr #(
      .W   (BEAT_W + P * SYM_W + 1 + CTX_W),
      .NAME("rbd.errata")
  ) u_chk_errata (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (errata_valid),
      .ready  (errata_ready),
      .payload({errata_row, errata_val, errata_last, errata_ctx})
  );
  ers_chk_vr #(
      .W   (1 + RSN_W + 2 * CNT_W + 2 + CTX_W),
      .NAME("rbd.dec")
  ) u_chk_dec (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (dec_valid),
      .ready  (dec_ready),
      .payload({dec_ok, dec_reason, dec_n_err, dec_n_era, dec_rbd, dec_unchecked, dec_ctx})
  );
endmodule
