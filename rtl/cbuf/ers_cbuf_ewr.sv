// ers_cbuf_ewr: write side of the errata store (E_SLOTS codeword areas of ROWS rows, ring).
// Errata row b of a codeword is written to row b of its area, in the order the Chien search
// sends them (the fill order). lead counts the codewords whose rows are all written minus those
// whose release is done; it is negative when the release has passed codewords whose rows it
// did not need (discarded, or not ok) and whose rows have not come yet: at most N_SLOTS of them
// (may_pass), so that the count stays in range whatever the decisions' lead over the rows.
// An area is refilled behind its own release like a codeword slot: with lead = E_SLOTS the
// codeword being released holds the write area, and row w is written only once the release has
// read it (rel_row > w). row_avail tells the release that row rd_row of its codeword was written
// in an earlier cycle (a read in the cycle of the write would return the old word): the codeword
// is complete (lead > 0), or it is the one being written (lead = 0) and wr_row > rd_row.
// Latency: the RAM write is issued in the cycle of the errata handshake; the row is readable
// from the next cycle.
// Handshake: e_ready is a register, computed from the next write position, lead and release
// position (the release's next-state values).
module ers_cbuf_ewr
  import ers_pkg::*;
#(
    parameter int E_SLOTS = 2,
    parameter int N_SLOTS = 4,
    parameter int ROWS = 64,
    localparam int AREA_W = (E_SLOTS > 1) ? $clog2(E_SLOTS) : 1,
    localparam int RAM_AW = $clog2(E_SLOTS * ROWS),
    // lead lies in -N_SLOTS .. E_SLOTS + 1 (the bound checker asserts the range)
    localparam int LEAD_W = $clog2(N_SLOTS + E_SLOTS + 4) + 1
) (
    input  logic              clk,
    input  logic              rst,
    // errata rows (control fields of ers_errata_if; the values go to the RAM directly)
    input  logic              e_valid,
    output logic              e_ready,
    input  logic              e_last,
    // release progress
    input  logic              rel_done,       // the release's codeword is done
    input  logic              rel_active_nx,  // next-state value of rel_active
    input  logic [BEAT_W-1:0] rel_row_nx,     // next-state value of rel_row
    // errata RAM write port
    output logic              wr_en,
    output logic [RAM_AW-1:0] wr_addr,
    // errata row availability for the release
    input  logic [BEAT_W-1:0] rd_row,
    output logic              row_avail,
    output logic              may_pass        // the release may pass one more codeword
);
  logic        [AREA_W-1:0] wr_area;
  logic        [BEAT_W-1:0] wr_row;
  logic signed [LEAD_W-1:0] lead;
  logic        [AREA_W-1:0] wr_area_nx;
  logic        [BEAT_W-1:0] wr_row_nx;
  logic signed [LEAD_W-1:0] lead_nx;
  logic                     e_ready_nx;
  logic                     e_hs;

  assign e_hs = e_valid && e_ready;
  assign wr_en = e_hs;
  assign wr_addr = RAM_AW'(wr_area) * RAM_AW'(ROWS) + RAM_AW'(wr_row);
  assign row_avail = (lead > 0) || ((lead == 0) && (wr_row > rd_row));
  assign may_pass = (lead > -LEAD_W'(N_SLOTS));

  // Next write position and lead.
  always_comb begin : p_wr_next
    wr_area_nx = wr_area;
    wr_row_nx  = wr_row;
    if (e_hs && e_last) begin
      wr_area_nx = (wr_area == AREA_W'(E_SLOTS - 1)) ? '0 : wr_area + AREA_W'(1);
      wr_row_nx  = '0;
    end else if (e_hs) begin
      wr_row_nx = wr_row + BEAT_W'(1);
    end
    lead_nx = lead + LEAD_W'(e_hs && e_last) - LEAD_W'(rel_done);
  end

  // Next ready: the write area is free when fewer than E_SLOTS codewords ahead of the writer's
  // hold areas; with exactly E_SLOTS the one in release holds it and the writes stay behind its
  // read row.
  always_comb begin : p_ready_next
    e_ready_nx = (lead_nx < LEAD_W'(E_SLOTS)) ||
        ((lead_nx == LEAD_W'(E_SLOTS)) && rel_active_nx && (rel_row_nx > wr_row_nx));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_area <= '0;
      wr_row  <= '0;
      lead    <= '0;
      e_ready <= 1'b1;
    end else begin
      wr_area <= wr_area_nx;
      wr_row  <= wr_row_nx;
      lead    <= lead_nx;
      e_ready <= e_ready_nx;
    end
  end
endmodule
