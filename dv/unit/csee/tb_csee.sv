// tb_csee: unit harness of ers_csee with flat ports for the cocotb bench.
// Instantiates the interfaces, the profile-table driver and the unit, and checks the four
// valid/ready interfaces with ers_chk_vr. par_* report the parameters to the bench.
// flags_* is the unit's erasure-flag port (ers_sym_if, the decode stream's beats). Defined
// TB_CSEE_NO_ERA_FLAGS, for a unit without that port, the harness ties flags_ready high and
// reports par_has_era_flags = 0. inj_* drive the unit's parity injection (ers_pkg::par_inj_t,
// a one-cycle load); perr_* are its parity error report (entry 0, the erasure-flag FIFO).
module tb_csee
  import ers_pkg::*;
#(
    parameter  int P          = 16,
    parameter  int T_MAX      = 16,
    parameter  int N_SOLVERS  = 2,
    parameter  int N_PROFILES = 8,
    parameter  int N_SLOTS    = 4,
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
    output logic [                    7:0] par_n_slots,
    output logic                           par_has_era_flags,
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
    // erasure flags of the decode stream in (ers_sym_if)
    input  logic                           flags_valid,
    output logic                           flags_ready,
    input  logic [            P*SYM_W-1:0] flags_sym,
    input  logic [                  P-1:0] flags_era,
    input  logic [                  P-1:0] flags_lane_vld,
    input  logic                           flags_sof,
    input  logic                           flags_eof,
    input  logic [              CTX_W-1:0] flags_ctx,
    // solver result in (ers_loc_if)
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic [           NS*SYM_W-1:0] in_sigma,
    input  logic [           NC*SYM_W-1:0] in_gamma,
    input  logic [      2*T_MAX*SYM_W-1:0] in_omega,
    input  logic [              CNT_W-1:0] in_sig_deg,
    input  logic [              CNT_W-1:0] in_n_era,
    input  logic                           in_fail,
    input  logic                           in_overflow,
    input  logic                           in_skip,
    input  logic [              CTX_W-1:0] in_ctx,
    // errata rows out (ers_errata_if)
    output logic                           errata_valid,
    input  logic                           errata_ready,
    output logic [             BEAT_W-1:0] errata_row,
    output logic [            P*SYM_W-1:0] errata_val,
    output logic                           errata_last,
    output logic [              CTX_W-1:0] errata_ctx,
    // decision out (ers_dec_if)
    output logic                           dec_valid,
    input  logic                           dec_ready,
    output logic                           dec_ok,
    output logic [                    2:0] dec_reason,
    output logic [              CNT_W-1:0] dec_n_err,
    output logic [              CNT_W-1:0] dec_n_era,
    output logic [              CTX_W-1:0] dec_ctx,
    // parity injection in (par_inj_t) and the parity error report out (ers_perr_if entry 0)
    input  logic                           inj_load,
    input  logic [          PAR_RAM_W-1:0] inj_ram,
    input  logic [          PAR_CNT_W-1:0] inj_count,
    input  logic                           inj_all,
    output logic                           perr_valid,
    output logic [         PAR_ADDR_W-1:0] perr_addr,
    output logic                           perr_job,
    output logic [              JOB_W-1:0] perr_slot
);
  assign par_p          = 8'(P);
  assign par_t_max      = 8'(T_MAX);
  assign par_n_solvers  = 8'(N_SOLVERS);
  assign par_n_profiles = 8'(N_PROFILES);
  assign par_n_slots    = 8'(N_SLOTS);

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
  ) flags_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_loc_if #(
      .T_MAX(T_MAX)
  ) in_if (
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
  // Parity of the erasure-flag FIFO: injection from the bench, the report to the bench.
  ers_perr_if #(
      .N(1)
  ) perr_if (
      .clk(clk),
      .rst(dut_rst)
  );
  ers_pkg::par_inj_t par_inj;
  assign par_inj.load      = inj_load;
  assign par_inj.ram       = par_ram_e'(inj_ram);
  assign par_inj.count     = inj_count;
  assign par_inj.all       = inj_all;
  assign perr_valid        = perr_if.valid[0];
  assign perr_addr         = perr_if.addr[0];
  assign perr_job          = perr_if.job[0];
  assign perr_slot         = perr_if.slot[0];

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

  assign flags_if.valid    = flags_valid;
  assign flags_if.sym      = flags_sym;
  assign flags_if.era      = flags_era;
  assign flags_if.lane_vld = flags_lane_vld;
  assign flags_if.sof      = flags_sof;
  assign flags_if.eof      = flags_eof;
  assign flags_if.ctx      = flags_ctx;
  assign flags_ready       = flags_if.ready;

  assign in_if.valid       = in_valid;
  assign in_if.sigma       = in_sigma;
  assign in_if.gamma       = in_gamma;
  assign in_if.omega       = in_omega;
  assign in_if.sig_deg     = in_sig_deg;
  assign in_if.n_era       = in_n_era;
  assign in_if.fail        = in_fail;
  assign in_if.overflow    = in_overflow;
  assign in_if.skip        = in_skip;
  assign in_if.ctx         = in_ctx;
  assign in_ready          = in_if.ready;

  assign errata_valid      = errata_if.valid;
  assign errata_row        = errata_if.row;
  assign errata_val        = errata_if.val;
  assign errata_last       = errata_if.last;
  assign errata_ctx        = errata_if.ctx;
  assign errata_if.ready   = errata_ready;

  assign dec_valid         = dec_if.valid;
  assign dec_ok            = dec_if.ok;
  assign dec_reason        = dec_if.reason;
  assign dec_n_err         = dec_if.n_err;
  assign dec_n_era         = dec_if.n_era;
  assign dec_ctx           = dec_if.ctx;
  assign dec_if.ready      = dec_ready;

`ifdef TB_CSEE_NO_ERA_FLAGS
  assign par_has_era_flags = 1'b0;
  assign flags_if.ready    = 1'b1;

  ers_csee #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_dut (
      .clk    (clk),
      .rst    (dut_rst),
      .par_inj(par_inj),
      .perr   (perr_if.src),
      .in     (in_if.dst),
      .prof   (prof_if.user),
      .errata (errata_if.src),
      .dec    (dec_if.src)
  );
`else
  assign par_has_era_flags = 1'b1;

  ers_csee #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES),
      .N_SLOTS   (N_SLOTS)
  ) u_dut (
      .clk      (clk),
      .rst      (dut_rst),
      .par_inj  (par_inj),
      .perr     (perr_if.src),
      .era_flags(flags_if.dst),
      .in       (in_if.dst),
      .prof     (prof_if.user),
      .errata   (errata_if.src),
      .dec      (dec_if.src)
  );
`endif

  ers_chk_vr #(
      .W   (P * SYM_W + 2 * P + 2 + CTX_W),
      .NAME("csee.era_flags")
  ) u_chk_flags (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (flags_valid),
      .ready  (flags_ready),
      .payload({flags_sym, flags_era, flags_lane_vld, flags_sof, flags_eof, flags_ctx})
  );

  ers_chk_vr #(
      .W   ((NS + NC + 2 * T_MAX) * SYM_W + 2 * CNT_W + 3 + CTX_W),
      .NAME("csee.in")
  ) u_chk_in (
      .clk(clk),
      .rst(dut_rst),
      .valid(in_valid),
      .ready(in_ready),
      .payload({
        in_sigma, in_gamma, in_omega, in_sig_deg, in_n_era, in_fail, in_overflow, in_skip, in_ctx
      })
  );
  ers_chk_vr #(
      .W   (BEAT_W + P * SYM_W + 1 + CTX_W),
      .NAME("csee.errata")
  ) u_chk_errata (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (errata_valid),
      .ready  (errata_ready),
      .payload({errata_row, errata_val, errata_last, errata_ctx})
  );
  ers_chk_vr #(
      .W   (1 + 3 + 2 * CNT_W + CTX_W),
      .NAME("csee.dec")
  ) u_chk_dec (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (dec_valid),
      .ready  (dec_ready),
      .payload({dec_ok, dec_reason, dec_n_err, dec_n_era, dec_ctx})
  );
endmodule
