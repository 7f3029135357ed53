// ers_cbuf_chk: checker bound into ers_cbuf.
// Protocol of the five interfaces (ers_chk_vr) and the registered readies against their rules.
// Slot addressing: each errata row and decision is paired with its codeword by slot and identity
// (job slot, index) among the codewords filled or being filled; its ctx.buf_slot is the slot the
// fill gave the codeword (in.ctx.buf_slot, set by the packer, equals the fill slot at each
// first beat). Rows of a codeword ascend, one decision each. Ordering: an errata row
// written into the area of a slot whose release is on an earlier codeword lies behind the read
// row; no decision is stored into an occupied entry. Hazards: no fill write enters a slot before
// its codeword's release, fill writes stay behind the read row; every RAM read returns a word
// written in an earlier cycle for the codeword being released (write generation per word); an
// errata row is read exactly when the released codeword's source sent it (and errata are
// needed), and issued only once sent or the errata are complete; no read and write of one
// address in one cycle. Records, in fill order, carry their decision (rebuild flags included) or
// UNC_DISCARDED with no counts; one empty beat exactly for a codeword discarded at its fill or
// decision or whose job slot had failed at its release start; an owed decision releases the
// waiting first row in its handshake cycle; output FIFO room and framing. Parity: used words
// read, perr reports exactly the failed used words, in the next cycle, with address and slot.
module ers_cbuf_chk
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int N_SLOTS = 4,
    parameter int ROWS = 64,
    parameter int SLOT_W = 2,
    parameter int RAM_AW = 8,
    parameter bit WR_STAGE = 1'b0,  // the errata RAM write one cycle after its row's handshake
    localparam int OCC_W = $clog2(N_SLOTS + 2),
    localparam int ID_W = JOB_W + CW_IDX_W
) (
    input logic                                        clk,
    input logic                                        rst,
    // in
    input logic                                        in_valid,
    input logic                                        in_ready,
    input logic        [ P*SYM_W+2*P-1:0]              in_beat,
    input logic                                        in_sof,
    input logic                                        in_eof,
    input cw_ctx_t                                     in_ctx,
    // errata
    input logic                                        e_valid,
    input logic                                        e_ready,
    input logic        [      BEAT_W-1:0]              e_row,
    input logic        [     P*SYM_W-1:0]              e_val,
    input logic                                        e_last,
    input cw_ctx_t                                     e_ctx,
    // dec
    input logic                                        d_valid,
    input logic                                        d_ready,
    input logic                                        d_ok,
    input unc_reason_e                                 d_reason,
    input logic        [       CNT_W-1:0]              d_n_err,
    input logic        [       CNT_W-1:0]              d_n_era,
    input logic                                        d_rbd,
    input logic                                        d_unchecked,
    input cw_ctx_t                                     d_ctx,
    // jobstat
    input logic        [      N_JOBS-1:0]              failed,
    // out
    input logic                                        o_valid,
    input logic                                        o_ready,
    input logic        [ P*SYM_W+2*P-1:0]              o_data,
    input logic        [           P-1:0]              o_lane_vld,
    input logic                                        o_sof,
    input logic                                        o_eof,
    input cw_ctx_t                                     o_ctx,
    // rec
    input logic                                        r_valid,
    input logic                                        r_ready,
    input status_rec_t                                 r_rec,
    input cw_ctx_t                                     r_ctx,
    // internals
    input logic                                        cw_wr_en,
    input logic        [       OCC_W-1:0]              fill_occ,
    input logic        [      SLOT_W-1:0]              fill_slot,
    input logic        [      BEAT_W-1:0]              fill_row,
    input logic                                        err_wr_en,
    input logic                                        early_wr,
    input logic                                        early_v,
    input logic                                        early_take,
    input logic                                        st_store,
    input logic                                        st_bank_w,
    input logic        [             1:0][N_SLOTS-1:0] st_vld,
    input logic                                        rel_start,
    input logic                                        rel_done,
    input logic                                        rel_active,
    input logic        [      SLOT_W-1:0]              rel_slot,
    input logic        [      BEAT_W-1:0]              rel_row,
    input logic        [      BEAT_W-1:0]              cur_row,
    input logic                                        filled,
    input logic                                        dec_owed,
    input logic                                        iss_known,
    input logic                                        iss_ok,
    input cw_ctx_t                                     slot_ctx,
    input logic                                        cor_valid,
    input logic                                        cor_fire,
    input logic                                        out_fifo_wr_ready,
    input logic                                        rec_wr,
    input status_rec_t                                 rec_data,
    input cw_ctx_t                                     rec_ctx,
    // RAM ports
    input logic                                        cw_rd_en,
    input logic        [      RAM_AW-1:0]              cw_rd_addr,
    input logic        [      RAM_AW-1:0]              cw_wr_addr,
    input logic                                        err_rd_en,
    input logic        [      RAM_AW-1:0]              err_rd_addr,
    input logic        [      RAM_AW-1:0]              err_wr_addr,
    // parity: the issue, the correction stage's effective decision and context, the RAMs' checks
    input logic                                        issue,
    input logic                                        cor_eff_ok,
    input cw_ctx_t                                     cor_eff_ctx,
    input logic                                        cw_rd_perr,
    input logic                                        err_rd_perr,
    input logic        [             1:0]              perr_valid,
    input logic        [2*PAR_ADDR_W-1:0]              perr_addr,
    input logic        [             1:0]              perr_job,
    input logic        [     2*JOB_W-1:0]              perr_slot
);
  // Codeword counts (mod 2^CNT_B) and the per-codeword rings of the order checks.
  localparam int CNT_B = 5;
  localparam int RING = 2 ** CNT_B;
  localparam int GEN_B = CNT_B;
  localparam int ROW_AW = $clog2(ROWS);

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
      .W   (1 + $bits(unc_reason_e) + 2 * CNT_W + 2 + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.dec")
  ) u_vr_dec (
      .clk    (clk),
      .rst    (rst),
      .valid  (d_valid),
      .ready  (d_ready),
      .payload({d_ok, d_reason, d_n_err, d_n_era, d_rbd, d_unchecked, d_ctx})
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
  // fills (eof beats), release starts, releases done, records written, output codewords (sof
  // beats): codeword number c of each is the same codeword (release in fill order).
  logic [CNT_B-1:0] n_fill;
  logic [CNT_B-1:0] n_start;
  logic [CNT_B-1:0] n_done;
  logic [CNT_B-1:0] n_rec;
  logic [CNT_B-1:0] n_out;

  always_ff @(posedge clk) begin
    if (rst) begin
      n_fill  <= '0;
      n_start <= '0;
      n_done  <= '0;
      n_rec   <= '0;
      n_out   <= '0;
    end else begin
      if (fill_hs && in_eof) n_fill <= n_fill + CNT_B'(1);
      if (rel_start) n_start <= n_start + CNT_B'(1);
      if (rel_done) n_done <= n_done + CNT_B'(1);
      if (rec_wr) n_rec <= n_rec + CNT_B'(1);
      if (o_hs && o_sof) n_out <= n_out + CNT_B'(1);
    end
  end

  // Rings per codeword number: the fill context (from the eof beat: discard may rise within a
  // codeword) and slot, the decision, the errata rows sent, the failed flag at the release start.
  cw_ctx_t     [RING-1:0]             fill_ctx_r;
  logic        [RING-1:0][SLOT_W-1:0] fill_slot_r;
  logic        [RING-1:0]             dec_got;
  logic        [RING-1:0]             dec_ok_r;
  unc_reason_e [RING-1:0]             dec_reason_r;
  logic        [RING-1:0][ CNT_W-1:0] dec_n_err_r;
  logic        [RING-1:0][ CNT_W-1:0] dec_n_era_r;
  logic        [RING-1:0]             dec_rbd_r;
  logic        [RING-1:0]             dec_unchecked_r;
  logic        [RING-1:0]             dec_disc_r;
  logic        [RING-1:0][  ROWS-1:0] sent_r;
  logic        [RING-1:0]             sent_last_r;
  logic        [RING-1:0][BEAT_W-1:0] sent_top_r;
  logic        [RING-1:0]             start_failed_r;
  logic                               d_disc;

  assign d_disc = d_ctx.discard || failed[d_ctx.slot];

  function automatic logic [ID_W-1:0] id_of(input cw_ctx_t c);
    return {c.slot, c.cw_idx};
  endfunction

  // The codeword of an errata row or a decision: the newest filled codeword of that identity
  // among the last RING/2, or the codeword being filled (its beat offered on in): the eager fork
  // lets the syndrome branch take a codeword's last beat before the fill does.
  typedef struct packed {
    logic found;
    logic [CNT_B-1:0] c;
  } cw_ref_t;

  function automatic cw_ref_t find_cw(input cw_ctx_t x);
    cw_ref_t r;
    r.found = 1'b0;
    r.c = n_fill;
    if (in_valid && (id_of(in_ctx) == id_of(x))) begin
      r.found = 1'b1;
    end else begin
      for (int k = 1; k <= RING / 2; k++) begin
        if (!r.found && (id_of(fill_ctx_r[CNT_B'(n_fill-CNT_B'(k))]) == id_of(x))) begin
          r.found = 1'b1;
          r.c = CNT_B'(n_fill - CNT_B'(k));
        end
      end
    end
    return r;
  endfunction

  cw_ref_t e_cw;
  cw_ref_t d_cw;
  logic [SLOT_W-1:0] e_cw_slot;
  logic [SLOT_W-1:0] d_cw_slot;

  assign e_cw = find_cw(e_ctx);
  assign d_cw = find_cw(d_ctx);
  assign e_cw_slot = (e_cw.c == n_fill) ? fill_slot : fill_slot_r[e_cw.c];
  assign d_cw_slot = (d_cw.c == n_fill) ? fill_slot : fill_slot_r[d_cw.c];

  always_ff @(posedge clk) begin
    if (fill_hs && in_eof) begin
      fill_ctx_r[n_fill]  <= in_ctx;
      fill_slot_r[n_fill] <= fill_slot;
    end
    if (rel_start) start_failed_r[n_start] <= failed[slot_ctx.slot];
  end

  // Decisions and sent rows per codeword; the entries RING/2 ahead of the fill are cleared.
  always_ff @(posedge clk) begin
    if (rst) begin
      dec_got     <= '0;
      sent_r      <= '0;
      sent_last_r <= '0;
    end else begin
      if (fill_hs && in_eof) begin
        dec_got[CNT_B'(n_fill+CNT_B'(RING/2))]     <= 1'b0;
        sent_r[CNT_B'(n_fill+CNT_B'(RING/2))]      <= '0;
        sent_last_r[CNT_B'(n_fill+CNT_B'(RING/2))] <= 1'b0;
      end
      if (d_hs && d_cw.found) dec_got[d_cw.c] <= 1'b1;
      if (e_hs && e_cw.found) begin
        sent_r[e_cw.c][e_row[ROW_AW-1:0]] <= 1'b1;
        if (e_last) sent_last_r[e_cw.c] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d_hs && d_cw.found) begin
      dec_ok_r[d_cw.c]        <= d_ok;
      dec_reason_r[d_cw.c]    <= d_reason;
      dec_n_err_r[d_cw.c]     <= d_n_err;
      dec_n_era_r[d_cw.c]     <= d_n_era;
      dec_rbd_r[d_cw.c]       <= d_rbd;
      dec_unchecked_r[d_cw.c] <= d_unchecked;
      dec_disc_r[d_cw.c]      <= d_disc;
    end
    if (e_hs && e_cw.found) sent_top_r[e_cw.c] <= e_row;
  end

  // Each count stays within the ring.
  logic [CNT_B-1:0] fill_ahead_rec;
  logic [CNT_B-1:0] start_ahead_done;

  assign fill_ahead_rec   = n_fill - n_rec;
  assign start_ahead_done = n_start - n_done;

  a_ring_depth :
  assert property (@(posedge clk) disable iff (chk_off) fill_ahead_rec <= CNT_B'(N_SLOTS + 1))
  else $error("ers_cbuf: %0d codewords filled ahead of their records", fill_ahead_rec);

  a_one_release :
  assert property (@(posedge clk) disable iff (chk_off) start_ahead_done <= CNT_B'(1))
  else $error("ers_cbuf: more than one release in progress");

  // ---------------------------------------------------------------- slot addressing
  a_dec_codeword :
  assert property (@(posedge clk) disable iff (chk_off)
      d_hs |-> d_cw.found && !dec_got[d_cw.c] &&
      (d_ctx.buf_slot == BUF_SLOT_W'(d_cw_slot)))
  else
    $error(
        "ers_cbuf: decision of codeword %0d: no such codeword in slot %0d, or decided twice",
        d_ctx.cw_idx,
        d_ctx.buf_slot
    );

  a_errata_codeword :
  assert property (@(posedge clk) disable iff (chk_off)
      e_hs |-> e_cw.found && (e_ctx.buf_slot == BUF_SLOT_W'(e_cw_slot)))
  else
    $error(
        "ers_cbuf: errata row of codeword %0d: no such codeword in slot %0d",
        e_ctx.cw_idx,
        e_ctx.buf_slot
    );

  // Rows of a codeword ascend; none follows its last row.
  a_errata_ascending :
  assert property (@(posedge clk) disable iff (chk_off)
      e_hs && e_cw.found && (sent_r[e_cw.c] != '0) |->
      !sent_last_r[e_cw.c] && (e_row > sent_top_r[e_cw.c]))
  else $error("ers_cbuf: errata row %0d of codeword %0d not ascending", e_row, e_ctx.cw_idx);

  a_errata_in_slot :
  assert property (@(posedge clk) disable iff (chk_off) e_hs |-> e_row < BEAT_W'(ROWS))
  else $error("ers_cbuf: errata row %0d outside a slot", e_row);

  // The packer's slot count and the fill's are the same count.
  a_in_buf_slot :
  assert property (@(posedge clk) disable iff (chk_off)
      in_valid && in_sof |-> in_ctx.buf_slot == BUF_SLOT_W'(fill_slot))
  else
    $error(
        "ers_cbuf: codeword %0d with buffer slot %0d filled into slot %0d",
        in_ctx.cw_idx,
        in_ctx.buf_slot,
        fill_slot
    );

  // A decision is never stored into an occupied entry (one per slot and bank: the slot's oldest
  // unstarted codeword and the next one).
  a_dec_entry_free :
  assert property (@(posedge clk) disable iff (chk_off)
      st_store |-> !st_vld[st_bank_w][d_ctx.buf_slot[SLOT_W-1:0]])
  else $error("ers_cbuf: decision of codeword %0d into an occupied entry", d_ctx.cw_idx);

  // The early row: row 0 of a one-beat codeword, one at a time.
  a_early_row :
  assert property (@(posedge clk) disable iff (chk_off)
      early_take |-> (e_row == '0) && (!early_v || early_wr))
  else $error("ers_cbuf: early errata row %0d of codeword %0d", e_row, e_ctx.cw_idx);

  // ---------------------------------------------------------------- records
  status_rec_t exp_rec;
  logic        exp_disc;

  assign exp_disc = dec_disc_r[n_rec] || fill_ctx_r[n_rec].discard;

  always_comb begin
    exp_rec = '0;
    exp_rec.cw_idx = fill_ctx_r[n_rec].cw_idx;
    exp_rec.uncorrectable = exp_disc || !dec_ok_r[n_rec];
    exp_rec.reason = exp_disc ? UNC_DISCARDED : dec_reason_r[n_rec];
    exp_rec.n_errors = exp_disc ? '0 : 8'(dec_n_err_r[n_rec]);
    exp_rec.n_erasures = exp_disc ? '0 : 8'(dec_n_era_r[n_rec]);
    exp_rec.rebuilt = !exp_disc && dec_rbd_r[n_rec];
    exp_rec.fallback = !exp_disc && fill_ctx_r[n_rec].rebuild && !dec_rbd_r[n_rec];
    exp_rec.unchecked = !exp_disc && dec_unchecked_r[n_rec];
  end

  // A record is written at its release start (decision taken before or in that cycle) or when
  // its owed decision is taken: both after the fill; the decision ring entry is written at the
  // end of the handshake cycle, so a decision taken in the record's cycle is compared directly.
  a_rec_codeword :
  assert property (@(posedge clk) disable iff (chk_off) rec_wr |-> (id_of(
      rec_ctx
  ) == id_of(
      fill_ctx_r[n_rec]
  )) && (rec_ctx.prof == fill_ctx_r[n_rec].prof) && (n_fill != n_rec))
  else $error("ers_cbuf: record of codeword %0d out of order", rec_ctx.cw_idx);

  a_rec_fields :
  assert property (@(posedge clk) disable iff (chk_off)
      rec_wr && dec_got[n_rec] |-> rec_data == exp_rec)
  else $error("ers_cbuf: record of codeword %0d differs from its decision", rec_ctx.cw_idx);

  // The gatherer and the queue manager see a discarded codeword's record by its ctx.discard too.
  a_rec_discard_ctx :
  assert property (@(posedge clk) disable iff (chk_off)
      rec_wr |-> rec_ctx.discard == (rec_data.reason == UNC_DISCARDED))
  else $error("ers_cbuf: record of codeword %0d: ctx.discard and reason disagree", rec_ctx.cw_idx);

  a_rec_decision_now :
  assert property (@(posedge clk) disable iff (chk_off)
      rec_wr && !dec_got[n_rec] |-> d_hs && (d_cw.c == n_rec) && (rec_data.reason ==
      ((d_disc || fill_ctx_r[n_rec].discard) ? UNC_DISCARDED : d_reason)) &&
      (rec_data.uncorrectable == (d_disc || fill_ctx_r[n_rec].discard || !d_ok)) &&
      (rec_data.rebuilt == (!d_disc && !fill_ctx_r[n_rec].discard && d_rbd)))
  else $error("ers_cbuf: record of codeword %0d written before its decision", rec_ctx.cw_idx);

  // ---------------------------------------------------------------- output codewords
  logic exp_empty;

  assign exp_empty = fill_ctx_r[n_out].discard || dec_disc_r[n_out] || start_failed_r[n_out];

  a_out_codeword :
  assert property (@(posedge clk) disable iff (chk_off)
      o_valid && o_sof |-> dec_got[n_out] && (n_start != n_out) &&
      (id_of(
      o_ctx
  ) == id_of(
      fill_ctx_r[n_out]
  )) && (o_ctx.last_cw == fill_ctx_r[n_out].last_cw))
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
  assert property (@(posedge clk) disable iff (chk_off)
      d_hs && dec_owed && (d_cw.c == CNT_B'(n_start - CNT_B'(1))) |-> cor_valid && cor_fire)
  else $error("ers_cbuf: owed decision taken without releasing its first row");

  // ---------------------------------------------------------------- registered readies
  logic [OCC_W-1:0] slots_held;

  assign slots_held = fill_occ + OCC_W'(rel_active);

  // The fill stays two rows behind the read row of the slot being released.
  a_in_ready_rule :
  assert property (@(posedge clk) disable iff (chk_off)
      in_ready == ((slots_held < OCC_W'(N_SLOTS)) ||
                   ((slots_held == OCC_W'(N_SLOTS)) && rel_active &&
                    (rel_row > fill_row + BEAT_W'(1)))))
  else $error("ers_cbuf: in.ready differs from the slot occupancy rule");

  // errata.ready is low only in the early row's write cycle; dec.ready never out of reset.
  a_e_ready_rule :
  assert property (@(posedge clk) disable iff (chk_off) e_ready == !early_wr)
  else $error("ers_cbuf: errata.ready low outside an early row's write");

  a_d_ready_rule :
  assert property (@(posedge clk) disable iff (chk_off) $past(!rst) |-> d_ready)
  else $error("ers_cbuf: dec.ready low");

  // ---------------------------------------------------------------- buffer hazards
  a_fill_behind_read :
  assert property (@(posedge clk) disable iff (chk_off)
      cw_wr_en && rel_active && (fill_slot == rel_slot) |-> fill_row + BEAT_W'(1) < rel_row)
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

  a_release_start :
  assert property (@(posedge clk) disable iff (chk_off) rel_start |-> filled && !rel_active)
  else $error("ers_cbuf: release started without its data");

  // Write generations: the codeword number of the last write of each word; a read must find
  // the codeword being released, written in an earlier cycle.
  logic [(2**RAM_AW)-1:0][GEN_B-1:0] cw_gen;
  logic [(2**RAM_AW)-1:0] cw_written;
  logic [(2**RAM_AW)-1:0][GEN_B-1:0] err_gen;
  logic [(2**RAM_AW)-1:0] err_written;
  logic [GEN_B-1:0] early_gen;
  logic [GEN_B-1:0] err_wr_gen;

  logic [GEN_B-1:0] err_take_gen;  // codeword of the row classified now

  assign err_take_gen = early_wr ? early_gen : GEN_B'(e_cw.c);
  if (WR_STAGE) begin : g_wr_stage
    // The RAM write (err_wr_en) follows the classification by one cycle.
    logic [GEN_B-1:0] err_take_gen_q;
    always_ff @(posedge clk) err_take_gen_q <= err_take_gen;
    assign err_wr_gen = err_take_gen_q;
  end else begin : g_wr_now
    assign err_wr_gen = err_take_gen;
  end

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
    if (err_wr_en) err_gen[err_wr_addr] <= err_wr_gen;
    if (early_take) early_gen <= GEN_B'(e_cw.c);
  end

  a_cw_read_gen :
  assert property (@(posedge clk) disable iff (chk_off)
      cw_rd_en |-> cw_written[cw_rd_addr] && (cw_gen[cw_rd_addr] == GEN_B'(n_done)))
  else $error("ers_cbuf: codeword RAM read of row %0d not of the codeword released", cw_rd_addr);

  a_err_read_gen :
  assert property (@(posedge clk) disable iff (chk_off)
      err_rd_en |-> err_written[err_rd_addr] && (err_gen[err_rd_addr] == GEN_B'(n_done)))
  else $error("ers_cbuf: errata RAM read of row %0d not of the codeword released", err_rd_addr);

  // An errata row of a later codeword written into the slot being released lies behind the read
  // row (the fill's margin and the syndromes' latency order it so; the early row waits for the
  // start).
  a_errata_behind_read :
  assert property (@(posedge clk) disable iff (chk_off)
      err_wr_en && (err_wr_gen != GEN_B'(n_done)) && (err_wr_addr / RAM_AW'(ROWS) ==
      RAM_AW'(rel_slot)) && (n_start != n_done) |-> err_wr_addr % RAM_AW'(ROWS) < RAM_AW'(rel_row))
  else
    $error(
        "ers_cbuf: errata write of word %0d not behind the release (row %0d)", err_wr_addr, rel_row
    );

  // An errata row is issued only once it or a later row of its codeword was sent in an earlier
  // cycle (a source's rows ascend, so a skipped row never comes) or its codeword's errata are
  // complete (or not needed), and read exactly when sent and needed.
  logic iss_need;
  logic iss_sent;
  logic iss_later;

  assign iss_need = issue && cw_rd_en && !(iss_known && !iss_ok);
  assign iss_sent = sent_r[n_done][cur_row[ROW_AW-1:0]];
  always_comb begin
    iss_later = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      if (ROW_AW'(r) > cur_row[ROW_AW-1:0] && sent_r[n_done][r]) iss_later = 1'b1;
    end
  end

  a_errata_issue :
  assert property (@(posedge clk) disable iff (chk_off)
      iss_need |-> iss_sent || iss_later || sent_last_r[n_done])
  else $error("ers_cbuf: row %0d issued before its errata row", cur_row);

  a_errata_read_sent :
  assert property (@(posedge clk) disable iff (chk_off)
      issue |-> err_rd_en == (iss_need && iss_sent))
  else $error("ers_cbuf: errata row %0d read %0b, sent %0b", cur_row, err_rd_en, iss_sent);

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
  logic [RAM_AW-1:0] pc_eaddr_q;
  logic pc_out;  // a row with output is written into the output FIFO
  logic [1:0] pc_exp;
  logic [1:0] pc_exp_q;
  logic [1:0][PAR_ADDR_W-1:0] pc_addr_exp_q;
  logic [JOB_W-1:0] pc_slot_q;

  assign pc_out = cor_fire && !cor_eff_ctx.discard;
  assign pc_exp = {pc_out && cor_eff_ok && pc_erd_q && err_rd_perr, pc_out && cw_rd_perr};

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
  assert property (@(posedge clk) disable iff (chk_off) pc_out |-> pc_rd_q)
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
  assign unused_chk = ^{r_valid, r_ready, r_rec, r_ctx, e_val, slot_ctx};
endmodule
