// ers_ram_1r1w: technology wrapper of a synchronous RAM with one write and one read port.
// Read latency one cycle: rd_data holds the word at rd_addr of the previous cycle with rd_en.
// A read of the address written in the same cycle returns the old word. No reset, no initial
// contents: the users never read a word they have not written.
// Arrays over 4,096 bits map to the platform's register-file macros in the layout flow; this
// behavioural model is the simulation and elaboration view.
module ers_ram_1r1w #(
    parameter int W = 32,
    parameter int DEPTH = 64,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic          clk,
    // write port
    input  logic          wr_en,
    input  logic [AW-1:0] wr_addr,
    input  logic [ W-1:0] wr_data,
    // read port
    input  logic          rd_en,
    input  logic [AW-1:0] rd_addr,
    output logic [ W-1:0] rd_data
);
  if (DEPTH < 2) begin : g_bad_param0
    $fatal(1, "ers_ram_1r1w: DEPTH must be at least 2");
  end

  logic [W-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end
endmodule
