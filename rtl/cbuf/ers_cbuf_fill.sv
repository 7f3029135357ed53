// ers_cbuf_fill: fill side of the codeword buffer: slot ring, write address, slot table.
// Codewords take the N_SLOTS slots in ring order; beat b of a codeword is written to row b of
// its slot (arrival order). A slot is refilled behind its own release: while the previous
// occupant of the fill slot is being released, row w may be written only once the release has
// read rows w and w+1 (rel_row > w+1); a fill never enters a slot whose occupant has not started
// its release. The margin of one row keeps the errata of the new occupant behind the read row:
// the syndrome branch of the fork takes a codeword's last beat only after the fill took the one
// before it, so by then the release has read every row of the new codeword (ers_cbuf_ewr).
// This fill counter is the buffer's slot authority (ctx.buf_slot of the packer must equal it).
// The slot table keeps each codeword's context and last row index, both from its last beat: the
// discard and last-codeword flags may rise within a codeword and hold from its eof beat.
// Latency: the RAM write is issued in the cycle of the in handshake.
// Handshake: in_ready is a register, computed from the next fill position, slot occupancy and
// release position (the release's next-state values), as the decode stream reaches the buffer
// through an eager fork whose ready is the AND of registered branch readies.
module ers_cbuf_fill
  import ers_pkg::*;
#(
    parameter int N_SLOTS = 4,
    parameter int ROWS = 64,
    localparam int SLOT_W = (N_SLOTS > 1) ? $clog2(N_SLOTS) : 1,
    localparam int RAM_AW = $clog2(N_SLOTS * ROWS),
    localparam int ID_W = JOB_W + CW_IDX_W
) (
    input logic clk,
    input logic rst,
    // fill stream (control fields of ers_sym_if; the symbols go to the RAM directly)
    input logic in_valid,
    output logic in_ready,
    input logic in_eof,
    input cw_ctx_t in_ctx,
    // release progress
    input logic rel_start,  // release of the oldest filled codeword starts
    input logic rel_active_nx,  // next-state value of rel_active
    input logic [BEAT_W-1:0] rel_row_nx,  // next-state value of rel_row
    // codeword RAM write port
    output logic wr_en,
    output logic [RAM_AW-1:0] wr_addr,
    // filled codewords and the slot table
    output logic filled,  // the oldest unreleased codeword is filled
    input logic [SLOT_W-1:0] tbl_slot,
    output cw_ctx_t tbl_ctx,
    output logic [BEAT_W-1:0] tbl_last_row,
    // per slot: filled and its release not started; the codeword's identity (job slot, index)
    output logic [N_SLOTS-1:0] held,
    output logic [N_SLOTS-1:0][ID_W-1:0] held_id
);
  localparam int OCC_W = $clog2(N_SLOTS + 2);

  logic    [ SLOT_W-1:0]             fill_slot;
  logic    [ BEAT_W-1:0]             fill_row;
  logic    [  OCC_W-1:0]             occ;  // filled codewords whose release has not started
  logic    [ SLOT_W-1:0]             fill_slot_nx;
  logic    [ BEAT_W-1:0]             fill_row_nx;
  logic    [  OCC_W-1:0]             occ_nx;
  logic    [  OCC_W-1:0]             held_nx;  // slots held by codewords other than the fill's
  logic                              in_ready_nx;
  logic                              fill_hs;
  cw_ctx_t [N_SLOTS-1:0]             ctx_tbl;
  logic    [N_SLOTS-1:0][BEAT_W-1:0] last_tbl;

  assign fill_hs = in_valid && in_ready;
  assign wr_en = fill_hs;
  assign wr_addr = RAM_AW'(fill_slot) * RAM_AW'(ROWS) + RAM_AW'(fill_row);
  assign filled = (occ != '0);
  assign tbl_ctx = ctx_tbl[tbl_slot];
  assign tbl_last_row = last_tbl[tbl_slot];

  function automatic logic [SLOT_W-1:0] slot_next(input logic [SLOT_W-1:0] s);
    return (s == SLOT_W'(N_SLOTS - 1)) ? '0 : s + SLOT_W'(1);
  endfunction

  // Next fill position and occupancy.
  always_comb begin : p_fill_next
    fill_slot_nx = fill_slot;
    fill_row_nx  = fill_row;
    if (fill_hs && in_eof) begin
      fill_slot_nx = slot_next(fill_slot);
      fill_row_nx  = '0;
    end else if (fill_hs) begin
      fill_row_nx = fill_row + BEAT_W'(1);
    end
    occ_nx = occ + OCC_W'(fill_hs && in_eof) - OCC_W'(rel_start);
  end

  // Next ready: the fill slot is free when fewer than N_SLOTS codewords hold slots; with exactly
  // N_SLOTS the oldest (in release) holds the fill slot and the fill stays behind its read row.
  always_comb begin : p_ready_next
    held_nx = occ_nx + OCC_W'(rel_active_nx);
    in_ready_nx = (held_nx < OCC_W'(N_SLOTS)) ||
        ((held_nx == OCC_W'(N_SLOTS)) && rel_active_nx &&
         (rel_row_nx > fill_row_nx + BEAT_W'(1)));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_slot <= '0;
      fill_row  <= '0;
      occ       <= '0;
      in_ready  <= 1'b1;
    end else begin
      fill_slot <= fill_slot_nx;
      fill_row  <= fill_row_nx;
      occ       <= occ_nx;
      in_ready  <= in_ready_nx;
    end
  end

  // Held slots: set by the last beat, cleared by the release start.
  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      if (rel_start) held[tbl_slot] <= 1'b0;
      if (fill_hs && in_eof) held[fill_slot] <= 1'b1;
    end
  end

  for (genvar s = 0; s < N_SLOTS; s++) begin : g_id
    assign held_id[s] = {ctx_tbl[s].slot, ctx_tbl[s].cw_idx};
  end

  // Slot table: context and last row index from the last beat.
  always_ff @(posedge clk) begin
    if (fill_hs && in_eof) begin
      ctx_tbl[fill_slot]  <= in_ctx;
      last_tbl[fill_slot] <= fill_row;
    end
  end
endmodule
