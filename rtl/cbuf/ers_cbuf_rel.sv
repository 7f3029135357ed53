// ers_cbuf_rel: decision store and release sequencer of the codeword buffer (fill order).
// Decisions come in codeword order, before, between or after the errata rows; decision j is the
// one of the codeword in slot j mod N_SLOTS and waits in that slot's store entry until its
// release starts, unless the release takes it in its handshake cycle. A release starts with no
// release active and no decision owed, the oldest codeword filled, its errata row 0 readable
// (not needed when discarded or known not ok) and room in the output and record FIFOs; it reads
// rows 0..B-1 in ascending order (the reversal (n+z-1-i)/P of the Chien position: arrival
// order), each later row once its errata row is readable. Lane l of a row (position
// i = n+z-1-b*P-l) is valid when p <= i < n. A decision not known at the start is owed: the
// first row waits for it in the correction stage and no later row is issued before it. A
// discarded codeword is one beat with no valid lane and no RAM read. The status record is
// written at a start with the decision known, else when the owed decision is taken.
// Latency: first row read in the start cycle s, in the correction stage in s+1; an owed
// decision taken in cycle d writes it into the output FIFO in d; rows follow one per cycle
// while the output has credits and the errata rows are in; the next codeword starts in the
// cycle after the previous one's last row.
// Handshake: dec_ready is a register (the next decision's entry is free: fewer than N_SLOTS
// decided codewords wait for their release); a row issue needs a correction-stage credit
// (out_credit, from registers) and no row waiting there (cor_hold).
module ers_cbuf_rel
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int N_SLOTS = 4,
    parameter int E_SLOTS = 2,
    parameter int ROWS = 64,
    localparam int SLOT_W = (N_SLOTS > 1) ? $clog2(N_SLOTS) : 1,
    localparam int AREA_W = (E_SLOTS > 1) ? $clog2(E_SLOTS) : 1,
    localparam int RAM_AW = $clog2(N_SLOTS * ROWS),
    localparam int ERAM_AW = $clog2(E_SLOTS * ROWS)
) (
    input  logic                      clk,
    input  logic                      rst,
    // decisions (ers_dec_if fields)
    input  logic                      dec_valid,
    output logic                      dec_ready,
    input  logic                      dec_ok,
    input  unc_reason_e               dec_reason,
    input  logic        [  CNT_W-1:0] dec_n_err,
    input  logic        [  CNT_W-1:0] dec_n_era,
    // owed decision taken, to the correction stage
    output logic                      owed_take,
    output logic                      take_ok,
    // start and issue conditions
    input  logic                      filled,
    input  logic                      row_avail,
    input  logic                      may_pass,
    input  logic                      out_credit,
    input  logic                      cor_hold,
    input  logic                      rec_room,
    // slot table entry of the oldest unreleased codeword, and its profile
    output logic        [ SLOT_W-1:0] rel_slot,
    input  cw_ctx_t                   slot_ctx,
    input  logic        [ BEAT_W-1:0] slot_last_row,
    input  logic        [    N_W-1:0] cw_n,
    input  logic        [        4:0] cw_pad,
    input  logic        [  CNT_W-1:0] cw_punct,
    // release progress, and its next-state values for the registered readies
    output logic                      rel_start,
    output logic                      rel_done,
    output logic                      rel_active_nx,
    output logic        [ BEAT_W-1:0] rel_row_nx,
    output logic        [ BEAT_W-1:0] cur_row,
    // RAM read ports
    output logic                      rd_en,
    output logic        [ RAM_AW-1:0] rd_addr,
    output logic                      erd_en,
    output logic        [ERAM_AW-1:0] erd_addr,
    // issued row, to the correction stage
    output logic                      issue,
    output logic                      iss_sof,
    output logic                      iss_eof,
    output logic        [      P-1:0] iss_lane_vld,
    output logic                      iss_known,
    output logic                      iss_ok,
    output cw_ctx_t                   iss_ctx,
    // status record
    output logic                      rec_wr,
    output status_rec_t               rec_data,
    output cw_ctx_t                   rec_ctx
);
  localparam int POS_W = N_W + 1;  // positions up to n+z-1 and n+l
  localparam int ROW_AW = $clog2(ROWS);  // row index within a slot

  // decision store, one entry per slot
  logic                                 take;  // decision handshake
  logic                                 use_now;  // the release uses the decision taken now
  logic                                 st_store;
  logic                                 st_clear;  // the start uses its stored decision
  logic        [N_SLOTS-1:0]            st_vld;
  logic        [N_SLOTS-1:0]            st_vld_nx;
  logic        [ SLOT_W-1:0]            st_wr_slot;  // entry of the next decision
  logic        [ SLOT_W-1:0]            st_wr_slot_nx;
  logic        [N_SLOTS-1:0]            st_ok_tbl;
  unc_reason_e [N_SLOTS-1:0]            st_reason_tbl;
  logic        [N_SLOTS-1:0][CNT_W-1:0] st_n_err_tbl;
  logic        [N_SLOTS-1:0][CNT_W-1:0] st_n_era_tbl;
  logic                                 st_valid;  // entry of the slot being released
  logic                                 st_ok;
  unc_reason_e                          st_reason;
  logic        [  CNT_W-1:0]            st_n_err;
  logic        [  CNT_W-1:0]            st_n_era;
  // release
  logic                                 rel_active;  // release of rows 1 onwards
  logic        [ BEAT_W-1:0]            rel_row;  // next row the release reads
  logic                                 dec_owed;  // release started, decision not taken
  logic                                 discard;
  logic                                 single;  // the starting codeword is one beat
  logic                                 skip_vals;  // the starting codeword needs no errata row
  logic                                 need_vals;  // the active release reads errata rows
  logic                                 start_known;  // decision known at the start
  logic                                 s_ok;  // the starting codeword's decision
  logic                                 act_issue;
  logic                                 act_last;
  logic        [  POS_W-1:0]            itop0;
  logic        [  POS_W-1:0]            cur_itop;
  logic        [  POS_W-1:0]            cur_n;
  logic        [  POS_W-1:0]            cur_punct;
  logic        [ AREA_W-1:0]            rel_area;
  logic                                 r_from_st;  // the record takes the stored decision
  logic                                 r_disc;
  logic                                 r_ok;
  unc_reason_e                          r_reason;
  logic        [  CNT_W-1:0]            r_n_err;
  logic        [  CNT_W-1:0]            r_n_era;
  // datapath registers of the started codeword
  logic        [ BEAT_W-1:0]            rel_last_row;
  logic        [  POS_W-1:0]            rel_itop;
  logic        [  POS_W-1:0]            rel_n;
  logic        [  POS_W-1:0]            rel_punct;
  logic                                 rel_ok;
  logic                                 rel_discard;
  cw_ctx_t                              rel_ctx;

  // ---------------------------------------------------------------- decision store
  assign take      = dec_valid && dec_ready;
  assign st_store  = take && !use_now;
  assign st_valid  = st_vld[rel_slot];
  assign st_ok     = st_ok_tbl[rel_slot];
  assign st_reason = st_reason_tbl[rel_slot];
  assign st_n_err  = st_n_err_tbl[rel_slot];
  assign st_n_era  = st_n_era_tbl[rel_slot];

  // Next entry flags and write slot. The release clears its own slot's entry; a decision stored
  // in the same cycle goes to a later codeword's entry, which is free (dec_ready).
  always_comb begin : p_store_next
    st_vld_nx = st_vld;
    if (st_clear) st_vld_nx[rel_slot] = 1'b0;
    if (st_store) st_vld_nx[st_wr_slot] = 1'b1;
    st_wr_slot_nx = st_wr_slot;
    if (take) begin
      st_wr_slot_nx = (st_wr_slot == SLOT_W'(N_SLOTS - 1)) ? '0 : st_wr_slot + SLOT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      st_vld     <= '0;
      st_wr_slot <= '0;
      dec_ready  <= 1'b1;
    end else begin
      st_vld     <= st_vld_nx;
      st_wr_slot <= st_wr_slot_nx;
      dec_ready  <= !st_vld_nx[st_wr_slot_nx];
    end
  end

  always_ff @(posedge clk) begin
    if (st_store) begin
      st_ok_tbl[st_wr_slot]     <= dec_ok;
      st_reason_tbl[st_wr_slot] <= dec_reason;
      st_n_err_tbl[st_wr_slot]  <= dec_n_err;
      st_n_era_tbl[st_wr_slot]  <= dec_n_era;
    end
  end

  // ---------------------------------------------------------------- release
  assign discard = slot_ctx.discard;
  assign single = discard || (slot_last_row == '0);
  assign skip_vals = discard || (st_valid && !st_ok);
  assign rel_start = !rel_active && !dec_owed && filled && (skip_vals ? may_pass : row_avail) &&
      out_credit && rec_room;
  // With no decision owed and none stored for the starting codeword, a decision taken now is
  // its own (decisions come in codeword order).
  assign start_known = st_valid || take;
  assign s_ok = st_valid ? st_ok : dec_ok;
  assign use_now = take && (dec_owed || (rel_start && !st_valid));
  assign st_clear = rel_start && st_valid;
  assign owed_take = take && dec_owed;
  assign take_ok = dec_ok && !rel_discard;
  assign need_vals = dec_owed || rel_ok;
  assign act_issue = rel_active && out_credit && !cor_hold && (row_avail || !need_vals);
  assign act_last = (rel_row == rel_last_row);
  assign issue = rel_start || act_issue;
  assign rel_done = (rel_start && single) || (act_issue && act_last);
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
  assign iss_known = rel_active ? (!dec_owed || take) : start_known;
  assign iss_ok = rel_active ? (dec_owed ? take_ok : rel_ok) : (s_ok && !discard);
  assign iss_ctx = rel_active ? rel_ctx : slot_ctx;
  assign rd_en = issue && (rel_active || !discard);
  assign rd_addr = RAM_AW'(rel_slot) * RAM_AW'(ROWS) + RAM_AW'(cur_row[ROW_AW-1:0]);
  assign erd_en = issue && (rel_active || !discard) && !(iss_known && !iss_ok);
  assign erd_addr = ERAM_AW'(rel_area) * ERAM_AW'(ROWS) + ERAM_AW'(cur_row[ROW_AW-1:0]);

  // Status record: at a start with the decision known (stored, or taken now), else when the
  // owed decision is taken.
  assign rec_wr = (rel_start && start_known) || owed_take;
  assign r_from_st = !dec_owed && st_valid;
  assign r_disc = dec_owed ? rel_discard : discard;
  assign r_ok = r_from_st ? st_ok : dec_ok;
  assign r_reason = r_from_st ? st_reason : dec_reason;
  assign r_n_err = r_from_st ? st_n_err : dec_n_err;
  assign r_n_era = r_from_st ? st_n_era : dec_n_era;
  assign rec_ctx = dec_owed ? rel_ctx : slot_ctx;

  always_comb begin : p_record
    rec_data               = '0;
    rec_data.cw_idx        = rec_ctx.cw_idx;
    rec_data.uncorrectable = r_disc || !r_ok;
    rec_data.reason        = r_disc ? UNC_DISCARDED : r_reason;
    rec_data.n_errors      = r_disc ? '0 : 8'(r_n_err);
    rec_data.n_erasures    = r_disc ? '0 : 8'(r_n_era);
  end

  // Next release position (also used by the fill and errata sides for their readies).
  always_comb begin : p_rel_next
    rel_active_nx = rel_active;
    rel_row_nx    = rel_row;
    if (rel_start && !single) rel_active_nx = 1'b1;
    else if (act_issue && act_last) rel_active_nx = 1'b0;
    if (rel_start) rel_row_nx = BEAT_W'(1);
    else if (act_issue) rel_row_nx = rel_row + BEAT_W'(1);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rel_active <= 1'b0;
      rel_row    <= '0;
      rel_slot   <= '0;
      rel_area   <= '0;
      dec_owed   <= 1'b0;
    end else begin
      rel_active <= rel_active_nx;
      rel_row    <= rel_row_nx;
      if (rel_done) begin
        rel_slot <= (rel_slot == SLOT_W'(N_SLOTS - 1)) ? '0 : rel_slot + SLOT_W'(1);
        rel_area <= (rel_area == AREA_W'(E_SLOTS - 1)) ? '0 : rel_area + AREA_W'(1);
      end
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
      rel_ctx      <= slot_ctx;
    end else if (act_issue) begin
      rel_itop <= rel_itop - POS_W'(P);
    end
    if (rel_start) rel_ok <= s_ok && !discard;
    else if (owed_take) rel_ok <= take_ok;
  end
endmodule
