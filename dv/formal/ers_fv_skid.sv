// ers_fv_skid: proof harness of ers_skid, also simulated by tb_fv in Verilator.
// The producer numbers its beats (in_data is the count of accepted input beats, modulo 2^W),
// so that order, loss and duplication show as an output beat whose data is not the count of
// taken output beats. Every property is one clocked expression (SymbiYosys and Verilator).
module ers_fv_skid #(
    parameter int W = 3
) (
    input  logic         clk,
    input  logic         rst,
    // input side
    input  logic         in_valid,
    input  logic [W-1:0] in_data,
    output logic         in_ready,
    // output side
    input  logic         out_ready,
    output logic         out_valid,
    output logic [W-1:0] out_data
);
  logic [W-1:0] in_seq;
  logic [W-1:0] out_seq;
  logic rst_q;
  logic held_q;  // output offered and not taken in the previous cycle
  logic [W-1:0] out_data_q;
  logic [W-1:0] backlog;

  ers_skid #(
      .W(W)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      in_seq  <= '0;
      out_seq <= '0;
    end else begin
      if (in_valid && in_ready) in_seq <= in_seq + W'(1);
      if (out_valid && out_ready) out_seq <= out_seq + W'(1);
    end
  end

  always_ff @(posedge clk) begin
    rst_q      <= rst;
    held_q     <= out_valid && !out_ready;
    out_data_q <= out_data;
  end

  assign backlog = in_seq - out_seq;

  m_numbered :
  assume property (@(posedge clk) in_data == in_seq);

  a_backlog_two :
  assert property (@(posedge clk) rst || backlog <= W'(2));
  a_valid_backlog :
  assert property (@(posedge clk) rst || out_valid == (backlog != '0));
  a_ready_backlog :
  assert property (@(posedge clk) rst || in_ready == (backlog < W'(2)));
  a_order :
  assert property (@(posedge clk) rst || !out_valid || out_data == out_seq);
  a_hold :
  assert property (@(posedge clk) rst || rst_q || !held_q || (out_valid && out_data == out_data_q));
`ifdef FORMAL
  // Proof only: the first cycle is a reset cycle (registers start from any value).
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  m_reset_first :
  assume property (@(posedge clk) !fv_first || rst);
`endif
endmodule
