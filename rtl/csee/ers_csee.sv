// ers_csee: P-parallel Chien search and errata evaluator (peCSEE) with Forney magnitudes.
// Takes the error locator sigma, the erasure locator gamma and the high-order errata evaluator
// omega of one codeword, scans the positions n+z-1 down to 0, P a row (lane l of row b is
// position n+z-1-b*P-l), and emits one errata row per row (the errata value where sigma(X^-1) = 0
// or gamma(X^-1) = 0, else 0) and then the decision: ok when there is no erasure overflow, no
// degree failure and the roots of sigma that are not erasures in the valid positions (pad lanes
// excluded, punctured positions included) number sig_deg.
// Pipeline: start values (loc handshake) -> scan set (row register) -> stage 1 lane sums ->
// stage 2 flags, psi_odd, F*omega -> stage 3 inverse ROM and errata values, decision, into the
// output FIFOs. A result taken while the scan set is free goes straight to row 0; one taken while
// a codeword is scanned waits in the shadow set, and its row 0 follows the previous codeword's
// last row in the next cycle.
// Latency: loc handshake in cycle c (scan set free), row b issued at c+1+b, errata row b valid
// at c+4+b; the decision is offered in the cycle after its last errata row is taken, c+B+4 at
// the earliest. RS(255,239): solver result 22, start values (row 0) 23, rows 23..38, last
// errata row 41, decision 42.
// Handshakes: in.ready = shadow set free (a register). errata and dec are valid/ready from FIFOs;
// a row is issued only when the errata FIFO has room for every row in flight, a last row only
// when the decision FIFO has room, so the stages never stall.
module ers_csee
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input logic             clk,
    input logic             rst,
          ers_loc_if.dst    in,      // locators, evaluator and flags of one codeword
          ers_prof_if.user  prof,    // profile constants
          ers_errata_if.src errata,  // errata rows
          ers_dec_if.src    dec      // codeword decisions
);
  localparam int N_SIG = T_MAX + 1;
  localparam int N_GAM = 2 * T_MAX + 1;
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  // Rows issued and not yet popped: stage 1, stage 2 and the FIFO; a row issued in cycle t is
  // popped at the earliest at the end of t+3, so 4 entries sustain one row per cycle.
  localparam int ERR_DEPTH = 4;
  // A decision holds its credit from the issue of its last row (t) until its pop, at the
  // earliest in t+4 (the cycle after its last errata row is taken): 5 entries sustain one
  // codeword per cycle (B = 1), fewer would put bubbles between short codewords.
  localparam int DEC_DEPTH = 5;
  localparam int ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam int DEC_CNT_W = $clog2(DEC_DEPTH + 1);
  localparam int ROOT_W = BEAT_W + $clog2(P + 1);  // roots of a codeword: up to B*P
  localparam int PAD_W = 5;  // width of prof.pad
  localparam int ERR_W = BEAT_W + P * SYM_W + 1 + $bits(cw_ctx_t);
  localparam int DEC_W = 1 + $bits(unc_reason_e) + 2 * CNT_W + $bits(cw_ctx_t);

  if (P < 1 || P > 2 ** PAD_W) begin : g_bad_param0
    $fatal(1, "ers_csee: P must be in 1..32");
  end
  if (T_MAX < 1 || 2 * T_MAX >= 2 ** CNT_W) begin : g_bad_param1
    $fatal(1, "ers_csee: 2*T_MAX must fit the count width");
  end
  if (N_PROFILES < 1 || N_PROFILES > 2 ** PROF_W) begin : g_bad_param2
    $fatal(1, "ers_csee: N_PROFILES must be in 1..8");
  end

  typedef struct packed {
    logic [CNT_W-1:0] deg;
    logic [CNT_W-1:0] era;
    logic             fail;
    logic             ovf;
    cw_ctx_t          ctx;
  } cw_meta_t;

  typedef struct packed {
    logic [BEAT_W-1:0] row;
    logic              first;
    logic              last;
    field_e            fld;
    cw_meta_t          meta;
  } row_meta_t;

  // ---------------------------------------------------------------- shadow set (next codeword)
  logic                sh_valid;
  cw_meta_t            sh_meta;
  logic                load;
  logic                load_direct;
  logic                load_shadow;
  logic     [PI_W-1:0] in_pidx;
  logic     [PI_W-1:0] sh_pidx;
  logic     [PI_W-1:0] nx_pidx;
  cw_meta_t            in_meta;

  assign in_pidx = in.ctx.prof[PI_W-1:0];
  assign sh_pidx = sh_meta.ctx.prof[PI_W-1:0];
  assign in.ready = !sh_valid;
  assign load = in.valid && !sh_valid;

  // ---------------------------------------------------------------- scan set (row register)
  logic                  sc_valid;
  logic     [BEAT_W-1:0] sc_row;
  logic     [BEAT_W-1:0] sc_last_row;
  field_e                sc_fld;
  logic     [ PAD_W-1:0] sc_pad;
  cw_meta_t              sc_meta;
  logic     [  PI_W-1:0] sc_pidx;
  logic                  sc_last;
  logic                  scan_free;
  logic                  start;
  logic                  issue;
  logic                  row_credit;
  logic                  dec_credit;
  sym_t     [ N_SIG-1:0] sig;
  sym_t     [ N_GAM-1:0] gam;
  sym_t     [ N_GAM-2:0] om;
  logic     [     P-1:0] issue_pad;

  assign sc_pidx = sc_meta.ctx.prof[PI_W-1:0];
  assign sc_last = (sc_row == sc_last_row);

  // ---------------------------------------------------------------- stages 1 and 2
  logic                      s1_valid;
  row_meta_t                 s1;
  logic                      s2_valid;
  row_meta_t                 s2;
  logic      [        P-1:0] s2_root;
  sym_t      [        P-1:0] s3_val;

  // ---------------------------------------------------------------- output FIFOs
  logic      [ERR_CNT_W-1:0] err_count;
  logic      [DEC_CNT_W-1:0] dec_count;
  logic      [    ERR_W-1:0] err_wr_data;
  logic      [    ERR_W-1:0] err_rd_data;
  logic      [    DEC_W-1:0] dec_wr_data;
  logic      [    DEC_W-1:0] dec_rd_data;
  logic                      dec_wr;
  logic                      err_wr_ready;
  logic                      dec_wr_ready;
  logic                      unused_wr_ready;
  logic                      dec_head_valid;
  logic                      dec_rows_sent;
  logic                      dec_pop;
  logic      [DEC_CNT_W-1:0] dec_pend;  // last errata rows taken, decision not yet taken

  // ---------------------------------------------------------------- issue control
  // Credits from registers only: rows in stage 1, stage 2 and the FIFO, and decisions likewise.
  always_comb begin : p_credit
    row_credit = (ERR_CNT_W'(s1_valid) + ERR_CNT_W'(s2_valid) + err_count) < ERR_CNT_W'(ERR_DEPTH);
    dec_credit = (DEC_CNT_W'(s1_valid && s1.last) + DEC_CNT_W'(s2_valid && s2.last) + dec_count)
        < DEC_CNT_W'(DEC_DEPTH);
  end

  assign issue = sc_valid && row_credit && (!sc_last || dec_credit);
  // The scan set takes the next codeword when it is idle or issues its last row: from the
  // shadow set when that holds one, else straight from the input (load and start never meet,
  // as the input is taken only while the shadow set is free).
  assign scan_free = !sc_valid || (issue && sc_last);
  assign start = sh_valid && scan_free;
  assign load_direct = load && scan_free;
  assign load_shadow = load && !scan_free;
  assign nx_pidx = sh_valid ? sh_pidx : in_pidx;

  always_comb begin : p_issue_pad
    for (int l = 0; l < P; l++) issue_pad[l] = (sc_row == '0) && (PAD_W'(l) < sc_pad);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sh_valid <= 1'b0;
      sc_valid <= 1'b0;
      sc_row   <= '0;
    end else begin
      if (load_shadow) sh_valid <= 1'b1;
      else if (start) sh_valid <= 1'b0;
      if (start || load_direct) sc_valid <= 1'b1;
      else if (issue && sc_last) sc_valid <= 1'b0;
      if (start || load_direct) sc_row <= '0;
      else if (issue) sc_row <= sc_row + BEAT_W'(1);
    end
  end

  assign in_meta.deg  = in.sig_deg;
  assign in_meta.era  = in.n_era;
  assign in_meta.fail = in.fail;
  assign in_meta.ovf  = in.overflow;
  assign in_meta.ctx  = in.ctx;

  // Codeword context of the shadow and scan sets; profile values looked up when entering the
  // scan set.
  always_ff @(posedge clk) begin
    if (load_shadow) sh_meta <= in_meta;
    if (start || load_direct) begin
      sc_meta     <= sh_valid ? sh_meta : in_meta;
      sc_last_row <= prof.beats[nx_pidx] - BEAT_W'(1);
      sc_pad      <= prof.pad[nx_pidx];
      sc_fld      <= prof.cfg[nx_pidx].field;
    end
  end

  ers_csee_coef #(
      .P    (P),
      .T_MAX(T_MAX)
  ) u_coef (
      .clk       (clk),
      .load      (load_shadow),
      .direct    (load_direct),
      .load_fld  (prof.cfg[in_pidx].field),
      .load_nk   (prof.nk[in_pidx]),
      .load_sigma(in.sigma),
      .load_gamma(in.gamma),
      .load_omega(in.omega),
      .load_off  (prof.chien_off[in_pidx]),
      .start     (start),
      .step      (issue && !sc_last),
      .scan_fld  (sc_fld),
      .sig       (sig),
      .gam       (gam),
      .om        (om)
  );

  // ---------------------------------------------------------------- lanes
  for (genvar l = 0; l < P; l++) begin : g_lane
    ers_csee_lane #(
        .P    (P),
        .T_MAX(T_MAX),
        .LANE (l)
    ) u_lane (
        .clk        (clk),
        .issue      (issue),
        .issue_first(sc_row == '0),
        .issue_pad  (issue_pad[l]),
        .issue_fld  (sc_fld),
        .sig        (sig),
        .gam        (gam),
        .om         (om),
        .forney0    (prof.forney0[sc_pidx][l]),
        .forney_step(prof.forney_step[sc_pidx]),
        .s1_valid   (s1_valid),
        .s1_fld     (s1.fld),
        .s2_fld     (s2.fld),
        .s2_root    (s2_root[l]),
        .s3_val     (s3_val[l])
    );
  end

  // Row context through stages 1 and 2 (the scan set may already hold the next codeword).
  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1.row   <= sc_row;
      s1.first <= (sc_row == '0);
      s1.last  <= sc_last;
      s1.fld   <= sc_fld;
      s1.meta  <= sc_meta;
    end
    if (s1_valid) s2 <= s1;
  end

  // ---------------------------------------------------------------- stage 3: root count, decision
  // s2_root marks a root of sigma that is not a root of gamma, in a valid lane: the count equals
  // sig_deg exactly when psi = sigma*gamma has deg psi distinct roots in the shortened length.
  logic        [ROOT_W-1:0] root_row;
  logic        [ROOT_W-1:0] root_acc;
  logic        [ROOT_W-1:0] root_total;
  logic                     dec_ok;
  unc_reason_e              dec_reason;
  logic        [ CNT_W-1:0] dec_n_err;

  always_comb begin : p_root_count
    root_row = '0;
    for (int l = 0; l < P; l++) root_row = root_row + ROOT_W'(s2_root[l]);
    root_total = (s2.first ? '0 : root_acc) + root_row;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) root_acc <= root_total;
  end

  always_comb begin : p_decision
    dec_ok    = !s2.meta.ovf && !s2.meta.fail && (root_total == ROOT_W'(s2.meta.deg));
    dec_n_err = dec_ok ? s2.meta.deg : '0;
    if (s2.meta.ovf) dec_reason = UNC_ERASURE_OVF;
    else if (s2.meta.fail) dec_reason = UNC_DEGREE_FAIL;
    else if (!dec_ok) dec_reason = UNC_ROOT_COUNT;
    else dec_reason = UNC_NONE;
  end

  // ---------------------------------------------------------------- output FIFOs
  assign err_wr_data = {s2.row, s3_val, s2.last, s2.meta.ctx};
  assign dec_wr_data = {dec_ok, dec_reason, dec_n_err, s2.meta.era, s2.meta.ctx};
  assign dec_wr = s2_valid && s2.last;
  // The credits guarantee room for every write: wr_ready is high whenever a FIFO is written (the
  // bound checker asserts it), so the write side needs no ready.
  assign unused_wr_ready = err_wr_ready ^ dec_wr_ready;

  ers_fifo #(
      .W    (ERR_W),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(s2_valid),
      .wr_ready(err_wr_ready),
      .wr_data (err_wr_data),
      .rd_valid(errata.valid),
      .rd_ready(errata.ready),
      .rd_data (err_rd_data),
      .count   (err_count)
  );

  ers_fifo #(
      .W    (DEC_W),
      .DEPTH(DEC_DEPTH)
  ) u_dec_fifo (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(dec_wr),
      .wr_ready(dec_wr_ready),
      .wr_data (dec_wr_data),
      .rd_valid(dec_head_valid),
      .rd_ready(dec_pop),
      .rd_data (dec_rd_data),
      .count   (dec_count)
  );

  assign {errata.row, errata.val, errata.last, errata.ctx} = err_rd_data;

  // A decision is offered once its codeword's last errata row has been taken (the decision FIFO
  // runs ahead of the errata FIFO while errata rows are stalled), so it is never taken before
  // that row whatever the two readies do, and dec.valid stays a function of registers.
  assign dec_rows_sent = (dec_pend != '0);
  assign dec.valid = dec_head_valid && dec_rows_sent;
  assign dec_pop = dec.ready && dec_rows_sent;

  always_ff @(posedge clk) begin
    if (rst) dec_pend <= '0;
    else begin
      dec_pend <= dec_pend + DEC_CNT_W'(errata.valid && errata.ready && errata.last)
          - DEC_CNT_W'(dec.valid && dec.ready);
    end
  end

  assign {dec.ok, dec.reason, dec.n_err, dec.n_era, dec.ctx} = dec_rd_data;
endmodule
