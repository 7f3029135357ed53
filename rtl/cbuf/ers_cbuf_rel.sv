// ers_cbuf_rel: decision store and release sequencer of the codeword buffer (fill order).
// Decisions come slot-addressed from two sources, each in its own codeword order, before, between
// or after the errata rows; one entry per slot in two banks, the bank of the slot's oldest
// unstarted codeword and the next one's (a one-beat codeword may be decided before its slot's
// previous occupant starts). A decision is the owed one when its slot and identity (job slot,
// index) are those of the started codeword waiting for it; else it is stored, in the next
// bank when the slot holds a filled codeword of another identity. A release starts with no
// release active and no decision owed, the oldest codeword filled, no late errata codeword on
// its slot, its errata row 0 readable (not needed when discarded or known not ok) and room in the
// output and record FIFOs; it reads rows 0..B-1 in ascending order (the reversal (n+z-1-i)/P of
// the Chien position: arrival order), each later row once readable. Lane l of a row (position
// i = n+z-1-b*P-l) is valid when p <= i < n. A decision not known at the start is owed: the first
// row waits for it in the correction stage, no later row is issued before it. A codeword is
// discarded at its decision (ctx.discard, or its job slot failed in the handshake cycle: record
// UNC_DISCARDED) and released as one empty beat, as is one whose job slot has failed at its
// start. The record is written at a start with the decision known, else at the take.
// Latency: first row read in the start cycle s, in the correction stage in s+1; an owed decision
// taken in cycle d writes it into the output FIFO in d; rows one per cycle with credits and rows.
// Handshake: dec_ready is a register, high out of reset (a decision always finds its entry
// free); a row issue needs a correction-stage credit and no row waiting there (cor_hold).
module ers_cbuf_rel
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int N_SLOTS = 4,
    parameter int ROWS = 64,
    localparam int SLOT_W = (N_SLOTS > 1) ? $clog2(N_SLOTS) : 1,
    localparam int RAM_AW = $clog2(N_SLOTS * ROWS),
    localparam int ID_W = JOB_W + CW_IDX_W
) (
    input  logic                                clk,
    input  logic                                rst,
    // decisions (ers_dec_if fields)
    input  logic                                dec_valid,
    output logic                                dec_ready,
    input  logic                                dec_ok,
    input  unc_reason_e                         dec_reason,
    input  logic        [  CNT_W-1:0]           dec_n_err,
    input  logic        [  CNT_W-1:0]           dec_n_era,
    input  logic                                dec_rbd,
    input  logic                                dec_unchecked,
    input  logic        [  JOB_W-1:0]           dec_job,        // ctx.slot of the decision
    input  logic                                dec_discard,    // ctx.discard of the decision
    input  logic        [ SLOT_W-1:0]           dec_slot,       // ctx.buf_slot of the decision
    input  logic        [   ID_W-1:0]           dec_id,         // ctx.slot, ctx.cw_idx
    // per-job-slot failed flags (ers_jobstat_if)
    input  logic        [ N_JOBS-1:0]           failed,
    // owed decision taken, to the correction stage
    output logic                                owed_take,
    output logic                                take_ok,
    output logic                                owed_disc,      // and its codeword discarded
    // start and issue conditions
    input  logic                                filled,
    input  logic        [N_SLOTS-1:0]           held,
    input  logic        [N_SLOTS-1:0][ID_W-1:0] held_id,
    input  logic                                row_written,
    input  logic                                row_avail,
    input  logic                                may_start,
    input  logic                                out_credit,
    input  logic                                cor_hold,
    input  logic                                rec_room,
    // slot table entry of the oldest unreleased codeword, and its profile
    output logic        [ SLOT_W-1:0]           rel_slot,
    input  cw_ctx_t                             slot_ctx,
    input  logic        [ BEAT_W-1:0]           slot_last_row,
    input  logic        [    N_W-1:0]           cw_n,
    input  logic        [        4:0]           cw_pad,
    input  logic        [  CNT_W-1:0]           cw_punct,
    // release progress, and its next-state values for the registered readies
    output logic                                rel_start,
    output logic                                rel_done,
    output logic                                rel_active,
    output logic        [   ID_W-1:0]           rel_id,
    output logic                                rel_active_nx,
    output logic        [ BEAT_W-1:0]           rel_row_nx,
    output logic        [ BEAT_W-1:0]           cur_row,
    // RAM read ports
    output logic                                rd_en,
    output logic        [ RAM_AW-1:0]           rd_addr,
    output logic                                erd_en,
    output logic        [ RAM_AW-1:0]           erd_addr,
    // issued row, to the correction stage
    output logic                                issue,
    output logic                                iss_sof,
    output logic                                iss_eof,
    output logic        [      P-1:0]           iss_lane_vld,
    output logic                                iss_known,
    output logic                                iss_ok,
    output cw_ctx_t                             iss_ctx,
    // status record
    output logic                                rec_wr,
    output status_rec_t                         rec_data,
    output cw_ctx_t                             rec_ctx
);
  localparam int POS_W = N_W + 1;  // positions up to n+z-1 and n+l
  localparam int ROW_AW = $clog2(ROWS);  // row index within a slot

  // one decision store entry
  typedef struct packed {
    logic ok;
    logic disc;  // discarded at its decision
    unc_reason_e reason;
    logic [CNT_W-1:0] n_err;
    logic [CNT_W-1:0] n_era;
    logic rbd;
    logic unchecked;
  } dec_ent_t;

  // decision store: two banks of one entry per slot; dbank[s] is the oldest unstarted codeword's
  logic                                take;  // decision handshake
  logic                                d_is_start;  // the decision taken is the starting one's
  logic                                use_now;  // the release uses the decision taken now
  logic                                st_store;
  logic                                st_bank_w;  // bank the decision taken now is stored in
  logic                                take_disc;  // the decision taken discards its codeword
  logic                                st_clear;  // the start uses its stored decision
  dec_ent_t                            take_ent;
  logic     [        1:0][N_SLOTS-1:0] st_vld;
  logic     [        1:0][N_SLOTS-1:0] st_vld_nx;
  dec_ent_t [        1:0][N_SLOTS-1:0] st_tbl;
  logic     [N_SLOTS-1:0]              dbank;
  logic     [N_SLOTS-1:0]              dbank_nx;
  logic                                st_valid;  // entry of the slot being released
  dec_ent_t                            st_ent;
  logic     [   ID_W-1:0]              start_id;
  // release
  logic     [ BEAT_W-1:0]              rel_row;  // next row the release reads
  logic                                dec_owed;  // release started, decision not taken
  logic     [ SLOT_W-1:0]              owed_slot;  // slot of the codeword owing its decision
  logic                                cw_disc;  // starting codeword discarded by its decision
  logic                                discard;  // starting codeword released without output
  logic                                single;  // the starting codeword is one beat
  logic                                skip_vals;  // the starting codeword needs no errata row
  logic                                need_vals;  // the active release reads errata rows
  logic                                start_known;  // decision known at the start
  logic                                s_ok;  // the starting codeword's decision
  logic                                act_issue;
  logic                                act_last;
  logic     [  POS_W-1:0]              itop0;
  logic     [  POS_W-1:0]              cur_itop;
  logic     [  POS_W-1:0]              cur_n;
  logic     [  POS_W-1:0]              cur_punct;
  logic                                r_from_st;  // the record takes the stored decision
  logic                                r_disc;
  dec_ent_t                            r_ent;
  // datapath registers of the started codeword
  logic     [ BEAT_W-1:0]              rel_last_row;
  logic     [  POS_W-1:0]              rel_itop;
  logic     [  POS_W-1:0]              rel_n;
  logic     [  POS_W-1:0]              rel_punct;
  logic                                rel_ok;
  logic                                rel_discard;
  logic                                rel_cw_disc;
  cw_ctx_t                             rel_ctx;

  // ---------------------------------------------------------------- decision store
  assign take      = dec_valid && dec_ready;
  assign take_disc = dec_discard || failed[dec_job];
  assign start_id  = {slot_ctx.slot, slot_ctx.cw_idx};
  assign rel_id    = rel_active ? {rel_ctx.slot, rel_ctx.cw_idx} : start_id;
  assign st_valid  = st_vld[dbank[rel_slot]][rel_slot];
  assign st_ent    = st_tbl[dbank[rel_slot]][rel_slot];

  always_comb begin : p_take_ent
    take_ent           = '0;
    take_ent.ok        = dec_ok;
    take_ent.disc      = take_disc;
    take_ent.reason    = dec_reason;
    take_ent.n_err     = dec_n_err;
    take_ent.n_era     = dec_n_era;
    take_ent.rbd       = dec_rbd;
    take_ent.unchecked = dec_unchecked;
  end

  // Which codeword a decision is: the owed one (slot and identity of the codeword waiting),
  // the starting one, or a stored one: the slot's oldest unstarted codeword, or, when the slot
  // holds a filled codeword of another identity, the one after it (next bank).
  assign owed_take  = take && dec_owed && (dec_slot == owed_slot) &&
      (dec_id == {rel_ctx.slot, rel_ctx.cw_idx});
  assign d_is_start = (dec_slot == rel_slot) && (dec_id == start_id);
  assign use_now = owed_take || (take && rel_start && !st_valid && d_is_start);
  assign st_store = take && !use_now;
  assign st_bank_w  = (held[dec_slot] && (dec_id != held_id[dec_slot])) ? !dbank[dec_slot] :
      dbank[dec_slot];
  assign st_clear = rel_start && st_valid;

  // Next entry flags and banks. The start clears its own entry and passes the slot's bank on;
  // a decision stored in the same cycle goes to another entry (the checker asserts it is free).
  always_comb begin : p_store_next
    st_vld_nx = st_vld;
    dbank_nx  = dbank;
    if (st_clear) st_vld_nx[dbank[rel_slot]][rel_slot] = 1'b0;
    if (rel_start) dbank_nx[rel_slot] = !dbank[rel_slot];
    if (st_store) st_vld_nx[st_bank_w][dec_slot] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      st_vld    <= '0;
      dbank     <= '0;
      dec_ready <= 1'b0;
    end else begin
      st_vld    <= st_vld_nx;
      dbank     <= dbank_nx;
      dec_ready <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (st_store) st_tbl[st_bank_w][dec_slot] <= take_ent;
  end

  // ---------------------------------------------------------------- release
  // Discarded at its decision: ctx.discard from the fill, or the decision's discard (stored, or
  // taken in the start cycle). Released without output: also when its job slot has failed now.
  assign cw_disc = slot_ctx.discard || (st_valid ? st_ent.disc : (take && d_is_start && take_disc));
  assign discard = cw_disc || failed[slot_ctx.slot];
  assign single = discard || (slot_last_row == '0);
  // The start condition does not depend on a decision taken in the start cycle.
  assign skip_vals = slot_ctx.discard || failed[slot_ctx.slot] ||
      (st_valid && (st_ent.disc || !st_ent.ok));
  assign rel_start = !rel_active && !dec_owed && filled && may_start &&
      (skip_vals || row_avail) && out_credit && rec_room;
  assign start_known = st_valid || (take && d_is_start);
  assign s_ok = st_valid ? st_ent.ok : dec_ok;
  assign owed_disc = owed_take && take_disc;
  assign take_ok = dec_ok && !rel_discard && !take_disc;
  assign need_vals = dec_owed || rel_ok;
  // An owed decision that discards its codeword ends the release after the waiting first row.
  assign act_issue = rel_active && out_credit && !cor_hold && (row_avail || !need_vals) &&
      !owed_disc;
  assign act_last = (rel_row == rel_last_row);
  assign issue = rel_start || act_issue;
  assign rel_done = (rel_start && single) || (act_issue && act_last) || (rel_active && owed_disc);
  assign itop0 = POS_W'(cw_n) + POS_W'(cw_pad) - POS_W'(1);

  // Row being issued: the first row at the start, else the active release's next row.
  assign cur_itop = rel_active ? rel_itop : itop0;
  assign cur_n = rel_active ? rel_n : POS_W'(cw_n);
  assign cur_punct = rel_active ? rel_punct : POS_W'(cw_punct);
  assign cur_row = rel_active ? rel_row : '0;

  always_comb begin : p_lane_vld
    for (int l = 0; l < P; l++) begin
      iss_lane_vld[l] = (rel_active || !discard) && (cur_itop < cur_n + POS_W'(l)) &&
          (cur_itop >= cur_punct + POS_W'(l));
    end
  end

  // Rows of an active release are issued only with the decision known (taken at the start or,
  // owed, in this cycle, while the first row waits).
  assign iss_sof = !rel_active;
  assign iss_eof = rel_active ? act_last : single;
  assign iss_known = rel_active ? (!dec_owed || owed_take) : start_known;
  assign iss_ok = rel_active ? (dec_owed ? take_ok : rel_ok) : (s_ok && !discard);
  always_comb begin : p_iss_ctx
    iss_ctx = rel_active ? rel_ctx : slot_ctx;
    if (!rel_active && discard) iss_ctx.discard = 1'b1;
  end
  // A row the source did not send is not read: its errata are zero.
  assign rd_en = issue && (rel_active || !discard);
  assign rd_addr = RAM_AW'(rel_slot) * RAM_AW'(ROWS) + RAM_AW'(cur_row[ROW_AW-1:0]);
  assign erd_en = rd_en && !(iss_known && !iss_ok) && row_written;
  assign erd_addr = rd_addr;

  // Status record: at a start with the decision known (stored, or taken now), else when the
  // owed decision is taken.
  assign rec_wr = (rel_start && start_known) || owed_take;
  assign r_from_st = !dec_owed && st_valid;
  assign r_disc = dec_owed ? (rel_cw_disc || take_disc) : cw_disc;
  assign r_ent = r_from_st ? st_ent : take_ent;
  // The record's discard comes from r_disc (the fill's and the decision's).
  logic unused_r_disc;
  assign unused_r_disc = r_ent.disc;
  always_comb begin : p_rec_ctx
    rec_ctx = dec_owed ? rel_ctx : slot_ctx;
    if (r_disc) rec_ctx.discard = 1'b1;
  end

  // Rebuild flags: decided by the rebuild unit, a rebuild codeword decided by the Chien search,
  // no errata syndrome left to check; none for a discarded codeword.
  always_comb begin : p_record
    rec_data               = '0;
    rec_data.cw_idx        = rec_ctx.cw_idx;
    rec_data.uncorrectable = r_disc || !r_ent.ok;
    rec_data.reason        = r_disc ? UNC_DISCARDED : r_ent.reason;
    rec_data.n_errors      = r_disc ? '0 : 8'(r_ent.n_err);
    rec_data.n_erasures    = r_disc ? '0 : 8'(r_ent.n_era);
    rec_data.rebuilt       = !r_disc && r_ent.rbd;
    rec_data.fallback      = !r_disc && rec_ctx.rebuild && !r_ent.rbd;
    rec_data.unchecked     = !r_disc && r_ent.unchecked;
  end

  // Next release position (also used by the fill and errata sides for their readies).
  always_comb begin : p_rel_next
    rel_active_nx = rel_active;
    rel_row_nx    = rel_row;
    if (rel_start && !single) rel_active_nx = 1'b1;
    else if ((act_issue && act_last) || owed_disc) rel_active_nx = 1'b0;
    if (rel_start) rel_row_nx = BEAT_W'(1);
    else if (act_issue) rel_row_nx = rel_row + BEAT_W'(1);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rel_active <= 1'b0;
      rel_row    <= '0;
      rel_slot   <= '0;
      owed_slot  <= '0;
      dec_owed   <= 1'b0;
    end else begin
      rel_active <= rel_active_nx;
      rel_row    <= rel_row_nx;
      if (rel_done) rel_slot <= (rel_slot == SLOT_W'(N_SLOTS - 1)) ? '0 : rel_slot + SLOT_W'(1);
      if (rel_start) owed_slot <= rel_slot;
      if (rel_start) dec_owed <= !start_known;
      else if (owed_take) dec_owed <= 1'b0;
    end
  end

  // Codeword values latched at the start (the slot table entry may be refilled meanwhile) and
  // the decision when it is known.
  always_ff @(posedge clk) begin
    if (rel_start) begin
      rel_last_row <= slot_last_row;
      rel_itop     <= itop0 - POS_W'(P);
      rel_n        <= POS_W'(cw_n);
      rel_punct    <= POS_W'(cw_punct);
      rel_discard  <= discard;
      rel_cw_disc  <= slot_ctx.discard;
      rel_ctx      <= slot_ctx;
    end else if (act_issue) begin
      rel_itop <= rel_itop - POS_W'(P);
    end
    if (rel_start) rel_ok <= s_ok && !discard;
    else if (owed_take) rel_ok <= take_ok;
  end
endmodule
