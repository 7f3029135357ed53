// ers_dm_rd_list: in-order list of the reorder-buffer entries of one read stream.
// An entry (a burst slot, or a dummy closing a cut command) is pushed when its burst is
// scheduled, is filled in order by the R channel (AXI returns bursts of one ID in order) and is
// read in order by the consumer. Three pointers walk one circular array: push, fill and read;
// fill never passes push and read never passes fill beat-wise (the caller checks both).
// count = entries pushed and not yet read; unfilled = entries pushed and not yet filled.
// Latency: a pushed entry is visible at the fill and read heads in the next cycle.
module ers_dm_rd_list #(
    parameter int DEPTH = 4,  // entries, at least 1
    parameter int W = 8,  // entry width
    localparam int PW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst,
    // push side (scheduler)
    input  logic          push,
    input  logic [ W-1:0] push_entry,
    // fill head (R channel)
    output logic [ W-1:0] fill_entry,
    input  logic          fill_adv,
    // read head (consumer)
    output logic [ W-1:0] rd_entry,
    input  logic          rd_adv,
    // occupancy
    output logic [CW-1:0] count,
    output logic [CW-1:0] unfilled
);
  if (DEPTH < 1) begin : g_bad_param0
    $fatal(1, "ers_dm_rd_list: DEPTH must be at least 1");
  end

  logic [W-1:0] mem[DEPTH];
  logic [PW-1:0] push_ptr;
  logic [PW-1:0] fill_ptr;
  logic [PW-1:0] rd_ptr;

  // Pointer wrap by compare: DEPTH need not be a power of two.
  function automatic logic [PW-1:0] ptr_next(input logic [PW-1:0] ptr);
    return (ptr == PW'(DEPTH - 1)) ? '0 : ptr + PW'(1);
  endfunction

  assign fill_entry = mem[fill_ptr];
  assign rd_entry   = mem[rd_ptr];

  always_ff @(posedge clk) begin
    if (rst) begin
      push_ptr <= '0;
      fill_ptr <= '0;
      rd_ptr   <= '0;
      count    <= '0;
      unfilled <= '0;
    end else begin
      if (push) push_ptr <= ptr_next(push_ptr);
      if (fill_adv) fill_ptr <= ptr_next(fill_ptr);
      if (rd_adv) rd_ptr <= ptr_next(rd_ptr);
      count    <= count + CW'(push) - CW'(rd_adv);
      unfilled <= unfilled + CW'(push) - CW'(fill_adv);
    end
  end

  always_ff @(posedge clk) begin
    if (push) mem[push_ptr] <= push_entry;
  end
endmodule
