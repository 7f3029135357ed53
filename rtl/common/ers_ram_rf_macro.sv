// ers_ram_rf_macro: one ASAP7 register-file macro (fakeregfile, one write and one read port).
// Read latency one cycle: rd_data holds the word at rd_addr of the previous cycle with rd_en;
// without rd_en the output is undefined (the caller keeps its own copy). A read of the address
// written in the same cycle is undefined at the macro; the model returns the old word.
// With ERS_ASAP7 defined (synthesis for ASAP7) the platform macro of shape MD x MW is used, with
// an all-ones write mask; otherwise the behavioural model below, of the same ports, is the
// simulation and elaboration view.
module ers_ram_rf_macro #(
    parameter int MD = 128,  // words: 32, 64 or 128
    parameter int MW = 64,  // bits per word: 46 with 32 words, else 64
    localparam int AW = $clog2(MD)
) (
    input  logic          clk,
    // write port
    input  logic          wr_en,
    input  logic [AW-1:0] wr_addr,
    input  logic [MW-1:0] wr_data,
    // read port
    input  logic          rd_en,
    input  logic [AW-1:0] rd_addr,
    output logic [MW-1:0] rd_data
);
  localparam logic [MW-1:0] MASK_ALL = '1;  // every bit of a written word is written

  if (!((MD == 32 && MW == 46) || (MD == 64 && MW == 64) || (MD == 128 && MW == 64)))
  begin : g_bad_param0
    $fatal(1, "ers_ram_rf_macro: no register-file macro of this shape");
  end

`ifdef ERS_ASAP7
  if (MD == 32) begin : g_rf32x46
    fakeregfile_32x46 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (MASK_ALL),
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end else if (MD == 64) begin : g_rf64x64
    fakeregfile_64x64 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (MASK_ALL),
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end else begin : g_rf128x64
    fakeregfile_128x64 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (MASK_ALL),
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end
`else
  // Behavioural model of the macro.
  logic [MW-1:0] mem[MD];
  logic [MW-1:0] unused_mask;

  assign unused_mask = MASK_ALL;

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end
`endif
endmodule
