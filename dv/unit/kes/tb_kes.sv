// tb_kes: unit harness of ers_kes_bank with flat ports for the cocotb bench.
// Instantiates the interfaces, the profile-table driver and the solver bank, and checks both
// valid/ready interfaces with ers_chk_vr. par_* report the parameters to the bench.
module tb_kes
  import ers_pkg::*;
#(
    parameter  int P          = 16,
    parameter  int T_MAX      = 16,
    parameter  int N_SOLVERS  = 2,
    parameter  int N_PROFILES = 8,
    localparam int CFG_W      = $bits(prof_cfg_t),
    localparam int CTX_W      = $bits(cw_ctx_t),
    localparam int NC         = 2 * T_MAX + 1,
    localparam int NS         = T_MAX + 1
) (
    input  logic                           clk,
    input  logic                           rst,
    // bench parameters
    output logic [                    7:0] par_p,
    output logic [                    7:0] par_t_max,
    output logic [                    7:0] par_n_solvers,
    output logic [                    7:0] par_n_profiles,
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
    // solver input (ers_kes_if)
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic [      2*T_MAX*SYM_W-1:0] in_tsyn,
    input  logic [           NC*SYM_W-1:0] in_gamma,
    input  logic [              CNT_W-1:0] in_n_era,
    input  logic                           in_overflow,
    input  logic                           in_skip,
    input  logic [              CTX_W-1:0] in_ctx,
    // solver result (ers_loc_if)
    output logic                           out_valid,
    input  logic                           out_ready,
    output logic [           NS*SYM_W-1:0] out_sigma,
    output logic [           NC*SYM_W-1:0] out_gamma,
    output logic [      2*T_MAX*SYM_W-1:0] out_omega,
    output logic [              CNT_W-1:0] out_sig_deg,
    output logic [              CNT_W-1:0] out_n_era,
    output logic                           out_fail,
    output logic                           out_overflow,
    output logic                           out_skip,
    output logic [              CTX_W-1:0] out_ctx
);
  assign par_p          = 8'(P);
  assign par_t_max      = 8'(T_MAX);
  assign par_n_solvers  = 8'(N_SOLVERS);
  assign par_n_profiles = 8'(N_PROFILES);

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
  ers_kes_if #(
      .T_MAX(T_MAX)
  ) in_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_loc_if #(
      .T_MAX(T_MAX)
  ) out_if (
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

  assign in_if.valid    = in_valid;
  assign in_if.tsyn     = in_tsyn;
  assign in_if.gamma    = in_gamma;
  assign in_if.n_era    = in_n_era;
  assign in_if.overflow = in_overflow;
  assign in_if.skip     = in_skip;
  assign in_if.ctx      = in_ctx;
  assign in_ready       = in_if.ready;

  assign out_valid      = out_if.valid;
  assign out_sigma      = out_if.sigma;
  assign out_gamma      = out_if.gamma;
  assign out_omega      = out_if.omega;
  assign out_sig_deg    = out_if.sig_deg;
  assign out_n_era      = out_if.n_era;
  assign out_fail       = out_if.fail;
  assign out_overflow   = out_if.overflow;
  assign out_skip       = out_if.skip;
  assign out_ctx        = out_if.ctx;
  assign out_if.ready   = out_ready;

  ers_kes_bank #(
      .T_MAX     (T_MAX),
      .N_SOLVERS (N_SOLVERS),
      .N_PROFILES(N_PROFILES)
  ) u_dut (
      .clk (clk),
      .rst (dut_rst),
      .in  (in_if.dst),
      .prof(prof_if.user),
      .out (out_if.src)
  );

  ers_chk_vr #(
      .W   (2 * T_MAX * SYM_W + NC * SYM_W + CNT_W + 2 + CTX_W),
      .NAME("kes.in")
  ) u_chk_in (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_tsyn, in_gamma, in_n_era, in_overflow, in_skip, in_ctx})
  );
  ers_chk_vr #(
      .W   (NS * SYM_W + NC * SYM_W + 2 * T_MAX * SYM_W + 2 * CNT_W + 3 + CTX_W),
      .NAME("kes.out")
  ) u_chk_out (
      .clk(clk),
      .rst(dut_rst),
      .valid(out_valid),
      .ready(out_ready),
      .payload({
        out_sigma,
        out_gamma,
        out_omega,
        out_sig_deg,
        out_n_era,
        out_fail,
        out_overflow,
        out_skip,
        out_ctx
      })
  );
endmodule
