// ers_enc: P-parallel systematic Reed-Solomon encoder with run-time generator.
// The remainder is held left-aligned in 2*T_MAX symbols, R = x^D * r with D = 2*T_MAX-(n-k),
// so the structure is fixed: per beat R' = (R x^P + M x^(2*T_MAX)) mod G, G = x^D g(x), a
// P x 2*T_MAX matrix of variable multipliers by C[q] = x^(2*T_MAX+q) mod G (ers_enc_coef).
// Input: encode framing on `in` (front pad (-k) mod P lanes with lane_vld = 0, then the k
// message symbols, sof/eof). Output: the message beats as they came, then ceil((n-k)/P) parity
// beats, highest position first; the last p (punctured) parity symbols and the lanes past n-k
// have lane_vld = 0. The next message is taken while parity is emitted.
// Latency: two cycles in to out; the parity beats follow the last message beat directly.
// A codeword whose profile differs from the loaded matrix (or whose profile was rewritten)
// stalls the input for P+2 cycles while ers_enc_coef computes the matrix.
// Handshakes: valid/ready on in and out; a stage register and a skid buffer drive out, so
// in.ready comes from registers only.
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

  if (P < 1 || T_MAX < 1 || N_PROFILES < 1 || N_PROFILES > 8) begin : g_bad_param
    $fatal(1, "ers_enc: P and T_MAX must be at least 1, N_PROFILES 1..8");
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

  assign in_field = prof.cfg[in.ctx.prof].field;
  assign msg_ok = coef_loaded && (coef_prof == in.ctx.prof) && !coef_busy;
  // Parity beats take the output first; a message beat waits for a free output register.
  assign in.ready = msg_ok && out_free && !par_active;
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
  // Parity beat b, lane l carries parity position n-k-1-(b*P+l), held at rem index
  // NR-1-(b*P+l); lanes past n-k-p are not stored. The stage register feeds a skid buffer,
  // so in.ready never depends on out.ready combinationally.
  localparam int BEAT_BITS = P * SYM_W + 2 * P + 2 + $bits(cw_ctx_t);

  logic [        P-1:0][SYM_W-1:0] par_sym;
  logic [        P-1:0]            par_vld;
  logic                            st_valid;
  logic [BEAT_BITS-1:0]            st_beat;
  logic                            skid_ready;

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

  assign out_free = !st_valid || skid_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      st_valid <= 1'b0;
    end else if (out_free) begin
      st_valid <= par_fire || in_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (par_fire) begin
      st_beat <= {par_sym, P'(0), par_vld, 1'b0, (par_left == PB_W'(1)), par_ctx};
    end else if (in_fire) begin
      st_beat <= {in.sym, P'(0), in.lane_vld, in.sof, 1'b0, in.ctx};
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
