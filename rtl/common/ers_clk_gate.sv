// ers_clk_gate: technology wrapper of an integrated clock gate.
// clk_out follows clk while en (or test_en) was high at the last falling edge of clk; the
// enable is captured while clk is low, so clk_out has no glitch. With ERS_ASAP7 defined the
// platform's ICG cell is used; otherwise this latch model is the simulation view.
module ers_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_out
);
`ifdef ERS_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(clk_out)
  );
`else
  logic en_latched;

  always_latch begin
    if (!clk) en_latched = en || test_en;
  end

  assign clk_out = clk && en_latched;
`endif
endmodule
