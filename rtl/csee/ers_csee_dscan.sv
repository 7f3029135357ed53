// ers_csee_dscan: decision scan of the Chien search: the error locator sigma alone at 2P
// positions a cycle, its roots counted and compared with its degree.
// Pair row m covers rows 2m and 2m+1: lane l (0..2P-1) is position i = n+z-1-2mP-l. Row
// registers hold sigma_j * chien_off[j] * alpha^(2jmP) (start values shared with the value
// scan), stepped by the constant alpha^(2jP) a pair row.
// Stage 1: per lane, coefficient j times the constant alpha^(j*l) and one XOR tree of T_MAX+1
// terms, sigma(X^-1) registered. Stage 2: zero detect, the lane's root flag (root, valid position
// and not an erasure), popcount of the 2P flags, and on the last pair row the decision, written
// into the decision FIFO; the degree minus the count of the earlier pair rows is a register.
// The pair row's erasure flags are popped from the erasure-flag FIFO at issue and read in stage 2
// with their parity flag: a failed entry of the codeword sets ctx.discard of its decision, and
// flg_use says the entry read is used (its codeword not already discarded) for the report.
// A skip token pops its codeword's entries in the same pair rows and writes no decision.
// Latency: start values (direct or start) in cycle c-1, pair row m issued in c+m; the decision
// of a codeword of B rows is written at the end of c+ceil(B/2) (valid at the FIFO output in the
// cycle after). RS(255,239): result 22, pair rows 23..30, decision valid 32.
// Handshakes: none inside; a pair row is issued only with its flag entry stored, a last pair
// row only with room for the decision in the FIFO; free says the row registers take the next
// codeword in this cycle (idle, or last pair row issued).
module ers_csee_dscan
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int DEC_DEPTH = 3,
    localparam int DEC_CNT_W = $clog2(DEC_DEPTH + 1),
    localparam int PAD_W = 5
) (
    input  logic                        clk,
    input  logic                        rst,
    // next codeword: start values (direct) or the shadow set (start), context, profile values
    input  logic                        direct,
    input  logic                        start,
    input  sym_t        [      T_MAX:0] start_sig,
    input  sym_t        [      T_MAX:0] sh_sig,
    input  field_e                      nx_fld,
    input  logic        [    PAD_W-1:0] nx_pad,
    input  logic        [   BEAT_W-1:0] nx_beats,
    input  logic        [    CNT_W-1:0] nx_deg,
    input  logic        [    CNT_W-1:0] nx_era,
    input  logic                        nx_fail,
    input  logic                        nx_ovf,
    input  logic                        nx_skip,
    input  cw_ctx_t                     nx_ctx,
    output logic                        free,
    // erasure flags of the pair row (flg_era in the cycle after the pop)
    input  logic                        flg_avail,
    output logic                        flg_pop,
    input  logic        [      2*P-1:0] flg_era,
    input  logic                        flg_perr,    // the entry failed its parity check
    output logic                        flg_use,     // stage 2 uses the entry read
    output logic        [    JOB_W-1:0] flg_slot,    // its codeword's job slot
    // decision FIFO write side
    input  logic        [DEC_CNT_W-1:0] dec_count,
    output logic                        dec_wr,
    output logic                        dec_ok,
    output unc_reason_e                 dec_reason,
    output logic        [    CNT_W-1:0] dec_n_err,
    output logic        [    CNT_W-1:0] dec_n_era,
    output cw_ctx_t                     dec_ctx
);
  localparam int N_SIG = T_MAX + 1;
  localparam int N_LANES = 2 * P;
  localparam int PC_W = $clog2(N_LANES + 1);  // popcount of one pair row
  localparam int REM_W = (PC_W > CNT_W) ? PC_W : CNT_W;  // degree minus the roots counted

  if (P < 1 || P > 2 ** PAD_W) begin : g_bad_param0
    $fatal(1, "ers_csee_dscan: P must be in 1..32");
  end
  if (T_MAX < 1 || T_MAX >= 2 ** CNT_W) begin : g_bad_param1
    $fatal(1, "ers_csee_dscan: T_MAX must fit the count width");
  end
  if (DEC_DEPTH < 3) begin : g_bad_param2
    $fatal(1, "ers_csee_dscan: DEC_DEPTH must be at least 3 for one codeword a cycle");
  end

  typedef struct packed {
    logic [CNT_W-1:0] deg;
    logic [CNT_W-1:0] era;
    logic             fail;
    logic             ovf;
    logic             skip;  // decided by the rebuild unit: flags popped, no decision
    cw_ctx_t          ctx;
  } dmeta_t;

  // ---------------------------------------------------------------- codeword being scanned
  logic                 dc_valid;
  logic   [ BEAT_W-1:0] dc_prow;  // pair row to issue
  logic   [ BEAT_W-1:0] dc_last_prow;  // ceil(B/2)-1
  logic                 dc_odd;  // B odd: the last pair row's second half lies below 0
  logic   [  PAD_W-1:0] dc_pad;
  field_e               dc_fld;
  dmeta_t               dc_meta;
  logic                 dc_last;
  logic                 issue;
  logic                 load;
  logic                 dec_credit;
  sym_t   [  N_SIG-1:0] dsig;
  sym_t   [  N_SIG-1:0] dsig_step;
  sym_t   [N_LANES-1:0] lane_sum;
  logic   [N_LANES-1:0] lane_vld;

  // ---------------------------------------------------------------- stage 1
  logic                 d1_valid;
  logic                 d1_first;
  logic                 d1_last;
  dmeta_t               d1_meta;
  sym_t   [N_LANES-1:0] d1_sum;
  logic   [N_LANES-1:0] d1_vld;

  // ---------------------------------------------------------------- stage 2
  logic   [N_LANES-1:0] root;
  logic   [   PC_W-1:0] pcnt;
  logic   [  REM_W-1:0] rem_q;  // degree minus the roots of the earlier pair rows
  logic                 over_q;  // roots of the earlier pair rows exceed the degree
  logic   [  REM_W-1:0] rem_cur;
  logic                 over_cur;
  logic   [    REM_W:0] rem_diff;
  logic                 count_ok;
  logic                 perr_q;  // a flag entry of the earlier pair rows failed its parity
  logic                 perr_cur;

  assign load = direct || start;
  assign dc_last = (dc_prow == dc_last_prow);
  // Decisions held: in the FIFO and the one in stage 1 (written at the end of this cycle). A
  // skip token writes none, so its last pair row needs no credit.
  assign dec_credit = (DEC_CNT_W'(d1_valid && d1_last && !d1_meta.skip) + dec_count) <
      DEC_CNT_W'(DEC_DEPTH);
  assign issue = dc_valid && flg_avail && (!dc_last || dec_credit || dc_meta.skip);
  assign free = !dc_valid || (issue && dc_last);
  assign flg_pop = issue;

  // ---------------------------------------------------------------- control
  always_ff @(posedge clk) begin
    if (rst) begin
      dc_valid <= 1'b0;
      dc_prow  <= '0;
      d1_valid <= 1'b0;
    end else begin
      if (load) dc_valid <= 1'b1;
      else if (issue && dc_last) dc_valid <= 1'b0;
      if (load) dc_prow <= '0;
      else if (issue) dc_prow <= dc_prow + BEAT_W'(1);
      d1_valid <= issue;
    end
  end

  // Codeword context and profile values of the scan.
  always_ff @(posedge clk) begin
    if (load) begin
      dc_last_prow <= (nx_beats - BEAT_W'(1)) >> 1;
      dc_odd       <= nx_beats[0];
      dc_pad       <= nx_pad;
      dc_fld       <= nx_fld;
      dc_meta.deg  <= nx_deg;
      dc_meta.era  <= nx_era;
      dc_meta.fail <= nx_fail;
      dc_meta.ovf  <= nx_ovf;
      dc_meta.skip <= nx_skip;
      dc_meta.ctx  <= nx_ctx;
    end
  end

  // ---------------------------------------------------------------- row registers
  // Row step: coefficient j times the constant alpha^(2jP), two rows down (coefficient 0 keeps
  // its value).
  assign dsig_step[0] = dsig[0];
  for (genvar j = 1; j < N_SIG; j++) begin : g_step
    ers_csee_cmul #(
        .EXP(2 * j * P)
    ) u_cmul (
        .fld(dc_fld),
        .a  (dsig[j]),
        .y  (dsig_step[j])
    );
  end

  always_ff @(posedge clk) begin
    if (direct) dsig <= start_sig;
    else if (start) dsig <= sh_sig;
    else if (issue && !dc_last) dsig <= dsig_step;
  end

  // ---------------------------------------------------------------- stage 1: lanes
  // Lane l: sum over j of sigma_j times the constant alpha^(j*l); sigma(X^-1) of position
  // n+z-1-2mP-l.
  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    sym_t [N_SIG-1:0] term;

    for (genvar j = 0; j < N_SIG; j++) begin : g_term
      ers_csee_cmul #(
          .EXP(j * l)
      ) u_cmul (
          .fld(dc_fld),
          .a  (dsig[j]),
          .y  (term[j])
      );
    end

    always_comb begin : p_sum
      lane_sum[l] = '0;
      for (int j = 0; j < N_SIG; j++) lane_sum[l] = lane_sum[l] ^ term[j];
    end
  end

  // Valid positions: the front pad lanes (i >= n: lanes 0..z-1 of pair row 0) and, for odd B,
  // the second half of the last pair row (i < 0) never count.
  always_comb begin : p_lane_vld
    for (int l = 0; l < N_LANES; l++) begin
      lane_vld[l] = !((dc_prow == '0) && (l < int'(dc_pad))) && !(dc_last && dc_odd && (l >= P));
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      d1_first <= (dc_prow == '0);
      d1_last  <= dc_last;
      d1_meta  <= dc_meta;
      d1_sum   <= lane_sum;
      d1_vld   <= lane_vld;
    end
  end

  // ---------------------------------------------------------------- stage 2: count, decision
  // A root of sigma on an erasure position is not counted (punctured positions are erasures in
  // the stream): the count equals the degree exactly when the errata locator sigma*gamma has as
  // many distinct roots inside the shortened length as its degree.
  always_comb begin : p_root
    for (int l = 0; l < N_LANES; l++) root[l] = d1_vld[l] && (d1_sum[l] == '0) && !flg_era[l];
  end

  always_comb begin : p_popcount
    pcnt = '0;
    for (int l = 0; l < N_LANES; l++) pcnt = pcnt + PC_W'(root[l]);
  end

  // The first pair row starts from the degree, never from the register of the previous codeword.
  always_comb begin : p_remain
    rem_cur  = d1_first ? REM_W'(d1_meta.deg) : rem_q;
    over_cur = d1_first ? 1'b0 : over_q;
    rem_diff = {1'b0, rem_cur} - {1'b0, REM_W'(pcnt)};
    count_ok = !over_cur && (REM_W'(pcnt) == rem_cur);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rem_q  <= '0;
      over_q <= 1'b0;
    end else if (d1_valid) begin
      rem_q  <= rem_diff[REM_W-1:0];
      over_q <= over_cur || rem_diff[REM_W];
    end
  end

  always_comb begin : p_decision
    dec_ok = !d1_meta.ovf && !d1_meta.fail && count_ok;
    if (d1_meta.ovf) dec_reason = UNC_ERASURE_OVF;
    else if (d1_meta.fail) dec_reason = UNC_DEGREE_FAIL;
    else if (!count_ok) dec_reason = UNC_ROOT_COUNT;
    else dec_reason = UNC_NONE;
    dec_n_err = dec_ok ? d1_meta.deg : '0;
  end

  // Parity of the flag entries: any failed entry of the codeword discards it at its decision.
  assign perr_cur = flg_perr || (!d1_first && perr_q);

  always_ff @(posedge clk) begin
    if (rst) perr_q <= 1'b0;
    else if (d1_valid) perr_q <= perr_cur;
  end

  always_comb begin : p_dec_ctx
    dec_ctx = d1_meta.ctx;
    if (perr_cur) dec_ctx.discard = 1'b1;
  end

  assign dec_wr = d1_valid && d1_last && !d1_meta.skip;
  assign dec_n_era = d1_meta.era;
  assign flg_use = d1_valid && !d1_meta.ctx.discard;
  assign flg_slot = d1_meta.ctx.slot;
endmodule
