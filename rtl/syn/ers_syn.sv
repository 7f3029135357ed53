// ers_syn: P-parallel syndrome computer, two register stages after the thesis's 16p-2s cell
// ("Design and Implementation of 100 Gbps Reed-Solomon Decoders", section 4.1.2.1), 2*T_MAX
// syndromes S_j = r(alpha^(fcr+j)), j < n-k of the codeword's profile, zero above.
// Stage 1 scales lane l's symbol by alpha^(fcr*i) (S_j = sum (r_i alpha^(fcr*i)) alpha^(j*i)):
// the per-lane scale starts at the profile's syn_scale0 on the first beat and is multiplied by
// syn_step after every beat; P variable multipliers for the symbols, P for the scales. Pad
// lanes (lane_vld = 0) are taken as zero. Stage 2 is one ers_syn_cell per syndrome: fixed
// constant multipliers per field, XOR tree over the lanes, Horner accumulator and the result
// register, loaded on the last beat so that the next codeword accumulates behind it. Beside
// them the erased lanes (era and lane_vld) are counted: a population count per beat in stage 1,
// a saturating sum per codeword in stage 2, in the result register as n_era.
// Latency: the last beat accepted in cycle c gives out.valid in cycle c+2.
// Throughput: one beat per cycle while the result register is read within B-1 cycles of
// out.valid (B beats per codeword); otherwise the input stops after the next last beat until
// the cycle after the read.
// Handshakes: in.ready is a register: it goes low for the cycle after a last beat is accepted
// while the result register is occupied and not read, since that beat may have to wait in
// stage 1, and stays low while the beat waits. out is valid/ready from the result register.
module ers_syn
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input logic            clk,
    input logic            rst,
    // decode stream (eager fork with the erasure unit and the codeword buffer)
          ers_sym_if.dst   in,
    // profile table and constants
          ers_prof_if.user prof,
    // syndromes to the erasure unit
          ers_synd_if.src  out
);
  localparam int N_SYN = 2 * T_MAX;
  localparam int PIDX_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  localparam int PC_W = $clog2(P + 1);  // erased lanes of one beat
  localparam int EA_W = ((PC_W > CNT_W) ? PC_W : CNT_W) + 1;  // sum before saturation
  localparam logic [CNT_W-1:0] ERA_MAX = '1;

  if (P < 1) begin : g_bad_p
    $fatal(1, "ers_syn: P must be at least 1");
  end
  if (T_MAX < 1 || N_SYN > (1 << CNT_W) - 1) begin : g_bad_t
    $fatal(1, "ers_syn: 2*T_MAX must lie in 2..%0d", (1 << CNT_W) - 1);
  end
  if (N_PROFILES < 1 || N_PROFILES > (1 << PROF_W)) begin : g_bad_prof
    $fatal(1, "ers_syn: N_PROFILES must lie in 1..%0d", 1 << PROF_W);
  end

  // ---------------------------------------------------------------- stage 1: lane scaling
  logic                            in_fire;
  logic    [PIDX_W-1:0]            in_prof;
  field_e                          in_fld;
  logic    [     P-1:0][SYM_W-1:0] in_sym_m;  // pad lanes zero, GF(2^8) high bits zero
  logic    [     P-1:0][SYM_W-1:0] scale_q;  // scale of the next beat's lanes
  logic    [     P-1:0][SYM_W-1:0] scale_cur;  // scale of the beat at the input
  logic    [     P-1:0][SYM_W-1:0] scale_nxt;
  logic    [     P-1:0][SYM_W-1:0] u_nxt;
  sym_t                            step_cur;

  // Stage 1 register: the scaled beat and its codeword context.
  logic                            s1_valid;
  logic                            s1_sof;
  logic                            s1_eof;
  field_e                          s1_fld;
  logic    [ CNT_W-1:0]            s1_nk;
  cw_ctx_t                         s1_ctx;
  logic    [     P-1:0][SYM_W-1:0] s1_u;
  logic    [  PC_W-1:0]            s1_ecnt;  // erased lanes of the beat
  logic    [  PC_W-1:0]            ecnt_nxt;
  logic    [ CNT_W-1:0]            era_acc;  // erased lanes of the codeword so far
  logic    [  EA_W-1:0]            era_sum;
  logic    [ CNT_W-1:0]            era_sat;
  logic    [ CNT_W-1:0]            res_nera;

  // Stage 2 control and result register occupancy.
  logic                            s1_hold;  // last beat waits for the result register
  logic                            s1_adv;  // stage 1 beat enters the accumulators
  logic                            res_load;
  logic                            res_valid;
  cw_ctx_t                         res_ctx;
  logic    [ N_SYN-1:0]            synd_keep;
  logic                            in_ready_q;
  logic                            s1_valid_nxt;
  logic                            s1_eof_nxt;
  logic                            res_valid_nxt;

  assign in_fire  = in.valid && in_ready_q;
  assign in.ready = in_ready_q;

  if (N_PROFILES > 1) begin : g_prof_idx
    assign in_prof = in.ctx.prof[PIDX_W-1:0];
  end else begin : g_prof_one
    assign in_prof = '0;
  end

  assign in_fld   = prof.cfg[in_prof].field;
  assign step_cur = prof.syn_step[in_prof];

  // Per lane: mask, select the scale (profile constant on the first beat), two multipliers.
  always_comb begin
    for (int l = 0; l < P; l++) begin
      if (!in.lane_vld[l]) in_sym_m[l] = '0;
      else if (in_fld == FIELD_GF10) in_sym_m[l] = in.sym[l];
      else in_sym_m[l] = {2'b00, in.sym[l][GF8_M-1:0]};
      scale_cur[l] = in.sof ? prof.syn_scale0[in_prof][l] : scale_q[l];
      u_nxt[l]     = gf_mul(in_sym_m[l], scale_cur[l], in_fld);
      scale_nxt[l] = gf_mul(scale_cur[l], step_cur, in_fld);
    end
  end

  // Erased lanes of the beat (the erasure unit counts the same lanes).
  always_comb begin
    ecnt_nxt = '0;
    for (int l = 0; l < P; l++) begin
      ecnt_nxt = ecnt_nxt + PC_W'(in.era[l] && in.lane_vld[l]);
    end
  end

  // Stage 1 datapath registers, loaded by every accepted beat.
  always_ff @(posedge clk) begin
    if (in_fire) begin
      scale_q <= scale_nxt;
      s1_u    <= u_nxt;
      s1_ecnt <= ecnt_nxt;
      s1_sof  <= in.sof;
      s1_eof  <= in.eof;
      s1_fld  <= in_fld;
      s1_nk   <= prof.nk[in_prof];
      s1_ctx  <= in.ctx;
    end
  end

  // ---------------------------------------------------------------- stage 2: Horner cells
  // A last beat in stage 1 needs the result register: it waits while the register holds the
  // previous codeword and out.ready is low. in.ready was low in that cycle (see below), so no
  // beat is accepted behind a waiting one.
  assign s1_hold  = s1_valid && s1_eof && res_valid && !out.ready;
  assign s1_adv   = s1_valid && !s1_hold;
  assign res_load = s1_adv && s1_eof;

  always_comb begin
    for (int j = 0; j < N_SYN; j++) synd_keep[j] = (CNT_W'(j) < s1_nk);
  end

  for (genvar j = 0; j < N_SYN; j++) begin : g_cell
    ers_syn_cell #(
        .P(P),
        .J(j)
    ) u_cell (
        .clk      (clk),
        .beat_en  (s1_adv),
        .beat_sof (s1_sof),
        .beat_eof (s1_eof),
        .beat_fld (s1_fld),
        .beat_u   (s1_u),
        .synd_keep(synd_keep[j]),
        .synd     (out.synd[j])
    );
  end

  // Erasure count: the first beat restarts the sum; it saturates (only equality with a job's
  // count up to 2*T_MAX and the comparison with n-k are used).
  assign era_sum = EA_W'(s1_sof ? '0 : era_acc) + EA_W'(s1_ecnt);
  assign era_sat = (era_sum > EA_W'(ERA_MAX)) ? ERA_MAX : era_sum[CNT_W-1:0];

  always_ff @(posedge clk) begin
    if (s1_adv) era_acc <= era_sat;
    if (res_load) begin
      res_ctx  <= s1_ctx;
      res_nera <= era_sat;
    end
  end

  // ---------------------------------------------------------------- control state
  // in.ready for the next cycle: low when stage 1 will hold a last beat while the result
  // register is occupied, the only case in which stage 1 can stall.
  assign s1_valid_nxt  = in_fire || s1_hold;
  assign s1_eof_nxt    = in_fire ? in.eof : s1_eof;
  assign res_valid_nxt = res_load || (res_valid && !out.ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid   <= 1'b0;
      res_valid  <= 1'b0;
      in_ready_q <= 1'b1;
    end else begin
      s1_valid   <= s1_valid_nxt;
      res_valid  <= res_valid_nxt;
      in_ready_q <= !(s1_valid_nxt && s1_eof_nxt && res_valid_nxt);
    end
  end

  assign out.valid = res_valid;
  assign out.ctx   = res_ctx;
  assign out.n_era = res_nera;
endmodule
