// ers_ram_1p: technology wrapper of a synchronous single-port RAM.
// One access per cycle: a write when en and we, else a read when en; read latency one cycle
// (rd_data holds the word read in the previous cycle). No reset, no initial contents.
// Arrays over 4,096 bits map to the platform's single-port macros in the layout flow; this
// behavioural model is the simulation and elaboration view.
module ers_ram_1p #(
    parameter int W = 32,
    parameter int DEPTH = 64,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic          clk,
    input  logic          en,
    input  logic          we,
    input  logic [AW-1:0] addr,
    input  logic [ W-1:0] wr_data,
    output logic [ W-1:0] rd_data
);
  if (DEPTH < 2) begin : g_bad_param0
    $fatal(1, "ers_ram_1p: DEPTH must be at least 2");
  end

  logic [W-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en && we) mem[addr] <= wr_data;
  end

  always_ff @(posedge clk) begin
    if (en && !we) rd_data <= mem[addr];
  end
endmodule
