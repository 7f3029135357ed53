// ers_dm_burst: length of the next AXI INCR burst of a command, and the address after it.
// blen = min(MAX_BURST, beats left to the end of the 4 KB page, beats left in the command),
// from the burst's start address (bus aligned, as page beat index) and the command's remaining
// beats. A burst never crosses the 4 KB boundary, so the next start is either inside the page
// (next_page_beat) or the first beat of the next page (page_carry, next_page_beat = 0).
// Combinational, no state: a page subtract, two compares and a page add.
module ers_dm_burst #(
    parameter int BEAT_LG = 4,  // log2 of bytes per beat
    parameter int MAX_BURST = 16,  // longest burst in beats
    parameter int REM_W = 29,  // width of the remaining-beat count
    localparam int PB_W = 12 - BEAT_LG  // width of the beat index inside a 4 KB page
) (
    input  logic [ PB_W-1:0] page_beat,       // start address bits 11:BEAT_LG
    input  logic [REM_W-1:0] rem,             // beats left in the command, at least 1
    output logic [      4:0] blen,            // burst length in beats, 1..MAX_BURST
    output logic [ PB_W-1:0] next_page_beat,  // page beat index after the burst
    output logic             page_carry       // the burst ends on the page boundary
);
  if (BEAT_LG < 0 || BEAT_LG > 7) begin : g_bad_param0
    $fatal(1, "ers_dm_burst: BEAT_LG out of range");
  end
  if (MAX_BURST < 1 || MAX_BURST > 16) begin : g_bad_param1
    $fatal(1, "ers_dm_burst: MAX_BURST must be 1..16");
  end
  if (REM_W < 5) begin : g_bad_param2
    $fatal(1, "ers_dm_burst: REM_W must be at least 5");
  end

  localparam logic [PB_W:0] PAGE_BEATS = (PB_W + 1)'(1) << PB_W;

  logic [PB_W:0] page_left;  // beats from the start address to the page end, 1..PAGE_BEATS
  logic [PB_W:0] page_sum;
  logic          rem_small;  // rem below MAX_BURST

  assign page_left = PAGE_BEATS - {1'b0, page_beat};
  assign rem_small = (rem < REM_W'(MAX_BURST));

  // The three limits; page_left and rem are compared only against MAX_BURST-sized values.
  always_comb begin
    blen = 5'(MAX_BURST);
    if (rem_small) blen = rem[4:0];
    if (page_left < (PB_W + 1)'(blen)) blen = page_left[4:0];
  end

  assign page_sum       = {1'b0, page_beat} + (PB_W + 1)'(blen);
  assign next_page_beat = page_sum[PB_W-1:0];
  assign page_carry     = page_sum[PB_W];
endmodule
