// ers_era_mod: errata syndromes and output register of the erasure unit.
// Q = coefficients e..e+(n-k)-1 of S(x)*Gamma(x): Q_i = sum_d Gamma_rev_d S_(i+d), d = 0..e,
// from the reversed locator Gamma_rev (coefficient d is Gamma_(e-d)), two coefficients a cycle:
//   first cycle:  Q = Ga S + Gb x^-1 S, Sd = x^-2 S     (operands S and the hold register)
//   later cycles: Q = Q + Ga Sd + Gb x^-1 Sd, Sd = x^-2 Sd       (Ga, Gb prefetched one ahead)
// x^-1 shifts down (drops the constant term). For an even e the last cycle also adds
// Gamma_rev_e x^-e S = x^-2 Sd (Gamma_rev_e = 1, no multiplier). ceil(n_root/2) cycles, two
// variable multipliers per coefficient in parallel and a four-input XOR; coefficients at and
// above n-k are cleared at the end. The next codeword starts in the cycle after the last one
// of the previous, so the stage takes ceil(n_root/2) cycles per codeword. Codewords with no
// stored position (e = 0, or n-k = 0) bypass the engine: Q = S, Gamma = 1, straight from the
// syndrome input into the output register when nothing older is pending. More than n-k
// erasures set overflow (Q and Gamma then carry no meaning). The output register takes Gamma
// in the normal order, Gamma_j = Gamma_rev_(e-j), through a symbol shifter from the hold register.
// Latency: e = 0: syndromes accepted in cycle c are at the output in c+1. Otherwise the
// syndromes wait in the syndrome buffer; the engine starts when the codeword's Gamma_rev is in
// the hold register and ends ceil(n_root/2) cycles later; output valid in the next cycle.
// Handshakes: synd.ready is a register (the syndrome buffer is empty). out is valid/ready from
// the output register. The summary queue head is popped when the codeword's syndromes leave
// the buffer; gh_release frees the hold register with the engine's result.
module ers_era_mod
  import ers_pkg::*;
  import ers_era_pkg::*;
#(
    parameter int T_MAX = 16,
    parameter int R     = 2
) (
    input  logic                                    clk,
    input  logic                                    rst,
    // syndromes from the syndrome computer
           ers_synd_if.dst                          synd,
    // codeword summaries from the capture stage
    input  logic                                    mq_valid,
    output logic                                    mq_pop,
    input  era_cw_t                                 mq_data,
    // hold register of the locator build: Gamma_rev_0..Gamma_rev_(2t-1)
    input  logic                                    gh_valid,
    input  logic           [2*T_MAX-1:0][SYM_W-1:0] gh,
    output logic                                    gh_release,
    // solver input
           ers_kes_if.src                           out
);
  localparam int N_SYN = 2 * T_MAX;

  if (R != 2) begin : g_bad_r
    $fatal(1, "ers_era_mod: R (coefficients per cycle) must be 2");
  end

  typedef enum logic [1:0] {
    MOD_IDLE = 2'd0,  // no codeword in the engine
    MOD_RUN  = 2'd1,  // computing, at least one more cycle
    MOD_HOLD = 2'd2   // result in T, waiting for the output register
  } mod_state_e;

  // ---------------------------------------------------------------- syndrome buffer
  logic                           sin_valid;
  logic    [N_SYN-1:0][SYM_W-1:0] sin_synd;
  cw_ctx_t                        sin_ctx;
  logic                           synd_fire;

  assign synd.ready = !sin_valid;
  assign synd_fire  = synd.valid && !sin_valid;

  // ---------------------------------------------------------------- engine state
  mod_state_e                        state;
  logic       [CNT_W-1:0]            mod_cnt;  // groups done
  logic       [CNT_W-1:0]            mod_ngrp;  // groups of the codeword
  logic                              run_last;  // the next engine cycle is the codeword's last
  logic       [CNT_W-1:0]            mod_nk;
  field_e                            mod_fld;
  logic       [CNT_W-1:0]            mod_nera;
  logic       [CNT_W-1:0]            mod_nroot;
  logic                              mod_ovf;
  cw_ctx_t                           mod_ctx;
  logic       [N_SYN-1:0][SYM_W-1:0] tsyn;  // Q accumulator
  logic       [N_SYN-1:0][SYM_W-1:0] shs;  // x^-(2*cycle) S
  logic       [    R-1:0][SYM_W-1:0] gpre;  // Gamma coefficients of the next cycle

  logic                              out_free;
  logic                              hd_bypass;
  logic                              mod_idle;
  logic                              byp_sin;  // bypass from the syndrome buffer
  logic                              byp_syn;  // bypass straight from the syndrome input
  logic                              ld;  // engine starts a codeword (its first cycle)
  logic                              act;  // engine computes this cycle
  logic                              fin;  // last cycle of the codeword
  logic                              mod_out;  // engine result into the output register
  logic       [CNT_W-1:0]            ngrp_ld;
  logic                              last_ld;  // the codeword has one group: its load cycle is last
  logic       [CNT_W-1:0]            cnt_cur;
  logic       [CNT_W-1:0]            nk_cur;
  field_e                            fld_cur;
  logic       [N_SYN-1:0][SYM_W-1:0] base;
  logic       [N_SYN-1:0][SYM_W-1:0] sop;
  logic       [    R-1:0][SYM_W-1:0] gop;
  logic       [    R-1:0][SYM_W-1:0] gpre_nxt;
  logic       [N_SYN-1:0][SYM_W-1:0] tsyn_nxt;
  logic       [N_SYN-1:0][SYM_W-1:0] tsyn_fin;  // cleared at and above n-k
  logic       [N_SYN-1:0][SYM_W-1:0] shs_nxt;
  logic       [CNT_W-1:0]            nroot_cur;
  logic                              xtra;  // last cycle of an even count: add x^-2 Sd
  logic       [  N_SYN:0][SYM_W-1:0] gam_rev;  // hold register, zero-extended to 2t+1
  logic       [  N_SYN:0][SYM_W-1:0] gam_out;  // Gamma in the normal order

  logic                              out_valid;
  logic                              out_load;

  assign out_free  = !out_valid || out.ready;
  assign hd_bypass = (mq_data.n_root == '0);
  assign mod_idle  = (state == MOD_IDLE);
  // A bypass overtakes nothing: the engine is empty and older syndromes would be buffered.
  assign byp_sin   = sin_valid && mq_valid && hd_bypass && mod_idle && out_free;
  assign byp_syn   = synd_fire && mq_valid && hd_bypass && mod_idle && out_free;
  assign ld        = sin_valid && mq_valid && !hd_bypass && gh_valid && mod_idle;
  assign act       = ld || (state == MOD_RUN);
  assign mq_pop    = byp_sin || byp_syn || ld;

  assign ngrp_ld   = (R == 2) ? CNT_W'((mq_data.n_root + CNT_W'(1)) >> 1) : mq_data.n_root;
  assign last_ld   = (mq_data.n_root <= CNT_W'(R));
  // Operand selects follow the state register, not ld: an idle engine computes on the syndrome
  // buffer, the queue head and the hold register, and the result is kept only when ld is high.
  // This keeps ld (queue, buffer and hold register occupancy) off the multiplier inputs.
  assign cnt_cur   = mod_idle ? '0 : mod_cnt;
  assign nk_cur    = mod_idle ? mq_data.nk : mod_nk;
  assign fld_cur   = mod_idle ? mq_data.fld : mod_fld;
  assign nroot_cur = mod_idle ? mq_data.n_root : mod_nroot;
  // The end test comes from a register (run_last) or a compare on the queue head, not from the
  // group counter: fin feeds the release of the hold register and through it the locator
  // build's stall chain.
  assign fin       = ld ? last_ld : (state == MOD_RUN) && run_last;
  assign mod_out   = (fin || (state == MOD_HOLD)) && out_free;

  assign xtra      = fin && !nroot_cur[0];

  // Operands: the first cycle reads the syndrome buffer and the hold register directly.
  assign base      = mod_idle ? '0 : tsyn;
  assign sop       = mod_idle ? sin_synd : shs;
  always_comb begin
    for (int r = 0; r < R; r++) gop[r] = mod_idle ? gh[r] : gpre[r];
  end

  // Prefetch of the next cycle's coefficients R*(c+1)+1 .. R*(c+1)+R (zero past 2*T_MAX).
  always_comb begin
    int idx;
    for (int r = 0; r < R; r++) begin
      idx         = R * (int'(cnt_cur) + 1) + r;
      gpre_nxt[r] = (idx < N_SYN) ? gh[idx] : '0;
    end
  end

  // Q_j + Ga Sd_j + Gb Sd_(j+1) (+ Sd_(j+2) in the last cycle of an even count); Sd shifted
  // down by two. Sd is zero at and above 2t (the syndromes of the interface).
  always_comb begin
    for (int j = 0; j < N_SYN; j++) begin
      tsyn_nxt[j] = base[j] ^ gf_mul(gop[0], sop[j], fld_cur);
      if (j + 1 < N_SYN) tsyn_nxt[j] = tsyn_nxt[j] ^ gf_mul(gop[1], sop[j+1], fld_cur);
      if (j + 2 < N_SYN && xtra) tsyn_nxt[j] = tsyn_nxt[j] ^ sop[j+2];
      shs_nxt[j]  = (j + 2 < N_SYN) ? sop[j+2] : '0;
      tsyn_fin[j] = (CNT_W'(j) < nk_cur) ? tsyn_nxt[j] : '0;
    end
  end

  // Gamma_j = Gamma_rev_(e-j), e = n_root: the hold register reversed over 2t+1 coefficients,
  // then shifted down by 2t-e; Gamma_0 = Gamma_rev_e = 1.
  always_comb begin
    logic [CNT_W-1:0] sh;
    gam_rev = '0;
    gam_rev[N_SYN-1:0] = gh;
    for (int j = 0; j <= N_SYN; j++) gam_out[j] = gam_rev[N_SYN-j];
    sh = CNT_W'(N_SYN) - nroot_cur;
    for (int b = 0; b < CNT_W; b++) begin
      if (sh[b]) begin
        for (int j = 0; j <= N_SYN; j++) begin
          gam_out[j] = (j + (1 << b) <= N_SYN) ? gam_out[j+(1<<b)] : '0;
        end
      end
    end
    gam_out[0] = sym_t'(1);
  end

  // ---------------------------------------------------------------- engine registers
  always_ff @(posedge clk) begin
    if (act) begin
      tsyn    <= fin ? tsyn_fin : tsyn_nxt;
      shs     <= shs_nxt;
      gpre    <= gpre_nxt;
      mod_cnt <= cnt_cur + CNT_W'(1);
    end
    if (ld) begin
      mod_ngrp <= ngrp_ld;
      mod_nk <= mq_data.nk;
      mod_fld <= mq_data.fld;
      mod_nera <= mq_data.n_era;
      mod_nroot <= mq_data.n_root;
      mod_ovf <= mq_data.overflow;
      mod_ctx <= sin_ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) run_last <= 1'b0;
    else if (act) run_last <= mod_idle ? (ngrp_ld == CNT_W'(2)) : (mod_cnt + CNT_W'(2) == mod_ngrp);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= MOD_IDLE;
    end else begin
      case (state)
        MOD_IDLE: if (ld) state <= fin ? (out_free ? MOD_IDLE : MOD_HOLD) : MOD_RUN;
        MOD_RUN:  if (fin) state <= out_free ? MOD_IDLE : MOD_HOLD;
        MOD_HOLD: if (out_free) state <= MOD_IDLE;
        default:  state <= MOD_IDLE;
      endcase
    end
  end

  assign gh_release = mod_out;

  // ---------------------------------------------------------------- syndrome buffer registers
  always_ff @(posedge clk) begin
    if (synd_fire && !byp_syn) begin
      sin_synd <= synd.synd;
      sin_ctx  <= synd.ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) sin_valid <= 1'b0;
    else if (synd_fire && !byp_syn) sin_valid <= 1'b1;
    else if (byp_sin || ld) sin_valid <= 1'b0;
  end

  // ---------------------------------------------------------------- output register
  assign out_load = mod_out || byp_sin || byp_syn;

  always_ff @(posedge clk) begin
    if (mod_out) begin
      out.tsyn     <= (state == MOD_HOLD) ? tsyn : tsyn_fin;
      out.gamma    <= gam_out;
      out.n_era    <= mod_idle ? mq_data.n_era : mod_nera;
      out.overflow <= mod_idle ? mq_data.overflow : mod_ovf;
      out.ctx      <= mod_idle ? sin_ctx : mod_ctx;
    end else if (byp_sin || byp_syn) begin
      out.tsyn     <= byp_sin ? sin_synd : synd.synd;
      out.gamma    <= {{N_SYN{SYM_W'(0)}}, SYM_W'(1)};
      out.n_era    <= mq_data.n_era;
      out.overflow <= mq_data.overflow;
      out.ctx      <= byp_sin ? sin_ctx : synd.ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) out_valid <= 1'b0;
    else if (out_load) out_valid <= 1'b1;
    else if (out.ready) out_valid <= 1'b0;
  end

  assign out.valid = out_valid;
  assign out.skip  = 1'b0;
endmodule
