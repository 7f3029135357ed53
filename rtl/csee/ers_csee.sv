// ers_csee: P-parallel Chien search and errata evaluator (peCSEE) with Forney magnitudes, and the
// decision scan. Takes the error locator sigma, the erasure locator gamma and the high-order
// errata evaluator omega of one codeword. The value scan runs positions n+z-1 down to 0, P a row
// (lane l of row b is position n+z-1-b*P-l), and emits one errata row per row (the errata value
// where sigma(X^-1) = 0 or gamma(X^-1) = 0, else 0). The decision scan evaluates sigma alone at 2P
// positions a cycle and gives the decision: ok when there is no erasure overflow, no degree
// failure and the roots of sigma in the valid positions (pad lanes excluded) that are not
// erasures (flags of the decode stream, punctured positions included) number sig_deg.
// Pipeline: start values (loc handshake) -> shadow set or straight into the row registers of
// both scans -> value scan stage 1 lane sums -> stage 2 flags, psi_odd, F*omega -> stage 3 inverse
// ROM and errata values into the errata FIFO; decision scan stage 1 sigma -> stage 2 count and
// decision into the decision FIFO. The shadow set is freed once both scans have taken it. A
// skip token (rebuilt codeword) only pops its flag entries in the decision scan: no output.
// Latency (both scans free): loc handshake in cycle c, row b issued at c+1+b, errata row b valid
// at c+4+b; pair row m issued at c+1+m, decision valid at c+2+ceil(B/2), independently of the
// errata rows. RS(255,239): result 22, rows 23..38, last errata row 41; decision 32.
// Parity: a flag entry failing its check discards its codeword at the decision and is reported
// on perr (entry 0) in the cycle after stage 2. Handshakes: in.ready = shadow set free (a
// register); errata and dec are valid/ready from FIFOs (credits from registers: the stages never
// stall); era_flags.ready is the erasure-flag FIFO's room (a register).
module ers_csee
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8,
    parameter int N_SLOTS = 4
) (
    input logic              clk,
    input logic              rst,
    input ers_pkg::par_inj_t par_inj,    // parity injection (monitor)
          ers_perr_if.src    perr,       // 0 erasure-flag FIFO
          ers_loc_if.dst     in,         // locators, evaluator and flags of one codeword
          ers_sym_if.dst     era_flags,  // decode stream: erasure flags of every beat
          ers_prof_if.user   prof,       // profile constants
          ers_errata_if.src  errata,     // errata rows
          ers_dec_if.src     dec         // codeword decisions
);
  localparam int N_SIG = T_MAX + 1;
  localparam int N_GAM = 2 * T_MAX + 1;
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  // Rows issued and not yet popped: stage 1, stage 2 and the FIFO; a row issued in cycle t is
  // popped at the earliest at the end of t+3, so 4 entries sustain one row per cycle.
  localparam int ERR_DEPTH = 4;
  // A decision holds its credit from the issue of its last pair row (t) until its pop, at the
  // earliest at the end of t+2: 3 entries sustain one codeword per cycle (B = 1 or 2).
  localparam int DEC_DEPTH = 3;
  localparam int ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam int DEC_CNT_W = $clog2(DEC_DEPTH + 1);
  localparam int PAD_W = 5;  // width of prof.pad
  localparam int ERR_W = BEAT_W + P * SYM_W + 1 + $bits(cw_ctx_t);
  localparam int DEC_W = 1 + $bits(unc_reason_e) + 2 * CNT_W + $bits(cw_ctx_t);
  // Erasure-flag FIFO: every codeword that holds a buffer slot, each of the longest codeword's
  // rows, two rows an entry, so that the flags never throttle the decode stream.
  localparam int MAX_ROWS = (GF10_ORDER + P - 1) / P;
  localparam int EF_DEPTH = N_SLOTS * ((MAX_ROWS + 1) / 2);
  localparam int EF_CNT_W = $clog2(EF_DEPTH + 1);
  localparam int EF_AW = $clog2(EF_DEPTH);

  if (P < 1 || P > 2 ** PAD_W) begin : g_bad_param0
    $fatal(1, "ers_csee: P must be in 1..32");
  end
  if (T_MAX < 1 || 2 * T_MAX >= 2 ** CNT_W) begin : g_bad_param1
    $fatal(1, "ers_csee: 2*T_MAX must fit the count width");
  end
  if (N_PROFILES < 1 || N_PROFILES > 2 ** PROF_W) begin : g_bad_param2
    $fatal(1, "ers_csee: N_PROFILES must be in 1..8");
  end
  if (N_SLOTS < 1 || N_SLOTS > 8) begin : g_bad_param3
    $fatal(1, "ers_csee: N_SLOTS must be in 1..8");
  end
  if (EF_AW > PAR_ADDR_W) begin : g_bad_param4
    $fatal(1, "ers_csee: flag FIFO word addresses exceed the parity report's address width");
  end

  typedef struct packed {
    logic [CNT_W-1:0] deg;
    logic [CNT_W-1:0] era;
    logic             fail;
    logic             ovf;
    logic             skip;
    cw_ctx_t          ctx;
  } cw_meta_t;

  typedef struct packed {
    logic [BEAT_W-1:0] row;
    logic              last;
    field_e            fld;
    cw_ctx_t           ctx;
  } row_meta_t;

  // ---------------------------------------------------------------- shadow set (next codeword)
  // Held until both scans have taken it: sh_v_taken / sh_d_taken mark the value and decision
  // scan that already have.
  logic                sh_valid;
  logic                sh_v_taken;
  logic                sh_d_taken;
  cw_meta_t            sh_meta;
  logic                load;
  logic                load_shadow;
  logic     [PI_W-1:0] in_pidx;
  logic     [PI_W-1:0] sh_pidx;
  logic     [PI_W-1:0] nx_pidx;
  cw_meta_t            in_meta;
  cw_meta_t            nx_meta;
  logic                sh_done;

  assign in_pidx = in.ctx.prof[PI_W-1:0];
  assign sh_pidx = sh_meta.ctx.prof[PI_W-1:0];
  assign in.ready = !sh_valid;
  assign load = in.valid && !sh_valid;

  // ---------------------------------------------------------------- value scan (row register)
  logic                 sc_valid;
  logic    [BEAT_W-1:0] sc_row;
  logic    [BEAT_W-1:0] sc_last_row;
  field_e               sc_fld;
  logic    [ PAD_W-1:0] sc_pad;
  cw_ctx_t              sc_ctx;
  logic    [  PI_W-1:0] sc_pidx;
  logic                 sc_last;
  logic                 v_free;
  logic                 v_direct;
  logic                 v_start;
  logic                 issue;
  logic                 row_credit;
  sym_t    [ N_SIG-1:0] sig;
  sym_t    [ N_GAM-1:0] gam;
  sym_t    [ N_GAM-2:0] om;
  sym_t    [ N_SIG-1:0] start_sig;
  sym_t    [ N_SIG-1:0] sh_sig;
  logic    [     P-1:0] issue_pad;

  assign sc_pidx = sc_ctx.prof[PI_W-1:0];
  assign sc_last = (sc_row == sc_last_row);

  // ---------------------------------------------------------------- decision scan
  logic                        d_free;
  logic                        d_direct;
  logic                        d_start;
  logic                        flg_avail;
  logic                        flg_pop;
  logic        [      2*P-1:0] flg_era;
  logic                        flg_last;
  logic        [ EF_CNT_W-1:0] flg_count;
  logic                        flg_perr;
  logic        [    EF_AW-1:0] flg_addr;
  logic                        flg_use;
  logic        [    JOB_W-1:0] flg_slot;

  // ---------------------------------------------------------------- stages 1 and 2
  logic                        s1_valid;
  row_meta_t                   s1;
  logic                        s2_valid;
  row_meta_t                   s2;
  sym_t        [        P-1:0] s3_val;

  // ---------------------------------------------------------------- output FIFOs
  logic        [ERR_CNT_W-1:0] err_count;
  logic        [DEC_CNT_W-1:0] dec_count;
  logic        [    ERR_W-1:0] err_wr_data;
  logic        [    ERR_W-1:0] err_rd_data;
  logic        [    DEC_W-1:0] dec_wr_data;
  logic        [    DEC_W-1:0] dec_rd_data;
  logic                        dec_wr;
  logic                        dec_wr_ok;
  unc_reason_e                 dec_wr_reason;
  logic        [    CNT_W-1:0] dec_wr_n_err;
  logic        [    CNT_W-1:0] dec_wr_n_era;
  cw_ctx_t                     dec_wr_ctx;
  logic                        err_wr_ready;
  logic                        dec_wr_ready;
  logic                        unused_wr_ready;

  // ---------------------------------------------------------------- issue control
  // Credits from registers only: rows in stage 1, stage 2 and the errata FIFO.
  always_comb begin : p_credit
    row_credit = (ERR_CNT_W'(s1_valid) + ERR_CNT_W'(s2_valid) + err_count) < ERR_CNT_W'(ERR_DEPTH);
  end

  assign issue = sc_valid && row_credit;
  // Each scan takes the next codeword when it is idle or issues its last row: from the shadow
  // set when that holds one it has not taken yet, else straight from the input. The input is
  // taken only while the shadow set is free, so a scan never has two sources in one cycle; a
  // scan that has taken the shadow set waits until the other one has too. A skip token counts
  // as taken by the value scan from the start, so it holds the shadow set only while the
  // decision scan is busy and never delays the value scan's next codeword.
  assign v_free = !sc_valid || (issue && sc_last);
  assign v_start = sh_valid && !sh_v_taken && v_free;
  assign d_start = sh_valid && !sh_d_taken && d_free;
  assign v_direct = load && v_free && !in.skip;
  assign d_direct = load && d_free;
  assign load_shadow = load && !((v_free || in.skip) && d_free);
  assign sh_done = (sh_v_taken || v_start) && (sh_d_taken || d_start);
  assign nx_pidx = sh_valid ? sh_pidx : in_pidx;
  assign nx_meta = sh_valid ? sh_meta : in_meta;

  always_comb begin : p_issue_pad
    for (int l = 0; l < P; l++) issue_pad[l] = (sc_row == '0) && (PAD_W'(l) < sc_pad);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sh_valid   <= 1'b0;
      sh_v_taken <= 1'b0;
      sh_d_taken <= 1'b0;
      sc_valid   <= 1'b0;
      sc_row     <= '0;
    end else begin
      if (load_shadow) begin
        sh_valid   <= 1'b1;
        sh_v_taken <= v_direct || in.skip;
        sh_d_taken <= d_direct;
      end else if (sh_valid) begin
        if (sh_done) sh_valid <= 1'b0;
        if (v_start) sh_v_taken <= 1'b1;
        if (d_start) sh_d_taken <= 1'b1;
      end
      if (v_start || v_direct) sc_valid <= 1'b1;
      else if (issue && sc_last) sc_valid <= 1'b0;
      if (v_start || v_direct) sc_row <= '0;
      else if (issue) sc_row <= sc_row + BEAT_W'(1);
    end
  end

  assign in_meta.deg  = in.sig_deg;
  assign in_meta.era  = in.n_era;
  assign in_meta.fail = in.fail;
  assign in_meta.ovf  = in.overflow;
  assign in_meta.skip = in.skip;
  assign in_meta.ctx  = in.ctx;

  // Codeword context of the shadow set and the value scan; profile values looked up when
  // entering a scan.
  always_ff @(posedge clk) begin
    if (load_shadow) sh_meta <= in_meta;
    if (v_start || v_direct) begin
      sc_ctx      <= nx_meta.ctx;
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
      .direct    (v_direct),
      .load_fld  (prof.cfg[in_pidx].field),
      .load_nk   (prof.nk[in_pidx]),
      .load_sigma(in.sigma),
      .load_gamma(in.gamma),
      .load_omega(in.omega),
      .load_off  (prof.chien_off[in_pidx]),
      .start     (v_start),
      .step      (issue && !sc_last),
      .scan_fld  (sc_fld),
      .sig       (sig),
      .gam       (gam),
      .om        (om),
      .start_sig (start_sig),
      .sh_sig    (sh_sig)
  );

  // ---------------------------------------------------------------- value scan lanes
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
      s1.row  <= sc_row;
      s1.last <= sc_last;
      s1.fld  <= sc_fld;
      s1.ctx  <= sc_ctx;
    end
    if (s1_valid) s2 <= s1;
  end

  // ---------------------------------------------------------------- decision scan
  ers_csee_efifo #(
      .P    (P),
      .DEPTH(EF_DEPTH)
  ) u_efifo (
      .clk     (clk),
      .rst     (rst),
      .par_inj (par_inj),
      .wr_valid(era_flags.valid),
      .wr_ready(era_flags.ready),
      .wr_era  (era_flags.era),
      .wr_eof  (era_flags.eof),
      .rd_avail(flg_avail),
      .rd_pop  (flg_pop),
      .rd_era  (flg_era),
      .rd_last (flg_last),
      .rd_perr (flg_perr),
      .rd_addr (flg_addr),
      .count   (flg_count)
  );

  ers_csee_dscan #(
      .P        (P),
      .T_MAX    (T_MAX),
      .DEC_DEPTH(DEC_DEPTH)
  ) u_dscan (
      .clk       (clk),
      .rst       (rst),
      .direct    (d_direct),
      .start     (d_start),
      .start_sig (start_sig),
      .sh_sig    (sh_sig),
      .nx_fld    (prof.cfg[nx_pidx].field),
      .nx_pad    (prof.pad[nx_pidx]),
      .nx_beats  (prof.beats[nx_pidx]),
      .nx_deg    (nx_meta.deg),
      .nx_era    (nx_meta.era),
      .nx_fail   (nx_meta.fail),
      .nx_ovf    (nx_meta.ovf),
      .nx_skip   (nx_meta.skip),
      .nx_ctx    (nx_meta.ctx),
      .free      (d_free),
      .flg_avail (flg_avail),
      .flg_pop   (flg_pop),
      .flg_era   (flg_era),
      .flg_perr  (flg_perr),
      .flg_use   (flg_use),
      .flg_slot  (flg_slot),
      .dec_count (dec_count),
      .dec_wr    (dec_wr),
      .dec_ok    (dec_wr_ok),
      .dec_reason(dec_wr_reason),
      .dec_n_err (dec_wr_n_err),
      .dec_n_era (dec_wr_n_era),
      .dec_ctx   (dec_wr_ctx)
  );

  // ---------------------------------------------------------------- output FIFOs
  assign err_wr_data = {s2.row, s3_val, s2.last, s2.ctx};
  assign dec_wr_data = {dec_wr_ok, dec_wr_reason, dec_wr_n_err, dec_wr_n_era, dec_wr_ctx};
  // The credits guarantee room for every write: wr_ready is high whenever a FIFO is written (the
  // bound checker asserts it), so the write side needs no ready. The flag FIFO's last-row flag
  // and count are read by the bound checker only.
  assign unused_wr_ready = ^{err_wr_ready, dec_wr_ready, flg_last, flg_count};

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

  // A decision is offered as soon as it is formed, whatever the errata rows do; the decision and
  // errata FIFOs are independent, each in codeword order.
  ers_fifo #(
      .W    (DEC_W),
      .DEPTH(DEC_DEPTH)
  ) u_dec_fifo (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(dec_wr),
      .wr_ready(dec_wr_ready),
      .wr_data (dec_wr_data),
      .rd_valid(dec.valid),
      .rd_ready(dec.ready),
      .rd_data (dec_rd_data),
      .count   (dec_count)
  );

  assign {errata.row, errata.val, errata.last, errata.ctx} = err_rd_data;
  assign {dec.ok, dec.reason, dec.n_err, dec.n_era, dec.ctx} = dec_rd_data;
  assign dec.rbd = 1'b0;
  assign dec.unchecked = 1'b0;

  // ---------------------------------------------------------------- parity error reports
  // Entry 0, erasure-flag FIFO: each failed entry that the decision scan uses, in the cycle
  // after it is read (stage 2), with its word address and its codeword's job slot (the job to
  // fail; its decision carries ctx.discard).
  always_ff @(posedge clk) begin
    if (rst) perr.valid <= '0;
    else perr.valid <= flg_use && flg_perr;
  end

  always_ff @(posedge clk) begin
    if (flg_use) begin
      perr.addr <= PAR_ADDR_W'(flg_addr);
      perr.slot <= flg_slot;
    end
  end

  assign perr.job = '1;
endmodule
