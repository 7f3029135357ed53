// ers_cbuf_ewr: write side of the errata store (E_SLOTS codeword areas of ROWS rows, ring).
// Errata row b of a codeword is written to row b of its area, in the order the Chien search
// sends them (the fill order). An area is refilled behind its own release like a codeword slot:
// with every area held, row w is written only once the release has read it (rel_row > w).
// avail tells the release that the oldest unreleased codeword has all its errata rows: either a
// completed codeword is waiting, or its last row is written in this cycle and is not row 0 (a
// read of row 0 in the cycle it is written would return the old word).
// Latency: the RAM write is issued in the cycle of the errata handshake.
// Handshake: e_ready is a register, computed from the next write position, area occupancy and
// release position (the release's next-state values).
module ers_cbuf_ewr
  import ers_pkg::*;
#(
    parameter int E_SLOTS = 2,
    parameter int ROWS = 64,
    localparam int AREA_W = (E_SLOTS > 1) ? $clog2(E_SLOTS) : 1,
    localparam int RAM_AW = $clog2(E_SLOTS * ROWS)
) (
    input  logic              clk,
    input  logic              rst,
    // errata rows (control fields of ers_errata_if; the values go to the RAM directly)
    input  logic              e_valid,
    output logic              e_ready,
    input  logic              e_last,
    // release progress
    input  logic              rel_start,
    input  logic              rel_active_nx,  // next-state value of rel_active
    input  logic [BEAT_W-1:0] rel_row_nx,     // next-state value of rel_row
    // errata RAM write port
    output logic              wr_en,
    output logic [RAM_AW-1:0] wr_addr,
    // the oldest unreleased codeword has all its errata rows (see above)
    output logic              avail
);
  localparam int DONE_W = $clog2(E_SLOTS + 2);

  logic [AREA_W-1:0] wr_area;
  logic [BEAT_W-1:0] wr_row;
  logic [DONE_W-1:0] done;  // codewords with all errata rows whose release has not started
  logic [AREA_W-1:0] wr_area_nx;
  logic [BEAT_W-1:0] wr_row_nx;
  logic [DONE_W-1:0] done_nx;
  logic [DONE_W-1:0] held_nx;
  logic              e_ready_nx;
  logic              e_hs;

  assign e_hs = e_valid && e_ready;
  assign wr_en = e_hs;
  assign wr_addr = RAM_AW'(wr_area) * RAM_AW'(ROWS) + RAM_AW'(wr_row);
  assign avail = (done != '0) || (e_hs && e_last && (wr_row != '0));

  // Next write position and occupancy.
  always_comb begin : p_wr_next
    wr_area_nx = wr_area;
    wr_row_nx  = wr_row;
    if (e_hs && e_last) begin
      wr_area_nx = (wr_area == AREA_W'(E_SLOTS - 1)) ? '0 : wr_area + AREA_W'(1);
      wr_row_nx  = '0;
    end else if (e_hs) begin
      wr_row_nx = wr_row + BEAT_W'(1);
    end
    done_nx = done + DONE_W'(e_hs && e_last) - DONE_W'(rel_start);
  end

  // Next ready: an area is free when fewer than E_SLOTS codewords hold areas; with exactly
  // E_SLOTS the oldest (in release) holds the write area and the writes stay behind its read row.
  always_comb begin : p_ready_next
    held_nx = done_nx + DONE_W'(rel_active_nx);
    e_ready_nx = (held_nx < DONE_W'(E_SLOTS)) ||
        ((held_nx == DONE_W'(E_SLOTS)) && rel_active_nx && (rel_row_nx > wr_row_nx));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_area <= '0;
      wr_row  <= '0;
      done    <= '0;
      e_ready <= 1'b1;
    end else begin
      wr_area <= wr_area_nx;
      wr_row  <= wr_row_nx;
      done    <= done_nx;
      e_ready <= e_ready_nx;
    end
  end
endmodule
