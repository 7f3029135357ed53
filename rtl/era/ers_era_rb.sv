// ers_era_rb: root buffer of the erasure unit, a circular store of NRB = RB_ROWS*P erasure
// locators in flops. Entry e lives in bank e mod P, row e div P, so that the up to P positions
// of one beat, compacted to consecutive entries, land in P different banks: one write port per
// bank. Two read ports by entry index serve the locator build (two roots per cycle).
// Latency: a write is visible to the reads in the next cycle; reads are combinational.
// Handshakes: none; the capture stage and the reader keep the occupancy (no overwrite of an
// unread entry, no read of an unwritten one).
module ers_era_rb
  import ers_pkg::*;
#(
    parameter  int P       = 16,
    parameter  int RB_ROWS = 5,
    localparam int LANE_W  = $clog2(P),
    localparam int ROW_W   = (RB_ROWS > 1) ? $clog2(RB_ROWS) : 1,
    localparam int RB_AW   = LANE_W + ROW_W
) (
    input  logic                        clk,
    // write ports, one per bank
    input  logic [    P-1:0]            we,
    input  logic [    P-1:0][ROW_W-1:0] wrow,
    input  logic [    P-1:0][SYM_W-1:0] wdata,
    // read ports
    input  logic [RB_AW-1:0]            ra0,
    input  logic [RB_AW-1:0]            ra1,
    output sym_t                        rd0,
    output sym_t                        rd1
);
  if (P < 2 || (1 << LANE_W) != P) begin : g_bad_p
    $fatal(1, "ers_era_rb: P must be a power of two, at least 2");
  end

  logic [RB_ROWS-1:0][P-1:0][SYM_W-1:0] mem;

  always_ff @(posedge clk) begin
    for (int b = 0; b < P; b++) begin
      for (int r = 0; r < RB_ROWS; r++) begin
        if (we[b] && wrow[b] == ROW_W'(r)) mem[r][b] <= wdata[b];
      end
    end
  end

  assign rd0 = mem[ra0[RB_AW-1:LANE_W]][ra0[LANE_W-1:0]];
  assign rd1 = mem[ra1[RB_AW-1:LANE_W]][ra1[LANE_W-1:0]];
endmodule
