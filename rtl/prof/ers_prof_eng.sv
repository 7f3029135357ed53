// ers_prof_eng: constant engine of the profile unit (one profile at a time).
// From a committed profile (field, n, k, fcr, p) it derives the integer constants (n-k, pad
// z = (-n) mod P, beat and byte counts, by masks, shifts and adds) and then the alpha-power
// constants of ers_prof_if with one variable GF multiplier: alpha^x for a variable x by
// square-and-multiply (two multiplies per exponent bit, 11 bits), lane and coefficient series
// by repeated multiplication. Order: A = alpha^fcr (then the generator engine starts),
// A^-1, syn_scale0 = A^(n+z-1-l), syn_step = A^-P, pos_top = alpha^(n+z-1),
// chien_off = alpha^(-j(n+z-1)), F = alpha^-(fcr+n-k), F^-1, forney0 = F^(n+z-1-l),
// forney_step = F^-P; then it waits for the generator engine.
// Latency: 3 cycles of integer steps, 13 operations of 23 cycles (power) or up to 2*T_MAX+1
// cycles (series): about 300 cycles at P = 16, T_MAX = 16.
// Handshake: start is a one-cycle pulse while busy is low; busy is high from the next cycle
// until every constant is written and the generator engine is idle. gen_start pulses in the
// cycle after alpha^fcr is computed, with a_fcr from its register. int_wr pulses once with
// the integer outputs valid; each wr_* strobe writes wr_data at wr_idx of one table.
module ers_prof_eng #(
    parameter int P = 16,
    parameter int T_MAX = 16,
    localparam int IW = $clog2(((P > 2 * T_MAX + 1) ? P : 2 * T_MAX + 1))
) (
    input  logic                                     clk,
    input  logic                                     rst,
    // start with the profile's fields
    input  logic                                     start,
    input  ers_pkg::prof_cfg_t                       cfg,
    output logic                                     busy,
    // generator engine: started when alpha^fcr is known
    output logic                                     gen_start,
    output ers_pkg::sym_t                            a_fcr,
    input  logic                                     gen_busy,
    // integer constants
    output logic                                     int_wr,
    output logic               [ ers_pkg::CNT_W-1:0] nk,
    output logic               [                4:0] pad,
    output logic               [ers_pkg::BEAT_W-1:0] beats,
    output logic               [ers_pkg::BEAT_W-1:0] enc_beats,
    output logic               [ ers_pkg::CWB_W-1:0] cw_bytes,
    output logic               [ ers_pkg::CWB_W-1:0] msg_bytes,
    output logic               [                7:0] bmp_bytes,
    // alpha-power constants: one strobe per table
    output logic                                     wr_syn0,
    output logic                                     wr_synstep,
    output logic                                     wr_pos,
    output logic                                     wr_chien,
    output logic                                     wr_for0,
    output logic                                     wr_fstep,
    output logic               [             IW-1:0] wr_idx,
    output ers_pkg::sym_t                            wr_data
);
  import ers_pkg::*;

  localparam int LP = $clog2(P);
  localparam int EXP_W = 11;  // exponents up to fcr+n-k = 1055
  localparam int CHW = IW;
  localparam sym_t ALPHA = sym_t'(2);
  localparam sym_t ALPHA_INV8 = gf_alpha_pow(-1, FIELD_GF8);
  localparam sym_t ALPHA_INV10 = gf_alpha_pow(-1, FIELD_GF10);

  if ((1 << LP) != P || P < 2 || P > 32) begin : g_bad_param0
    $fatal(1, "ers_prof_eng: P must be a power of two from 2 to 32");
  end

  typedef enum logic [2:0] {
    E_IDLE,
    E_INT0,
    E_INT1,
    E_INT2,
    E_INIT,
    E_RUN,
    E_WAIT
  } eng_state_e;

  // Operations, in execution order.
  typedef enum logic [3:0] {
    EO_A,  // alpha^fcr
    EO_AI,  // alpha^-fcr
    EO_SYN0,  // syn_scale0[0] = A^e
    EO_SYNL,  // syn_scale0[l] = syn_scale0[l-1] * A^-1
    EO_SYNSTEP,  // (A^-1)^P
    EO_POS,  // alpha^e
    EO_X,  // alpha^-e
    EO_CHIEN,  // chien_off[j] = (alpha^-e)^j
    EO_F,  // alpha^-c, c = fcr+n-k
    EO_FI,  // alpha^c
    EO_FOR0,  // forney0[0] = F^e
    EO_FORL,  // forney0[l] = forney0[l-1] * F^-1
    EO_FSTEP,  // (F^-1)^P
    EO_END
  } eng_op_e;

  // Exponent sources.
  typedef enum logic [1:0] {
    X_FCR,
    X_E,
    X_C,
    X_P
  } exp_src_e;

  eng_state_e st_q;
  eng_op_e op_q;
  prof_cfg_t cfg_q;
  sym_t alpha_inv;

  // integer intermediates
  logic [LP-1:0] z_q;
  logic [N_W-1:0] tx_q;  // transmitted symbols n-p
  logic [N_W:0] npz_q;  // n+z
  logic [N_W:0] c_q;  // fcr+n-k
  logic [N_W-1:0] e_q;  // n+z-1
  logic [N_W+1:0] tx2_q;  // 2(n-p)+7
  logic [N_W+1:0] k2_q;  // 2k+7

  // power and series datapath
  sym_t acc_q;
  sym_t base_q;
  logic [EXP_W-1:0] exp_q;  // exponent, current bit at the top
  logic [3:0] bit_q;
  logic ph_q;  // power: 0 square, 1 conditional multiply
  logic [CHW-1:0] cnt_q;  // series index
  sym_t a_q;
  sym_t ai_q;
  sym_t x_q;
  sym_t f_q;
  sym_t fi_q;
  sym_t opb;
  sym_t prod;

  logic op_is_chain;
  logic op_from_acc;  // series that continues from the previous power's result
  logic [CHW-1:0] op_len;
  sym_t op_base;
  exp_src_e op_exp;
  logic op_done;

  assign alpha_inv = (cfg_q.field == FIELD_GF10) ? ALPHA_INV10 : ALPHA_INV8;

  // ---------------------------------------------------------------- operation table
  always_comb begin
    op_is_chain = 1'b0;
    op_from_acc = 1'b0;
    op_len = CHW'(P - 1);
    op_base = ALPHA;
    op_exp = X_E;
    unique case (op_q)
      EO_A: op_exp = X_FCR;
      EO_AI: begin
        op_base = alpha_inv;
        op_exp  = X_FCR;
      end
      EO_SYN0: op_base = a_q;
      EO_SYNL: begin
        op_is_chain = 1'b1;
        op_from_acc = 1'b1;
        op_base = ai_q;
      end
      EO_SYNSTEP: begin
        op_base = ai_q;
        op_exp  = X_P;
      end
      EO_POS: op_base = ALPHA;
      EO_X: op_base = alpha_inv;
      EO_CHIEN: begin
        op_is_chain = 1'b1;
        op_len = CHW'(2 * T_MAX);
        op_base = x_q;
      end
      EO_F: begin
        op_base = alpha_inv;
        op_exp  = X_C;
      end
      EO_FI: op_exp = X_C;
      EO_FOR0: op_base = f_q;
      EO_FORL: begin
        op_is_chain = 1'b1;
        op_from_acc = 1'b1;
        op_base = fi_q;
      end
      EO_FSTEP: begin
        op_base = fi_q;
        op_exp  = X_P;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------- multiplier
  // One variable multiply per cycle: acc*acc (square), acc*base or acc*1 (power step), or
  // acc*base (series step).
  always_comb begin
    if (op_is_chain) opb = base_q;
    else if (!ph_q) opb = acc_q;
    else opb = exp_q[EXP_W-1] ? base_q : sym_t'(1);
  end
  assign prod = gf_mul(acc_q, opb, cfg_q.field);

  assign op_done = (st_q == E_RUN) && (op_is_chain ? (cnt_q == op_len) : (ph_q && (bit_q == '0)));

  // ---------------------------------------------------------------- sequencing
  always_ff @(posedge clk) begin
    if (rst) begin
      st_q <= E_IDLE;
      op_q <= EO_A;
    end else begin
      unique case (st_q)
        E_IDLE:  if (start) st_q <= E_INT0;
        E_INT0:  st_q <= E_INT1;
        E_INT1:  st_q <= E_INT2;
        E_INT2: begin
          st_q <= E_INIT;
          op_q <= EO_A;
        end
        E_INIT:  st_q <= (op_q == EO_END) ? E_WAIT : E_RUN;
        E_RUN:
        if (op_done) begin
          st_q <= E_INIT;
          op_q <= eng_op_e'(op_q + 4'd1);
        end
        E_WAIT:  if (!gen_busy) st_q <= E_IDLE;
        default: st_q <= E_IDLE;
      endcase
    end
  end

  assign busy = (st_q != E_IDLE);

  // ---------------------------------------------------------------- integer constants
  always_ff @(posedge clk) begin
    if (start && st_q == E_IDLE) cfg_q <= cfg;
    if (st_q == E_INT0) begin
      nk   <= CNT_W'(cfg_q.n - cfg_q.k);
      z_q  <= LP'(-cfg_q.n);
      tx_q <= cfg_q.n - N_W'(cfg_q.punct);
    end
    if (st_q == E_INT1) begin
      npz_q <= {1'b0, cfg_q.n} + (N_W + 1)'(z_q);
      c_q   <= {1'b0, cfg_q.fcr} + (N_W + 1)'(nk);
      tx2_q <= {1'b0, tx_q, 1'b0} + (N_W + 2)'(7);
      k2_q  <= {1'b0, cfg_q.k, 1'b0} + (N_W + 2)'(7);
    end
    if (st_q == E_INT2) begin
      e_q <= N_W'(npz_q - (N_W + 1)'(1));
      pad <= 5'(z_q);
      beats <= BEAT_W'(npz_q >> LP);
      enc_beats <= BEAT_W'(({1'b0, cfg_q.k} + (N_W + 1)'(P - 1)) >> LP);
      cw_bytes <= (cfg_q.field == FIELD_GF10) ? CWB_W'(tx_q) + CWB_W'(tx2_q >> 3) : CWB_W'(tx_q);
      msg_bytes <= (cfg_q.field == FIELD_GF10) ? CWB_W'(cfg_q.k) + CWB_W'(k2_q >> 3) :
          CWB_W'(cfg_q.k);
      bmp_bytes <= 8'(({1'b0, tx_q} + (N_W + 1)'(7)) >> 3);
    end
  end

  assign int_wr = (st_q == E_INIT) && (op_q == EO_A);

  // ---------------------------------------------------------------- power and series registers
  // The step counters decide op_done (control state): reset, so that they are known from reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      bit_q <= '0;
      ph_q  <= 1'b0;
      cnt_q <= '0;
    end else if (st_q == E_INIT) begin
      bit_q <= 4'(EXP_W - 1);
      ph_q  <= 1'b0;
      cnt_q <= CHW'(1);
    end else if (st_q == E_RUN) begin
      ph_q <= !ph_q;
      if (ph_q) bit_q <= bit_q - 4'd1;
      cnt_q <= cnt_q + CHW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (st_q == E_INIT) begin
      base_q <= op_base;
      if (!op_from_acc) acc_q <= sym_t'(1);
      unique case (op_exp)
        X_FCR: exp_q <= EXP_W'(cfg_q.fcr);
        X_E: exp_q <= EXP_W'(e_q);
        X_C: exp_q <= EXP_W'(c_q);
        default: exp_q <= EXP_W'(P);
      endcase
    end else if (st_q == E_RUN) begin
      acc_q <= prod;
      if (ph_q) exp_q <= exp_q << 1;
    end
    if (op_done) begin
      unique case (op_q)
        EO_A: a_q <= prod;
        EO_AI: ai_q <= prod;
        EO_X: x_q <= prod;
        EO_F: f_q <= prod;
        EO_FI: fi_q <= prod;
        default: ;
      endcase
    end
  end

  // The generator engine starts one cycle after alpha^fcr is known, from its register: the
  // generator's first-root multiplier then does not follow this engine's multiplier.
  logic gen_start_q;
  always_ff @(posedge clk) begin
    if (rst) gen_start_q <= 1'b0;
    else gen_start_q <= op_done && (op_q == EO_A);
  end

  assign gen_start = gen_start_q;
  assign a_fcr = a_q;

  // ---------------------------------------------------------------- table writes
  logic run_wr;
  assign run_wr = (st_q == E_RUN) && (op_is_chain || op_done);

  assign wr_syn0 = run_wr && (op_q == EO_SYN0 || op_q == EO_SYNL);
  assign wr_synstep = run_wr && (op_q == EO_SYNSTEP);
  assign wr_pos = run_wr && (op_q == EO_POS);
  assign wr_chien = (run_wr && (op_q == EO_CHIEN)) || (st_q == E_INIT && op_q == EO_CHIEN);
  assign wr_for0 = run_wr && (op_q == EO_FOR0 || op_q == EO_FORL);
  assign wr_fstep = run_wr && (op_q == EO_FSTEP);
  assign wr_idx = (op_is_chain && st_q == E_RUN) ? IW'(cnt_q) : '0;
  assign wr_data = (st_q == E_INIT) ? sym_t'(1) : prod;
endmodule
