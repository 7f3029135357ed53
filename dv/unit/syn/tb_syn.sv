// tb_syn: unit harness of ers_syn with flat ports for the cocotb bench.
// Instantiates the interfaces, the profile-table driver and the unit, and checks both
// valid/ready interfaces with ers_chk_vr. par_* report the parameters to the bench.
module tb_syn
  import ers_pkg::*;
#(
    parameter  int P          = 16,
    parameter  int T_MAX      = 16,
    parameter  int N_SOLVERS  = 2,
    parameter  int N_PROFILES = 8,
    localparam int CFG_W      = $bits(prof_cfg_t),
    localparam int CTX_W      = $bits(cw_ctx_t),
    localparam int NC         = 2 * T_MAX + 1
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
    // decode stream in (ers_sym_if)
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic [            P*SYM_W-1:0] in_sym,
    input  logic [                  P-1:0] in_era,
    input  logic [                  P-1:0] in_lane_vld,
    input  logic                           in_sof,
    input  logic                           in_eof,
    input  logic [              CTX_W-1:0] in_ctx,
    // syndromes out (ers_synd_if)
    output logic                           out_valid,
    input  logic                           out_ready,
    output logic [      2*T_MAX*SYM_W-1:0] out_synd,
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
  ers_sym_if #(
      .P(P)
  ) in_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_synd_if #(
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
  assign in_if.sym      = in_sym;
  assign in_if.era      = in_era;
  assign in_if.lane_vld = in_lane_vld;
  assign in_if.sof      = in_sof;
  assign in_if.eof      = in_eof;
  assign in_if.ctx      = in_ctx;
  assign in_ready       = in_if.ready;

  assign out_valid      = out_if.valid;
  assign out_synd       = out_if.synd;
  assign out_ctx        = out_if.ctx;
  assign out_if.ready   = out_ready;

  ers_syn #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_dut (
      .clk (clk),
      .rst (dut_rst),
      .in  (in_if.dst),
      .prof(prof_if.user),
      .out (out_if.src)
  );

  ers_chk_vr #(
      .W   (P * SYM_W + 2 * P + 2 + CTX_W),
      .NAME("syn.in")
  ) u_chk_in (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_sym, in_era, in_lane_vld, in_sof, in_eof, in_ctx})
  );
  ers_chk_vr #(
      .W   (2 * T_MAX * SYM_W + CTX_W),
      .NAME("syn.out")
  ) u_chk_out (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload({out_synd, out_ctx})
  );
endmodule
