// ers_fifo: synchronous FIFO of DEPTH entries of W bits, flop storage.
// Latency: a written entry is visible at the read side in the next cycle (no fall-through).
// Handshakes: write side wr_valid/wr_ready (wr_ready = not full, from registers); read side
// rd_valid/rd_ready (rd_valid = not empty, from registers). rd_data is the head entry, stable
// while rd_valid is high and rd_ready low. count is the number of stored entries.
module ers_fifo #(
    parameter int W = 8,
    parameter int DEPTH = 4,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst,
    // write side
    input  logic          wr_valid,
    output logic          wr_ready,
    input  logic [ W-1:0] wr_data,
    // read side
    output logic          rd_valid,
    input  logic          rd_ready,
    output logic [ W-1:0] rd_data,
    // fill level
    output logic [CW-1:0] count
);
  if (DEPTH < 1) begin : g_bad_param0
    $fatal(1, "ers_fifo: DEPTH must be at least 1");
  end
  if (W < 1) begin : g_bad_param1
    $fatal(1, "ers_fifo: W must be at least 1");
  end

  logic [W-1:0] mem[DEPTH];
  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;
  logic do_wr;
  logic do_rd;

  assign do_wr = wr_valid && wr_ready;
  assign do_rd = rd_valid && rd_ready;
  assign wr_ready = (count != CW'(DEPTH));
  assign rd_valid = (count != '0);
  assign rd_data = mem[rd_ptr];

  // Pointer wrap by compare: DEPTH need not be a power of two.
  function automatic logic [AW-1:0] ptr_next(input logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (do_wr) wr_ptr <= ptr_next(wr_ptr);
      if (do_rd) rd_ptr <= ptr_next(rd_ptr);
      if (do_wr && !do_rd) count <= count + CW'(1);
      else if (do_rd && !do_wr) count <= count - CW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (do_wr) mem[wr_ptr] <= wr_data;
  end
endmodule
