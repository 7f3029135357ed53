// ers_fv_fifo: proof harness of ers_fifo, also simulated by tb_fv in Verilator.
// The writer numbers its entries (wr_data is the count of accepted writes, modulo 2^W, an
// assumption here and what tb_fv drives), so that order, loss and duplication show as a read
// whose data is not the count of accepted reads. Every property is one clocked expression, the
// form that both SymbiYosys (through read_slang) and Verilator check.
module ers_fv_fifo #(
    parameter int W = 3,
    parameter int DEPTH = 3,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst,
    // write side: valid from the environment, data numbered by the harness
    input  logic          wr_valid,
    input  logic [ W-1:0] wr_data,
    output logic          wr_ready,
    // read side
    input  logic          rd_ready,
    output logic          rd_valid,
    output logic [ W-1:0] rd_data,
    output logic [CW-1:0] count
);
  if (DEPTH >= (1 << W)) begin : g_bad_param
    $fatal(1, "ers_fv_fifo: W too narrow to number DEPTH entries");
  end

  logic [W-1:0] wr_seq;  // accepted writes, modulo 2^W
  logic [W-1:0] rd_seq;  // accepted reads, modulo 2^W
  logic rst_q;
  logic [CW-1:0] count_q;
  logic wr_fire_q;
  logic rd_fire_q;

  ers_fifo #(
      .W    (W),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .count   (count)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_seq <= '0;
      rd_seq <= '0;
    end else begin
      if (wr_valid && wr_ready) wr_seq <= wr_seq + W'(1);
      if (rd_valid && rd_ready) rd_seq <= rd_seq + W'(1);
    end
  end

  always_ff @(posedge clk) begin
    rst_q     <= rst;
    count_q   <= count;
    wr_fire_q <= wr_valid && wr_ready;
    rd_fire_q <= rd_valid && rd_ready;
  end

  m_numbered :
  assume property (@(posedge clk) wr_data == wr_seq);

  a_count_range :
  assert property (@(posedge clk) rst || count <= CW'(DEPTH));
  a_ready_not_full :
  assert property (@(posedge clk) rst || wr_ready == (count != CW'(DEPTH)));
  a_valid_not_empty :
  assert property (@(posedge clk) rst || rd_valid == (count != '0));
  a_count_step :
  assert property (@(posedge clk) rst || rst_q ||
                   count == count_q + CW'(wr_fire_q) - CW'(rd_fire_q));
  a_count_is_backlog :
  assert property (@(posedge clk) rst || W'(count) == W'(wr_seq - rd_seq));
  a_order :
  assert property (@(posedge clk) rst || !rd_valid || rd_data == rd_seq);
`ifdef FORMAL
  // Proof only: the first cycle is a reset cycle (registers start from any value).
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  m_reset_first :
  assume property (@(posedge clk) !fv_first || rst);
`endif
endmodule
