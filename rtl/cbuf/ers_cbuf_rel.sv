// ers_cbuf_rel: release sequencer of the codeword buffer (codeword order = fill order).
// A release starts when no release is active, the previous codeword's decision has been taken,
// and the oldest unreleased codeword is filled and has all its errata rows, with an output credit
// and record FIFO room. It reads rows 0..B-1 of the slot in ascending order: the read row is the
// reversal (n+z-1-i)/P of the Chien position i of lane 0, so rows leave in arrival order with no
// second reversal. Each row carries its lane valid flags: position i = itop-l of lane l
// (itop = n+z-1-b*P) is valid when p <= i < n (pad lanes and punctured parity dropped). The
// decision is taken from the cycle after the start (it follows the last errata row); rows issued
// before it wait for it in the correction stage. A discarded codeword is one beat with no valid
// lane and no RAM read. The status record is written when the decision is taken.
// Latency: the first row is read in the start cycle s (at the earliest the cycle of the last
// errata row), its data and the decision meet in s+1; rows follow one per cycle while the output
// has credits; the next codeword starts in the cycle after the previous one's last row.
// Handshake: dec_ready is a register (a decision is owed); the row issue needs a credit of the
// correction stage (out_credit, from registers) and no row waiting there (cor_hold).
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
    // decision of the codeword whose release started last
    input  logic                      dec_valid,
    output logic                      dec_ready,
    input  logic                      dec_ok,
    input  unc_reason_e               dec_reason,
    input  logic        [  CNT_W-1:0] dec_n_err,
    input  logic        [  CNT_W-1:0] dec_n_era,
    output logic                      dec_take,
    output logic                      take_ok,
    // start conditions
    input  logic                      filled,
    input  logic                      e_avail,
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
    output logic                      rel_active_nx,
    output logic        [ BEAT_W-1:0] rel_row_nx,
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

  logic                 rel_active;  // a codeword is being released (row 1 onwards)
  logic    [BEAT_W-1:0] rel_row;  // next row the release reads
  logic                 dec_owed;  // release started, its decision not yet taken
  logic                 discard;
  logic                 single;  // the starting codeword is one beat
  logic                 act_issue;
  logic                 act_last;
  logic                 done;
  logic    [ POS_W-1:0] itop0;
  logic    [ POS_W-1:0] cur_itop;
  logic    [ POS_W-1:0] cur_n;
  logic    [ POS_W-1:0] cur_punct;
  logic    [ROW_AW-1:0] cur_row;
  logic    [AREA_W-1:0] rel_area;
  // datapath registers of the started codeword
  logic    [BEAT_W-1:0] rel_last_row;
  logic    [ POS_W-1:0] rel_itop;
  logic    [ POS_W-1:0] rel_n;
  logic    [ POS_W-1:0] rel_punct;
  logic                 rel_ok;
  logic                 rel_discard;
  cw_ctx_t              rel_ctx;

  assign rel_start = !rel_active && !dec_owed && filled && e_avail && out_credit && rec_room;
  assign dec_ready = dec_owed;
  assign dec_take = dec_valid && dec_owed;
  assign take_ok = dec_ok && !rel_discard;
  assign discard = slot_ctx.discard;
  assign single = discard || (slot_last_row == '0);
  assign act_issue = rel_active && out_credit && !cor_hold;
  assign act_last = (rel_row == rel_last_row);
  assign issue = rel_start || act_issue;
  assign done = (rel_start && single) || (act_issue && act_last);
  assign itop0 = POS_W'(cw_n) + POS_W'(cw_pad) - POS_W'(1);

  // Row being issued: the first row at the start, else the active release's next row.
  assign cur_itop = rel_active ? rel_itop : itop0;
  assign cur_n = rel_active ? rel_n : POS_W'(cw_n);
  assign cur_punct = rel_active ? rel_punct : POS_W'(cw_punct);
  assign cur_row = rel_active ? rel_row[ROW_AW-1:0] : '0;

  always_comb begin : p_lane_vld
    for (int l = 0; l < P; l++) begin
      iss_lane_vld[l] = (rel_active || !discard) && (cur_itop < cur_n + POS_W'(l)) &&
          (cur_itop >= cur_punct + POS_W'(l));
    end
  end

  // The first row never knows its decision; later rows know it once it is taken.
  assign iss_sof = !rel_active;
  assign iss_eof = rel_active ? act_last : single;
  assign iss_known = rel_active && (!dec_owed || dec_take);
  assign iss_ok = dec_take ? take_ok : rel_ok;
  assign iss_ctx = rel_active ? rel_ctx : slot_ctx;
  assign rd_en = issue && (rel_active || !discard);
  assign rd_addr = RAM_AW'(rel_slot) * RAM_AW'(ROWS) + RAM_AW'(cur_row);
  assign erd_en = issue && !(iss_known && !iss_ok);
  assign erd_addr = ERAM_AW'(rel_area) * ERAM_AW'(ROWS) + ERAM_AW'(cur_row);

  // Status record, written when the decision is taken.
  always_comb begin : p_record
    rec_data               = '0;
    rec_data.cw_idx        = rel_ctx.cw_idx;
    rec_data.uncorrectable = rel_discard || !dec_ok;
    rec_data.reason        = rel_discard ? UNC_DISCARDED : dec_reason;
    rec_data.n_errors      = rel_discard ? '0 : 8'(dec_n_err);
    rec_data.n_erasures    = rel_discard ? '0 : 8'(dec_n_era);
  end
  assign rec_wr  = dec_take;
  assign rec_ctx = rel_ctx;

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
      if (done) begin
        rel_slot <= (rel_slot == SLOT_W'(N_SLOTS - 1)) ? '0 : rel_slot + SLOT_W'(1);
        rel_area <= (rel_area == AREA_W'(E_SLOTS - 1)) ? '0 : rel_area + AREA_W'(1);
      end
      if (rel_start) dec_owed <= 1'b1;
      else if (dec_take) dec_owed <= 1'b0;
    end
  end

  // Codeword values latched at the start (the slot table entry may be refilled meanwhile) and
  // the decision when it is taken.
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
    if (dec_take) rel_ok <= take_ok;
  end
endmodule
