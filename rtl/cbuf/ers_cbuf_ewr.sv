// ers_cbuf_ewr: write side of the errata store: one area of ROWS rows per buffer slot, written
// at (e_slot, e_row); per area a written-row mask and a complete flag (last seen), in two banks
// so that the next occupant of a slot can send rows while the release of the slot's codeword
// runs. The owner of an area is the oldest codeword of the slot whose release is not done; a row
// is the owner's when its codeword identity (job slot, index) is the owner's (or the owner is not
// filled yet: nothing else can send), else the next occupant's. At the owner's release done its
// bank is cleared and the next bank becomes the owner's. Ordering: the next occupant is filled
// only behind the owner's release (two rows behind its read row, ers_cbuf_fill), and its rows
// come after its syndromes, so after the fork gave the fill every beat but the last: they land
// in rows the owner's release has read. The one exception is a one-beat codeword whose only beat
// the syndrome branch took while the owner had not started: that row waits in the early register
// and is written in the cycle after the owner's start (errata ready low for that cycle). A row
// of a codeword whose release is done (it needed no errata, or not these) is dropped; if its
// last row is still to come the slot keeps its identity (late) and drops its rows until then.
// Row availability for the release: rd_row written in an earlier cycle, or a later row of the
// owner written (a source sends a codeword's rows in ascending order, so a row it skipped is
// never sent afterwards), or the owner complete; a row not sent reads as zero (row_written low,
// no errata read).
// Latency: the RAM write in the cycle of the handshake (WR_STAGE: in the next cycle, from a
// register); the row readable from the next cycle (WR_STAGE: not in its RAM write cycle).
// Handshake: e_ready is a register, low only in the cycle of an early row's write.
module ers_cbuf_ewr
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int N_SLOTS = 4,
    parameter int ROWS = 64,
    parameter bit WR_STAGE = 1'b0,  // RAM write one cycle after the handshake
    localparam int SLOT_W = (N_SLOTS > 1) ? $clog2(N_SLOTS) : 1,
    localparam int RAM_AW = $clog2(N_SLOTS * ROWS),
    localparam int ROW_AW = $clog2(ROWS),
    localparam int ID_W = JOB_W + CW_IDX_W
) (
    input  logic                         clk,
    input  logic                         rst,
    // errata rows (ers_errata_if fields; e_slot from ctx.buf_slot, e_id from ctx.slot, cw_idx)
    input  logic                         e_valid,
    output logic                         e_ready,
    input  logic [ BEAT_W-1:0]           e_row,
    input  sym_t [      P-1:0]           e_val,
    input  logic                         e_last,
    input  logic [ SLOT_W-1:0]           e_slot,
    input  logic [   ID_W-1:0]           e_id,
    // fill: slots holding a filled codeword whose release has not started, and their identities
    input  logic [N_SLOTS-1:0]           held,
    input  logic [N_SLOTS-1:0][ID_W-1:0] held_id,
    // release of the oldest codeword (slot rel_slot; rel_id its identity, also in the start cycle)
    input  logic [ SLOT_W-1:0]           rel_slot,
    input  logic                         rel_start,
    input  logic                         rel_active,
    input  logic                         rel_done,
    input  logic [   ID_W-1:0]           rel_id,
    // errata RAM write port
    output logic                         wr_en,
    output logic [ RAM_AW-1:0]           wr_addr,
    output sym_t [      P-1:0]           wr_data,
    // availability of row rd_row of the oldest codeword, for the release
    input  logic [ BEAT_W-1:0]           rd_row,
    output logic                         row_written,  // written in an earlier cycle
    output logic                         row_avail,    // written, or the errata are complete
    output logic                         may_start     // no late codeword on the slot
);
  // areas: two banks of masks and complete flags; bank[s] is the owner's
  logic [1:0][N_SLOTS-1:0][ROWS-1:0] mask;
  logic [1:0][N_SLOTS-1:0][ROWS-1:0] mask_nx;
  logic [1:0][N_SLOTS-1:0] cmpl;
  logic [1:0][N_SLOTS-1:0] cmpl_nx;
  logic [N_SLOTS-1:0] bank;
  logic [N_SLOTS-1:0] bank_nx;
  // late codeword per slot: released, rows still to come (dropped)
  logic [N_SLOTS-1:0] late;
  logic [N_SLOTS-1:0] late_nx;
  logic [N_SLOTS-1:0][ID_W-1:0] late_id;
  // early row (next occupant's row 0 while the owner has not started)
  logic early_v;
  logic early_v_nx;
  logic [SLOT_W-1:0] early_slot;
  logic early_bank;
  logic early_last;
  sym_t [P-1:0] early_val;
  logic early_wr;
  logic e_ready_nx;
  // classification of the row taken now
  logic e_hs;
  logic [ROW_AW-1:0] e_r;
  logic rel_here;  // the slot's owner is the release's codeword
  logic busy_here;  // ... and has issued row 0 in an earlier cycle
  logic own_known;
  logic [ID_W-1:0] own_id;
  logic m_late;
  logic m_own;
  logic done_here;
  logic c_drop;  // row of a codeword whose release is done
  logic c_own;  // owner's row
  logic c_next;  // next occupant's row, behind the read row
  logic c_early;  // next occupant's row, owner not started
  logic own_cmpl_now;  // the releasing owner's errata are complete
  logic [ROWS-1:0] rows_above;  // rows at and above the release's read row
  logic row_final;  // the read row or a later one of the owner was written

  assign e_hs = e_valid && e_ready;
  assign e_r = e_row[ROW_AW-1:0];
  assign rel_here = (rel_start || rel_active) && (e_slot == rel_slot);
  assign busy_here = rel_active && (e_slot == rel_slot);
  assign own_known = rel_here || held[e_slot];
  assign own_id = rel_here ? rel_id : held_id[e_slot];
  assign m_late = late[e_slot] && (e_id == late_id[e_slot]);
  assign m_own = !own_known || (e_id == own_id);
  assign done_here = rel_done && (e_slot == rel_slot);
  assign c_drop = e_hs && (m_late || (m_own && done_here));
  assign c_own = e_hs && !m_late && m_own && !done_here;
  assign c_next = e_hs && !m_late && !m_own && busy_here;
  assign c_early = e_hs && !m_late && !m_own && !busy_here;
  assign early_wr = early_v && !e_ready;

  // RAM write: the row taken now, or the early row in its write cycle (no row is taken then).
  logic              w_en;
  logic [RAM_AW-1:0] w_addr;
  sym_t [     P-1:0] w_data;
  logic              pend_hit;  // the word the release reads now is being written

  assign w_en = c_own || c_next || early_wr;
  assign w_addr = early_wr ? RAM_AW'(early_slot) * RAM_AW'(ROWS) :
      RAM_AW'(e_slot) * RAM_AW'(ROWS) + RAM_AW'(e_r);
  assign w_data = early_wr ? early_val : e_val;

  if (WR_STAGE) begin : g_wr_stage
    // The write reaches the RAM one cycle later, from registers, so that the wrapper's parity
    // generation (its injection flip follows the write enable) is not behind the row's
    // classification, which waits for the release start and done of the same cycle through the
    // slot's mask select. The mask bit is set at the handshake as without the stage, so the
    // row is known from the next cycle; only the read of the word in its RAM write cycle is
    // held (pend_hit clears row_avail for that cycle: a row that needs its errata then waits one
    // cycle, a row that needs none reads no errata word).
    logic              wq_v;
    logic [RAM_AW-1:0] wq_addr;
    sym_t [     P-1:0] wq_data;
    logic [RAM_AW-1:0] rd_addr;

    always_ff @(posedge clk) begin
      if (rst) wq_v <= 1'b0;
      else wq_v <= w_en;
    end

    always_ff @(posedge clk) begin
      if (w_en) begin
        wq_addr <= w_addr;
        wq_data <= w_data;
      end
    end

    assign rd_addr  = RAM_AW'(rel_slot) * RAM_AW'(ROWS) + RAM_AW'(rd_row[ROW_AW-1:0]);
    assign pend_hit = wq_v && (wq_addr == rd_addr);
    assign wr_en    = wq_v;
    assign wr_addr  = wq_addr;
    assign wr_data  = wq_data;
  end else begin : g_wr_now
    assign pend_hit = 1'b0;
    assign wr_en    = w_en;
    assign wr_addr  = w_addr;
    assign wr_data  = w_data;
  end

  assign row_written = mask[bank[rel_slot]][rel_slot][rd_row[ROW_AW-1:0]];
  // Rows lie below ROWS (the source's row and the release row): the upper bits are zero.
  logic unused_row_msb;
  assign unused_row_msb = ^{e_row, rd_row};
  // Rows at and above rd_row: one of them written means rd_row is final.
  always_comb begin : p_rows_above
    for (int r = 0; r < ROWS; r++) begin
      rows_above[r] = (ROW_AW'(r) >= rd_row[ROW_AW-1:0]);
    end
  end
  assign row_final = |(mask[bank[rel_slot]][rel_slot] & rows_above);
  assign row_avail = (row_final || cmpl[bank[rel_slot]][rel_slot]) && !pend_hit;
  assign may_start = !late[rel_slot];

  // The release's owner is complete at its done if its last row came before or comes now.
  assign own_cmpl_now = cmpl[bank[rel_slot]][rel_slot] ||
      (c_drop && !m_late && e_last && (e_slot == rel_slot));

  // Next masks and complete flags: the owner's bank cleared at its release done, rows set.
  always_comb begin : p_area_next
    mask_nx = mask;
    cmpl_nx = cmpl;
    bank_nx = bank;
    if (rel_done) begin
      mask_nx[bank[rel_slot]][rel_slot] = '0;
      cmpl_nx[bank[rel_slot]][rel_slot] = 1'b0;
      bank_nx[rel_slot] = !bank[rel_slot];
    end
    if (c_own) begin
      mask_nx[bank[e_slot]][e_slot][e_r] = 1'b1;
      if (e_last) cmpl_nx[bank[e_slot]][e_slot] = 1'b1;
    end
    if (c_next) begin
      mask_nx[!bank[e_slot]][e_slot][e_r] = 1'b1;
      if (e_last) cmpl_nx[!bank[e_slot]][e_slot] = 1'b1;
    end
    if (early_wr) begin
      mask_nx[early_bank][early_slot][0] = 1'b1;
      if (early_last) cmpl_nx[early_bank][early_slot] = 1'b1;
    end
  end

  // Next late flags: set at a release done with rows still to come, cleared by the last one.
  always_comb begin : p_late_next
    late_nx = late;
    if (c_drop && m_late && e_last) late_nx[e_slot] = 1'b0;
    if (rel_done && !own_cmpl_now) late_nx[rel_slot] = 1'b1;
  end

  // Next early row state and ready: the write cycle follows the owner's start.
  always_comb begin : p_early_next
    early_v_nx = (early_v && !early_wr) || c_early;
    e_ready_nx = !(early_v_nx && rel_start && (rel_slot == (c_early ? e_slot : early_slot)));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mask    <= '0;
      cmpl    <= '0;
      bank    <= '0;
      late    <= '0;
      early_v <= 1'b0;
      e_ready <= 1'b1;
    end else begin
      mask    <= mask_nx;
      cmpl    <= cmpl_nx;
      bank    <= bank_nx;
      late    <= late_nx;
      early_v <= early_v_nx;
      e_ready <= e_ready_nx;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_done && !own_cmpl_now) late_id[rel_slot] <= rel_id;
    if (c_early) begin
      early_slot <= e_slot;
      early_bank <= !bank[e_slot];
      early_last <= e_last;
      early_val  <= e_val;
    end
  end
endmodule
