// fakeram7_256x32: simulation view of the ASAP7 single-port RAM macro of that name (256 words
// of 32 bits, no write mask) for the gate-level tests, on the behavioural model of
// ers_ram_sp_macro (a write when ce_in and we_in, else a read when ce_in; read latency one
// cycle).
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  ers_ram_sp_macro #(
      .MD(256),
      .MW(32)
  ) u_model (
      .clk    (clk),
      .ce     (ce_in),
      .we     (we_in),
      .addr   (addr_in),
      .wr_data(wd_in),
      .rd_data(rd_out)
  );
endmodule
