// ers_cbuf_chk: checker bound into ers_cbuf.
// Protocol of the five interfaces (ers_chk_vr) and the registered readies against their rules.
// Buffer hazards: a fill write into the slot being released, or an errata write for a later
// codeword into the area being released, is behind the release's read row; no fill write
// enters a slot whose codeword has not started its release; every RAM read returns a word
// written in an earlier cycle for the codeword being released (a write generation is kept per
// word); neither RAM is read and written at one address in one cycle. Order: decisions, errata
// rows, records and output codewords are paired with the fill order by count; each record
// belongs to its codeword and carries its decision, or reason UNC_DISCARDED with no counts for
// a codeword discarded at its decision (ctx.discard, or its job slot failed in the handshake
// cycle); a codeword leaves as one empty beat exactly when it was discarded at its fill or
// decision or its job slot had failed at its release start. Latency: an owed decision releases
// the waiting first row into the output FIFO in its handshake cycle. The output FIFO is never
// written without room; the output stream is framed (sof first, eof last). Parity: a row
// written into the output FIFO with output (not an empty beat) read its codeword word, and its
// errata word when corrected; perr entry 0 (1) reports exactly the failed codeword (errata) words
// of such rows (errata: corrected rows only), in the next cycle, with the row's word address and
// the codeword's job slot.
module ers_cbuf_chk
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int N_SLOTS = 4,
    parameter int E_SLOTS = 2,
    parameter int ROWS = 64,
    parameter int SLOT_W = 2,
    parameter int AREA_W = 1,
    parameter int RAM_AW = 8,
    parameter int ERAM_AW = 7,
    parameter int LEAD_W = 5,
    localparam int OCC_W = $clog2(N_SLOTS + 2)
) (
    input logic                           clk,
    input logic                           rst,
    // in
    input logic                           in_valid,
    input logic                           in_ready,
    input logic        [ P*SYM_W+2*P-1:0] in_beat,
    input logic                           in_sof,
    input logic                           in_eof,
    input cw_ctx_t                        in_ctx,
    // errata
    input logic                           e_valid,
    input logic                           e_ready,
    input logic        [      BEAT_W-1:0] e_row,
    input logic        [     P*SYM_W-1:0] e_val,
    input logic                           e_last,
    input cw_ctx_t                        e_ctx,
    // dec
    input logic                           d_valid,
    input logic                           d_ready,
    input logic                           d_ok,
    input unc_reason_e                    d_reason,
    input logic        [       CNT_W-1:0] d_n_err,
    input logic        [       CNT_W-1:0] d_n_era,
    input cw_ctx_t                        d_ctx,
    // jobstat
    input logic        [      N_JOBS-1:0] failed,
    // out
    input logic                           o_valid,
    input logic                           o_ready,
    input logic        [ P*SYM_W+2*P-1:0] o_data,
    input logic        [           P-1:0] o_lane_vld,
    input logic                           o_sof,
    input logic                           o_eof,
    input cw_ctx_t                        o_ctx,
    // rec
    input logic                           r_valid,
    input logic                           r_ready,
    input status_rec_t                    r_rec,
    input cw_ctx_t                        r_ctx,
    // internals
    input logic                           cw_wr_en,
    input logic        [       OCC_W-1:0] fill_occ,
    input logic signed [      LEAD_W-1:0] err_lead,
    input logic        [      SLOT_W-1:0] fill_slot,
    input logic        [      BEAT_W-1:0] fill_row,
    input logic                           err_wr_en,
    input logic        [      AREA_W-1:0] err_area,
    input logic        [      BEAT_W-1:0] err_row,
    input logic                           rel_start,
    input logic                           rel_done,
    input logic                           rel_active,
    input logic        [      SLOT_W-1:0] rel_slot,
    input logic        [      AREA_W-1:0] rel_area,
    input logic        [      BEAT_W-1:0] rel_row,
    input logic                           filled,
    input logic                           dec_owed,
    input cw_ctx_t                        slot_ctx,
    input logic                           cor_valid,
    input logic                           cor_fire,
    input logic                           out_fifo_wr_ready,
    input logic                           rec_wr,
    input status_rec_t                    rec_data,
    input cw_ctx_t                        rec_ctx,
    // RAM ports
    input logic                           cw_rd_en,
    input logic        [      RAM_AW-1:0] cw_rd_addr,
    input logic        [      RAM_AW-1:0] cw_wr_addr,
    input logic                           err_rd_en,
    input logic        [     ERAM_AW-1:0] err_rd_addr,
    input logic        [     ERAM_AW-1:0] err_wr_addr,
    // parity: the issue, the correction stage's effective decision and context, the RAMs' checks
    input logic                           issue,
    input logic                           cor_eff_ok,
    input cw_ctx_t                        cor_eff_ctx,
    input logic                           cw_rd_perr,
    input logic                           err_rd_perr,
    input logic        [             1:0] perr_valid,
    input logic        [2*PAR_ADDR_W-1:0] perr_addr,
    input logic        [             1:0] perr_job,
    input logic        [     2*JOB_W-1:0] perr_slot
);
  // Codeword counts (mod 2^CNT_B) and the per-codeword rings of the order checks.
  localparam int CNT_B = 5;
  localparam int RING = 2 ** CNT_B;
  localparam int GEN_B = 4;

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  ers_chk_vr #(
      .W   ($bits(in_beat) + $bits(cw_ctx_t) + 2),
      .NAME("ers_cbuf.in")
  ) u_vr_in (
      .clk    (clk),
      .rst    (rst),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_beat, in_ctx, in_sof, in_eof})
  );
  ers_chk_vr #(
      .W   (BEAT_W + $bits(e_val) + 1 + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.errata")
  ) u_vr_err (
      .clk    (clk),
      .rst    (rst),
      .valid  (e_valid),
      .ready  (e_ready),
      .payload({e_row, e_val, e_last, e_ctx})
  );
  ers_chk_vr #(
      .W   (1 + $bits(unc_reason_e) + 2 * CNT_W + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.dec")
  ) u_vr_dec (
      .clk    (clk),
      .rst    (rst),
      .valid  (d_valid),
      .ready  (d_ready),
      .payload({d_ok, d_reason, d_n_err, d_n_era, d_ctx})
  );
  ers_chk_vr #(
      .W   ($bits(o_data) + 2 + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.out")
  ) u_vr_out (
      .clk    (clk),
      .rst    (rst),
      .valid  (o_valid),
      .ready  (o_ready),
      .payload({o_data, o_sof, o_eof, o_ctx})
  );
  ers_chk_vr #(
      .W   ($bits(status_rec_t) + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.rec")
  ) u_vr_rec (
      .clk    (clk),
      .rst    (rst),
      .valid  (r_valid),
      .ready  (r_ready),
      .payload({r_rec, r_ctx})
  );

  logic fill_hs;
  logic e_hs;
  logic d_hs;
  logic o_hs;

  assign fill_hs = in_valid && in_ready;
  assign e_hs = e_valid && e_ready;
  assign d_hs = d_valid && d_ready;
  assign o_hs = o_valid && o_ready;

  // ---------------------------------------------------------------- codeword counts
  // fills (eof beats), errata codewords (last rows), decisions, release starts, releases done,
  // records written, output codewords (sof beats); codeword number c of each is the same
  // codeword, as everything keeps the fill order.
  logic [CNT_B-1:0] n_fill;
  logic [CNT_B-1:0] n_err;
  logic [CNT_B-1:0] n_dec;
  logic [CNT_B-1:0] n_start;
  logic [CNT_B-1:0] n_done;
  logic [CNT_B-1:0] n_rec;
  logic [CNT_B-1:0] n_out;

  always_ff @(posedge clk) begin
    if (rst) begin
      n_fill  <= '0;
      n_err   <= '0;
      n_dec   <= '0;
      n_start <= '0;
      n_done  <= '0;
      n_rec   <= '0;
      n_out   <= '0;
    end else begin
      if (fill_hs && in_eof) n_fill <= n_fill + CNT_B'(1);
      if (e_hs && e_last) n_err <= n_err + CNT_B'(1);
      if (d_hs) n_dec <= n_dec + CNT_B'(1);
      if (rel_start) n_start <= n_start + CNT_B'(1);
      if (rel_done) n_done <= n_done + CNT_B'(1);
      if (rec_wr) n_rec <= n_rec + CNT_B'(1);
      if (o_hs && o_sof) n_out <= n_out + CNT_B'(1);
    end
  end

  // Rings: the fill context (from the eof beat: discard may rise within a codeword), the
  // decision with its discard flag, the failed flag of the job slot at the release start.
  cw_ctx_t     [RING-1:0]            fill_ctx_r;
  logic        [RING-1:0]            dec_ok_r;
  unc_reason_e [RING-1:0]            dec_reason_r;
  logic        [RING-1:0][CNT_W-1:0] dec_n_err_r;
  logic        [RING-1:0][CNT_W-1:0] dec_n_era_r;
  logic        [RING-1:0]            dec_disc_r;
  cw_ctx_t     [RING-1:0]            dec_ctx_r;
  logic        [RING-1:0]            start_failed_r;
  logic                              d_disc;

  assign d_disc = d_ctx.discard || failed[d_ctx.slot];

  always_ff @(posedge clk) begin
    if (fill_hs && in_eof) fill_ctx_r[n_fill] <= in_ctx;
    if (d_hs) begin
      dec_ok_r[n_dec]     <= d_ok;
      dec_reason_r[n_dec] <= d_reason;
      dec_n_err_r[n_dec]  <= d_n_err;
      dec_n_era_r[n_dec]  <= d_n_era;
      dec_disc_r[n_dec]   <= d_disc;
      dec_ctx_r[n_dec]    <= d_ctx;
    end
    if (rel_start) start_failed_r[n_start] <= failed[slot_ctx.slot];
  end

  function automatic logic same_cw(input cw_ctx_t a, input cw_ctx_t b);
    return (a.slot == b.slot) && (a.cw_idx == b.cw_idx) && (a.prof == b.prof);
  endfunction

  // Each count stays within the ring of the one it is paired with.
  logic [CNT_B-1:0] fill_ahead_rec;
  logic [CNT_B-1:0] dec_ahead_start;
  logic [CNT_B-1:0] start_ahead_dec;
  logic [CNT_B-1:0] err_ahead_done;

  assign fill_ahead_rec  = n_fill - n_rec;
  assign dec_ahead_start = n_dec - n_start;
  assign start_ahead_dec = n_start - n_dec;
  assign err_ahead_done  = n_err - n_done;

  a_ring_depth :
  assert property (@(posedge clk) disable iff (chk_off) fill_ahead_rec <= CNT_B'(N_SLOTS + 1))
  else $error("ers_cbuf: %0d codewords filled ahead of their records", fill_ahead_rec);

  // The decision store holds one decision per slot: decision c is taken only once codeword
  // c - N_SLOTS has started its release; a release starts at most one decision ahead (owed).
  a_dec_ready_rule :
  assert property (@(posedge clk) disable iff (chk_off) d_ready == ($signed(
      dec_ahead_start
  ) < $signed(
      CNT_B'(N_SLOTS)
  )))
  else $error("ers_cbuf: dec.ready differs from the decision store rule");

  a_dec_owed_one :
  assert property (@(posedge clk) disable iff (chk_off) $signed(
      start_ahead_dec
  ) <= $signed(
      CNT_B'(1)
  ))
  else $error("ers_cbuf: a release started more than one decision ahead");

  // A decision or errata row may come before its codeword's last fill beat (the eager fork lets
  // the syndrome branch run a beat ahead): compared once the fill context is there.
  a_dec_order :
  assert property (@(posedge clk) disable iff (chk_off) d_hs && ($signed(
      n_fill - n_dec
  ) > 0) |-> same_cw(
      d_ctx, fill_ctx_r[n_dec]
  ))
  else $error("ers_cbuf: decision of codeword %0d out of fill order", d_ctx.cw_idx);

  a_errata_order :
  assert property (@(posedge clk) disable iff (chk_off) e_hs && ($signed(
      n_fill - n_err
  ) > 0) |-> same_cw(
      e_ctx, fill_ctx_r[n_err]
  ))
  else $error("ers_cbuf: errata row of codeword %0d out of fill order", e_ctx.cw_idx);

  // ---------------------------------------------------------------- records
  status_rec_t exp_rec;

  always_comb begin
    exp_rec = '0;
    exp_rec.cw_idx = fill_ctx_r[n_rec].cw_idx;
    exp_rec.uncorrectable = dec_disc_r[n_rec] || fill_ctx_r[n_rec].discard || !dec_ok_r[n_rec];
    exp_rec.reason        = (dec_disc_r[n_rec] || fill_ctx_r[n_rec].discard) ? UNC_DISCARDED :
        dec_reason_r[n_rec];
    exp_rec.n_errors      = (dec_disc_r[n_rec] || fill_ctx_r[n_rec].discard) ? '0 :
        8'(dec_n_err_r[n_rec]);
    exp_rec.n_erasures    = (dec_disc_r[n_rec] || fill_ctx_r[n_rec].discard) ? '0 :
        8'(dec_n_era_r[n_rec]);
  end

  // A record is written at its release start (decision taken before or in that cycle) or when
  // its owed decision is taken: both after the fill; the decision ring entry is written at the
  // end of the handshake cycle, so a decision taken in the record's cycle is compared directly.
  a_rec_codeword :
  assert property (@(posedge clk) disable iff (chk_off) rec_wr |-> same_cw(
      rec_ctx, fill_ctx_r[n_rec]
  ) && (n_fill != n_rec))
  else $error("ers_cbuf: record of codeword %0d out of order", rec_ctx.cw_idx);

  a_rec_fields :
  assert property (@(posedge clk) disable iff (chk_off)
      rec_wr && (n_dec != n_rec) |-> rec_data == exp_rec)
  else $error("ers_cbuf: record of codeword %0d differs from its decision", rec_ctx.cw_idx);

  // The gatherer and the queue manager see a discarded codeword's record by its ctx.discard too.
  a_rec_discard_ctx :
  assert property (@(posedge clk) disable iff (chk_off)
      rec_wr |-> rec_ctx.discard == (rec_data.reason == UNC_DISCARDED))
  else $error("ers_cbuf: record of codeword %0d: ctx.discard and reason disagree", rec_ctx.cw_idx);

  a_rec_decision_now :
  assert property (@(posedge clk) disable iff (chk_off)
      rec_wr && (n_dec == n_rec) |-> d_hs && (rec_data.reason ==
      ((d_disc || fill_ctx_r[n_rec].discard) ? UNC_DISCARDED : d_reason)) &&
      (rec_data.uncorrectable == (d_disc || fill_ctx_r[n_rec].discard || !d_ok)))
  else $error("ers_cbuf: record of codeword %0d written before its decision", rec_ctx.cw_idx);

  // ---------------------------------------------------------------- output codewords
  logic exp_empty;

  assign exp_empty = fill_ctx_r[n_out].discard || dec_disc_r[n_out] || start_failed_r[n_out];

  a_out_codeword :
  assert property (@(posedge clk) disable iff (chk_off)
      o_valid && o_sof |-> (n_dec != n_out) && (n_start != n_out) &&
      same_cw(
      o_ctx, fill_ctx_r[n_out]
  ) && (o_ctx.last_cw == fill_ctx_r[n_out].last_cw))
  else $error("ers_cbuf: output codeword %0d out of order or before its decision", o_ctx.cw_idx);

  a_out_empty :
  assert property (@(posedge clk) disable iff (chk_off)
      o_valid && o_sof |-> exp_empty == (o_eof && o_ctx.discard && (o_lane_vld == '0)))
  else
    $error(
        "ers_cbuf: codeword %0d released %s",
        o_ctx.cw_idx,
        exp_empty ? "with output, expected one empty beat" : "without output"
    );

  a_out_discard :
  assert property (@(posedge clk) disable iff (chk_off)
      o_valid && o_ctx.discard |-> o_sof && o_eof && (o_lane_vld == '0))
  else $error("ers_cbuf: discarded codeword not released as one empty beat");

  // Output framing: inside a codeword until its eof.
  logic in_cw;

  always_ff @(posedge clk) begin
    if (rst) in_cw <= 1'b0;
    else if (o_hs) in_cw <= !o_eof;
  end

  a_out_framing :
  assert property (@(posedge clk) disable iff (chk_off) o_valid |-> (o_sof == !in_cw))
  else $error("ers_cbuf: output beat breaks the sof/eof framing");

  a_out_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) cor_valid |-> out_fifo_wr_ready)
  else $error("ers_cbuf: output row written without FIFO room");

  // An owed decision finds its first row waiting and releases it in its handshake cycle.
  a_owed_release :
  assert property (@(posedge clk) disable iff (chk_off) d_hs && dec_owed |-> cor_valid && cor_fire)
  else $error("ers_cbuf: owed decision taken without releasing its first row");

  // ---------------------------------------------------------------- registered readies
  logic [OCC_W-1:0] slots_held;

  assign slots_held = fill_occ + OCC_W'(rel_active);

  a_in_ready_rule :
  assert property (@(posedge clk) disable iff (chk_off)
      in_ready == ((slots_held < OCC_W'(N_SLOTS)) ||
                   ((slots_held == OCC_W'(N_SLOTS)) && rel_active && (rel_row > fill_row))))
  else $error("ers_cbuf: in.ready differs from the slot occupancy rule");

  a_e_ready_rule :
  assert property (@(posedge clk) disable iff (chk_off)
      e_ready == ((err_lead < LEAD_W'(E_SLOTS)) ||
                  ((err_lead == LEAD_W'(E_SLOTS)) && rel_active && (rel_row > err_row))))
  else $error("ers_cbuf: errata.ready differs from the area occupancy rule");

  // The errata lead is the count difference of complete errata codewords and releases done.
  a_lead_count :
  assert property (@(posedge clk) disable iff (chk_off) CNT_B'(err_lead) == err_ahead_done)
  else $error("ers_cbuf: errata lead %0d differs from the counts", err_lead);

  a_lead_range :
  assert property (@(posedge clk) disable iff (chk_off)
      (err_lead >= -LEAD_W'(N_SLOTS)) && (err_lead <= LEAD_W'(E_SLOTS + 1)))
  else $error("ers_cbuf: errata lead %0d out of its range", err_lead);

  // ---------------------------------------------------------------- buffer hazards
  a_fill_behind_read :
  assert property (@(posedge clk) disable iff (chk_off)
      cw_wr_en && rel_active && (fill_slot == rel_slot) |-> fill_row < rel_row)
  else
    $error("ers_cbuf: fill write of row %0d not behind the release (row %0d)", fill_row, rel_row);

  // Slots holding a complete codeword whose release has not started.
  logic [N_SLOTS-1:0] slot_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_held <= '0;
    end else begin
      if (cw_wr_en && in_eof) slot_held[fill_slot] <= 1'b1;
      if (rel_start) slot_held[rel_slot] <= 1'b0;
    end
  end

  a_fill_free_slot :
  assert property (@(posedge clk) disable iff (chk_off) cw_wr_en |-> !slot_held[fill_slot])
  else $error("ers_cbuf: fill write into slot %0d before its codeword's release", fill_slot);

  a_fill_in_slot :
  assert property (@(posedge clk) disable iff (chk_off) cw_wr_en |-> fill_row < BEAT_W'(ROWS))
  else $error("ers_cbuf: codeword longer than a slot");

  a_fill_sof_row0 :
  assert property (@(posedge clk) disable iff (chk_off) cw_wr_en |-> (in_sof == (fill_row == '0)))
  else $error("ers_cbuf: sof does not mark row 0 of the fill");

  a_errata_row :
  assert property (@(posedge clk) disable iff (chk_off) e_hs |-> e_row == err_row)
  else $error("ers_cbuf: errata row %0d, expected %0d", e_row, err_row);

  // A later codeword's errata rows go into the area being released only behind its read row.
  a_errata_behind_read :
  assert property (@(posedge clk) disable iff (chk_off)
      err_wr_en && rel_active && (err_area == rel_area) && ($signed(
      err_ahead_done
  ) > 0) |-> err_row < rel_row)
  else
    $error("ers_cbuf: errata write of row %0d not behind the release (row %0d)", err_row, rel_row);

  a_release_start :
  assert property (@(posedge clk) disable iff (chk_off) rel_start |-> filled && !rel_active)
  else $error("ers_cbuf: release started without its data");

  // Write generations: the codeword number of the last write of each word; a read must find
  // the codeword being released, written in an earlier cycle.
  logic [(2**RAM_AW)-1:0][GEN_B-1:0] cw_gen;
  logic [(2**RAM_AW)-1:0] cw_written;
  logic [(2**ERAM_AW)-1:0][GEN_B-1:0] err_gen;
  logic [(2**ERAM_AW)-1:0] err_written;

  always_ff @(posedge clk) begin
    if (rst) begin
      cw_written  <= '0;
      err_written <= '0;
    end else begin
      if (cw_wr_en) cw_written[cw_wr_addr] <= 1'b1;
      if (err_wr_en) err_written[err_wr_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cw_wr_en) cw_gen[cw_wr_addr] <= GEN_B'(n_fill);
    if (err_wr_en) err_gen[err_wr_addr] <= GEN_B'(n_err);
  end

  a_cw_read_gen :
  assert property (@(posedge clk) disable iff (chk_off)
      cw_rd_en |-> cw_written[cw_rd_addr] && (cw_gen[cw_rd_addr] == GEN_B'(n_done)))
  else $error("ers_cbuf: codeword RAM read of row %0d not of the codeword released", cw_rd_addr);

  a_err_read_gen :
  assert property (@(posedge clk) disable iff (chk_off)
      err_rd_en |-> err_written[err_rd_addr] && (err_gen[err_rd_addr] == GEN_B'(n_done)))
  else $error("ers_cbuf: errata RAM read of row %0d not of the codeword released", err_rd_addr);

  // A read of the word written in the same cycle would return the old word: never wanted.
  a_cw_ram_collision :
  assert property (@(posedge clk) disable iff (chk_off)
      cw_rd_en && cw_wr_en |-> cw_rd_addr != cw_wr_addr)
  else $error("ers_cbuf: codeword RAM read and write of one row in one cycle");

  a_err_ram_collision :
  assert property (@(posedge clk) disable iff (chk_off)
      err_rd_en && err_wr_en |-> err_rd_addr != err_wr_addr)
  else $error("ers_cbuf: errata RAM read and write of one row in one cycle");

  // ---------------------------------------------------------------- parity reports
  logic pc_rd_q;  // the row in the correction stage read its codeword word
  logic pc_erd_q;  // and its errata word
  logic [RAM_AW-1:0] pc_addr_q;
  logic [ERAM_AW-1:0] pc_eaddr_q;
  logic pc_out;  // a row with output is written into the output FIFO
  logic [1:0] pc_exp;
  logic [1:0] pc_exp_q;
  logic [1:0][PAR_ADDR_W-1:0] pc_addr_exp_q;
  logic [JOB_W-1:0] pc_slot_q;

  assign pc_out = cor_fire && !cor_eff_ctx.discard;
  assign pc_exp = {pc_out && cor_eff_ok && err_rd_perr, pc_out && cw_rd_perr};

  always_ff @(posedge clk) begin
    if (issue) begin
      pc_rd_q    <= cw_rd_en;
      pc_erd_q   <= err_rd_en;
      pc_addr_q  <= cw_rd_addr;
      pc_eaddr_q <= err_rd_addr;
    end
    if (rst) pc_exp_q <= '0;
    else pc_exp_q <= pc_exp;
    pc_addr_exp_q <= {PAR_ADDR_W'(pc_eaddr_q), PAR_ADDR_W'(pc_addr_q)};
    pc_slot_q <= cor_eff_ctx.slot;
  end

  a_out_row_read :
  assert property (@(posedge clk) disable iff (chk_off)
      pc_out |-> pc_rd_q && (!cor_eff_ok || pc_erd_q))
  else $error("ers_cbuf: a row with output without its RAM words read");

  a_perr_report :
  assert property (@(posedge clk) disable iff (chk_off) perr_valid == pc_exp_q)
  else $error("ers_cbuf: parity reports %b, expected %b", perr_valid, pc_exp_q);

  for (genvar r = 0; r < 2; r++) begin : g_perr
    a_perr_fields :
    assert property (@(posedge clk) disable iff (chk_off) perr_valid[r] |->
        perr_job[r] && perr_addr[r*PAR_ADDR_W+:PAR_ADDR_W] == pc_addr_exp_q[r]
        && perr_slot[r*JOB_W+:JOB_W] == pc_slot_q)
    else
      $error(
          "ers_cbuf: parity report %0d of word %0d slot %0d, expected %0d slot %0d",
          r,
          perr_addr[r*PAR_ADDR_W+:PAR_ADDR_W],
          perr_slot[r*JOB_W+:JOB_W],
          pc_addr_exp_q[r],
          pc_slot_q
      );
  end

  // The data and ready fields not compared above.
  logic unused_chk;
  assign unused_chk = ^{r_valid, r_ready, r_rec, r_ctx, dec_ctx_r, slot_ctx};
endmodule
