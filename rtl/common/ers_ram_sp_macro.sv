// ers_ram_sp_macro: one ASAP7 single-port RAM macro (fakeram7_256x32, no write mask).
// One access per cycle: a write when ce and we, else a read when ce; read latency one cycle;
// without a read the output is undefined (the caller keeps its own copy).
// With ERS_ASAP7 defined (synthesis for ASAP7) the platform macro is used; otherwise the
// behavioural model below, of the same ports, is the simulation and elaboration view.
module ers_ram_sp_macro #(
    parameter int MD = 256,  // words
    parameter int MW = 32,  // bits per word
    localparam int AW = $clog2(MD)
) (
    input  logic          clk,
    input  logic          ce,
    input  logic          we,
    input  logic [AW-1:0] addr,
    input  logic [MW-1:0] wr_data,
    output logic [MW-1:0] rd_data
);
  if (MD != 256 || MW != 32) begin : g_bad_param0
    $fatal(1, "ers_ram_sp_macro: no single-port macro of this shape");
  end

`ifdef ERS_ASAP7
  fakeram7_256x32 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wr_data),
      .rd_out (rd_data)
  );
`else
  // Behavioural model of the macro.
  logic [MW-1:0] mem[MD];

  always_ff @(posedge clk) begin
    if (ce && we) mem[addr] <= wr_data;
  end

  always_ff @(posedge clk) begin
    if (ce && !we) rd_data <= mem[addr];
  end
`endif
endmodule
