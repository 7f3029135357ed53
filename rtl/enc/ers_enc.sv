// ers_enc: P-parallel systematic Reed-Solomon encoder with run-time generator.
// The remainder is held left-aligned in 2*T_MAX symbols, R = x^D * r with D = 2*T_MAX-(n-k),
// so the structure is fixed: per beat R' = (R x^P + M x^(2*T_MAX)) mod G, G = x^D g(x), a
// P x 2*T_MAX matrix of variable multipliers by C[q] = x^(2*T_MAX+q) mod G (ers_enc_coef).
// Input: encode framing on `in` (front pad (-k) mod P lanes with lane_vld = 0, then the k
// message symbols, sof/eof). Output, P < 2*T_MAX: the message beats as they came, then
// ceil((n-k)/P) parity beats, highest position first. Output, P >= 2*T_MAX (TAIL): decode
// framing, (n+z)/P beats: the message moves up by (-(n-k)) mod P lanes, so the parity fills the
// tail of the last beat; a first beat of pad lanes only is taken with no output, beside the
// previous codeword's last beat. Punctured and unused lanes have lane_vld = 0.
// Latency: two cycles in to out; the parity (last) beat follows the last message beat directly.
// A codeword whose profile differs from the loaded matrix (or whose profile was rewritten)
// stalls the input for P+2 cycles while ers_enc_coef computes the matrix.
// Handshakes: valid/ready on in and out; a stage register and a skid buffer drive out, so
// in.ready comes from registers and the input beat's own fields (profile; TAIL: sof, eof).
module ers_enc #(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input logic            clk,
    input logic            rst,
    // message stream from the packer
          ers_sym_if.dst   in,
    // profile constants
          ers_prof_if.user prof,
    // codeword stream to the output merge
          ers_sym_if.src   out
);
  import ers_pkg::*;

  localparam int NR = 2 * T_MAX;  // remainder length
  localparam int PB_W = $clog2(NR / P + 2);  // parity beat counter width
  // The parity of every code fits one beat: it is emitted in the tail of the last message beat
  // (decode framing) rather than in a beat of its own.
  localparam bit TAIL = (P >= NR);

  if (P < 1 || T_MAX < 1 || N_PROFILES < 1 || N_PROFILES > 8) begin : g_bad_param
    $fatal(1, "ers_enc: P and T_MAX must be at least 1, N_PROFILES 1..8");
  end
  if (TAIL && (P & (P - 1)) != 0) begin : g_bad_tail
    $fatal(1, "ers_enc: P >= 2*T_MAX needs a power-of-two P (lane shift modulo P)");
  end

  // ---------------------------------------------------------------- coefficient matrix
  logic                                 coef_start;
  logic                                 coef_busy;
  logic                                 coef_ready;
  logic [PROF_W-1:0]                    coef_prof;
  logic [     P-1:0][NR-1:0][SYM_W-1:0] coef;
  logic                                 coef_loaded;  // coef holds coef_prof's valid matrix

  ers_enc_coef #(
      .P    (P),
      .T_MAX(T_MAX)
  ) u_coef (
      .clk     (clk),
      .rst     (rst),
      .start   (coef_start),
      .prof_idx(in.ctx.prof),
      .prof    (prof),
      .busy    (coef_busy),
      .done    (coef_ready),
      .coef    (coef)
  );

  // The loaded matrix stays usable while its profile stays valid; a field write to the
  // profile makes its state invalid at least once before a new commit completes.
  always_ff @(posedge clk) begin
    if (rst) begin
      coef_loaded <= 1'b0;
    end else if (coef_start) begin
      coef_loaded <= 1'b0;
    end else if (coef_ready) begin
      coef_loaded <= 1'b1;
    end else if (prof.state[coef_prof] != PS_VALID) begin
      coef_loaded <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_start) coef_prof <= in.ctx.prof;
  end

  // ---------------------------------------------------------------- control
  logic msg_ok;  // the input beat may be encoded now
  logic in_fire;
  logic out_free;
  logic par_active;  // parity beats of the previous codeword are going out
  logic [PB_W-1:0] par_left;  // parity beats still to send
  logic [PB_W-1:0] par_beats;  // ceil((n-k)/P) of the codeword being encoded
  logic par_fire;
  logic [CNT_W-1:0] par_keep;  // n-k-p parity symbols that are stored
  logic [PB_W-1:0] par_idx;  // index of the parity beat being sent
  cw_ctx_t par_ctx;
  logic [NR-1:0][SYM_W-1:0] rem;  // LFSR remainder, left-aligned
  logic [NR-1:0][SYM_W-1:0] rem_next;
  logic [NR-1:0][SYM_W-1:0] par_reg;  // remainder of the finished codeword
  field_e in_field;

  logic in_emit;  // the input beat taken loads the output stage

  assign in_field = prof.cfg[in.ctx.prof].field;
  assign msg_ok = coef_loaded && (coef_prof == in.ctx.prof) && !coef_busy;
  assign in_fire = in.valid && in.ready;
  assign par_fire = par_active && out_free;
  assign coef_start = in.valid && !msg_ok && !coef_busy && !coef_ready && !par_active;

  always_comb begin
    par_beats = '0;
    for (int b = 0; b <= NR / P + 1; b++) begin
      if (int'(prof.nk[in.ctx.prof]) > b * P) par_beats = PB_W'(b + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      par_active <= 1'b0;
      par_left <= '0;
      par_idx <= '0;
    end else if (in_fire && in.eof) begin
      par_active <= 1'b1;
      par_left <= par_beats;
      par_idx <= '0;
    end else if (par_fire) begin
      par_left <= par_left - PB_W'(1);
      par_idx  <= par_idx + PB_W'(1);
      if (par_left == PB_W'(1)) par_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && in.eof) begin
      par_reg  <= rem_next;
      par_ctx  <= in.ctx;
      par_keep <= prof.nk[in.ctx.prof] - prof.cfg[in.ctx.prof].punct;
    end
  end

  // ---------------------------------------------------------------- LFSR step
  // u[q] = message symbol entering at degree 2*T_MAX+q plus the remainder symbol shifted
  // there; R' = (R shifted up by P, low part) + sum_q u[q] * C[q].
  logic [P-1:0][SYM_W-1:0] feed;

  always_comb begin
    for (int q = 0; q < P; q++) begin
      feed[q] = in.sym[P-1-q];
      if (NR + q - P >= 0 && NR + q - P < NR) feed[q] = feed[q] ^ rem[NR+q-P];
    end
  end

  always_comb begin
    for (int j = 0; j < NR; j++) begin
      rem_next[j] = (j >= P) ? rem[j-P] : '0;
      for (int q = 0; q < P; q++) begin
        rem_next[j] = rem_next[j] ^ gf_mul(feed[q], coef[q][j], in_field);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) rem <= in.eof ? '0 : rem_next;
    else if (coef_start) rem <= '0;
  end

  // ---------------------------------------------------------------- output stage
  // The stage register feeds a skid buffer, so in.ready never depends on out.ready
  // combinationally.
  localparam int BEAT_BITS = P * SYM_W + 2 * P + 2 + $bits(cw_ctx_t);

  logic                 st_valid;
  logic [BEAT_BITS-1:0] st_beat;
  logic                 skid_ready;

  assign out_free = !st_valid || skid_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      st_valid <= 1'b0;
    end else if (out_free) begin
      st_valid <= par_fire || in_emit;
    end
  end

  if (!TAIL) begin : g_beats
    // Parity beat b, lane l carries parity position n-k-1-(b*P+l), held at rem index
    // NR-1-(b*P+l); lanes past n-k-p are not stored. Parity beats take the output first; a
    // message beat waits for a free output register.
    logic [P-1:0][SYM_W-1:0] par_sym;
    logic [P-1:0]            par_vld;

    assign in.ready = msg_ok && out_free && !par_active;
    assign in_emit  = in_fire;

    always_comb begin
      for (int l = 0; l < P; l++) begin
        par_sym[l] = '0;
        par_vld[l] = 1'b0;
        for (int b = 0; b <= NR / P; b++) begin
          if (par_idx == PB_W'(b) && b * P + l < NR) begin
            par_sym[l] = par_reg[NR-1-(b*P+l)];
            par_vld[l] = (CNT_W'(b * P + l) < par_keep);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (par_fire) begin
        st_beat <= {par_sym, P'(0), par_vld, 1'b0, (par_left == PB_W'(1)), par_ctx};
      end else if (in_fire) begin
        st_beat <= {in.sym, P'(0), in.lane_vld, in.sof, 1'b0, in.ctx};
      end
    end
  end else begin : g_tail
    // Decode framing on the output: message symbol s (input lane (-k) mod P + s of the stream)
    // goes to output lane (-n) mod P + s, sh = (-(n-k)) mod P lanes up. Each input beat is
    // rotated up by sh: its lanes from sh up complete the output beat, those below sh (carry)
    // open the next one. After the last message beat one beat is left: its carry and the
    // n-k parity symbols in lanes sh..P-1 (n-k = P: sh = 0, a beat of parity only). When the
    // rotated first beat holds pad lanes only ((-n) mod P + n-k < P) it has no output: it is
    // taken beside the previous codeword's last beat, so a codeword costs (n+z)/P cycles, and
    // the next output beat carries sof. n-k <= P, so there is one parity beat per codeword.
    localparam int LP = $clog2(P);

    logic [LP-1:0] sh_nx;  // (-(n-k)) mod P of coef_prof
    logic [LP-1:0] sh_q;  // lane shift of coef_prof's codewords
    logic [P-1:0] hi_q;  // lanes at or above sh_q: from the current beat
    logic drop_q;  // a first beat of coef_prof has no output lanes
    logic [CNT_W:0] drop_sum;
    logic skip_ok;  // the beat may be taken beside the parity beat
    logic [P-1:0][SYM_W-1:0] rot_sym;
    logic [P-1:0] rot_vld;
    logic [P-1:0][SYM_W-1:0] cy_sym;  // carry: rotated previous beat, lanes below sh_q
    logic [P-1:0] cy_vld;
    logic [P-1:0][SYM_W-1:0] msg_sym;
    logic [P-1:0] msg_vld;
    logic sof_pend;  // the codeword's first beat had no output
    logic [LP-1:0] pc_sh;  // the finished codeword's lane shift
    logic [P-1:0] pc_hi;
    logic [P-1:0][SYM_W-1:0] pc_cy_sym;  // its last carry
    logic [P-1:0] pc_cy_vld;
    logic pc_sof;  // its first output beat is the parity beat
    logic [P-1:0][SYM_W-1:0] pv;  // parity, highest position in lane 0
    logic [P-1:0][SYM_W-1:0] pv_rot;
    logic [P-1:0][SYM_W-1:0] fin_sym;
    logic [P-1:0] fin_vld;
    logic [CNT_W:0] pv_lim;  // sh + n-k-p: parity lanes below it are stored
    logic [PB_W-1:0] unused_par_idx;

    function automatic logic [P-1:0][SYM_W-1:0] rot_syms(input logic [P-1:0][SYM_W-1:0] v,
                                                         input logic [LP-1:0] n);
      logic [P*SYM_W-1:0] r;
      r = v;
      for (int i = 0; i < LP; i++) begin
        if (n[i]) r = (r << ((1 << i) * SYM_W)) | (r >> ((P - (1 << i)) * SYM_W));
      end
      return r;
    endfunction

    function automatic logic [P-1:0] rot_bits(input logic [P-1:0] v, input logic [LP-1:0] n);
      logic [P-1:0] r;
      r = v;
      for (int i = 0; i < LP; i++) begin
        if (n[i]) r = (r << (1 << i)) | (r >> (P - (1 << i)));
      end
      return r;
    endfunction

    assign unused_par_idx = par_idx;

    // Constants of coef_prof, taken while its matrix is not loaded (the matrix computation
    // after every change of coef_prof or of its profile takes longer than one cycle).
    assign drop_sum = (CNT_W + 1)'(prof.pad[coef_prof]) + (CNT_W + 1)'(prof.nk[coef_prof]);

    assign sh_nx = LP'((CNT_W + 1)'(P) - (CNT_W + 1)'(prof.nk[coef_prof]));

    always_ff @(posedge clk) begin
      if (!coef_loaded) begin
        sh_q   <= sh_nx;
        drop_q <= (drop_sum < (CNT_W + 1)'(P));
        for (int l = 0; l < P; l++) begin
          hi_q[l] <= (LP'(l) >= sh_nx);
        end
      end
    end

    // A message beat needs the output stage, with no parity beat pending; a first beat with
    // no output lanes (not also the last) may go beside the parity beat.
    assign skip_ok  = par_active && in.sof && !in.eof && drop_q;
    assign in.ready = msg_ok && ((out_free && !par_active) || skip_ok);
    assign in_emit  = in_fire && !(in.sof && drop_q);

    assign rot_sym  = rot_syms(in.sym, sh_q);
    assign rot_vld  = rot_bits(in.lane_vld, sh_q);

    // Lanes below sh_q come from the previous beat of the codeword (pad on a first beat).
    always_comb begin
      for (int l = 0; l < P; l++) begin
        msg_sym[l] = hi_q[l] ? rot_sym[l] : (in.sof ? SYM_W'(0) : cy_sym[l]);
        msg_vld[l] = hi_q[l] ? rot_vld[l] : (!in.sof && cy_vld[l]);
      end
    end

    always_ff @(posedge clk) begin
      if (in_fire) begin
        cy_sym <= rot_sym;
        cy_vld <= rot_vld & ~hi_q;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        sof_pend <= 1'b0;
      end else if (in_fire) begin
        sof_pend <= in.sof && drop_q && !in.eof;
      end
    end

    // The finished codeword's last beat: its carry and first-beat flag; the parity lanes
    // below pc_sh + n-k-p are stored.
    always_ff @(posedge clk) begin
      if (in_fire && in.eof) begin
        pc_sh <= sh_q;
        pc_hi <= hi_q;
        pc_cy_sym <= rot_sym;
        pc_cy_vld <= rot_vld & ~hi_q;
        pc_sof <= in.sof && drop_q;
      end
    end

    assign pv_lim = (CNT_W + 1)'(pc_sh) + (CNT_W + 1)'(par_keep);

    always_comb begin
      for (int m = 0; m < P; m++) begin
        pv[m] = (m < NR) ? par_reg[NR-1-m] : SYM_W'(0);
      end
    end

    assign pv_rot = rot_syms(pv, pc_sh);

    always_comb begin
      for (int l = 0; l < P; l++) begin
        fin_sym[l] = pc_hi[l] ? pv_rot[l] : pc_cy_sym[l];
        fin_vld[l] = pc_hi[l] ? ((CNT_W + 1)'(l) < pv_lim) : pc_cy_vld[l];
      end
    end

    always_ff @(posedge clk) begin
      if (par_fire) begin
        st_beat <= {fin_sym, P'(0), fin_vld, pc_sof, 1'b1, par_ctx};
      end else if (in_emit) begin
        st_beat <= {msg_sym, P'(0), msg_vld, in.sof || sof_pend, 1'b0, in.ctx};
      end
    end
  end

  ers_skid #(
      .W(BEAT_BITS)
  ) u_out_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (st_valid),
      .in_ready (skid_ready),
      .in_data  (st_beat),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data ({out.sym, out.era, out.lane_vld, out.sof, out.eof, out.ctx})
  );

endmodule
