// ers_fv_wrr_arb: proof harness of ers_wrr_arb, also simulated by tb_fv in Verilator.
// With weights held constant (an assumption; software changes them only between jobs), a
// requester that keeps its request is granted before the others have been accepted more than
// the sum of their weights (a weight of 0 counts as 1); the grant is one-hot or zero, goes only
// to a requester and is given whenever there is a request. Each property is one clocked
// expression.
module ers_fv_wrr_arb #(
    parameter int N = 3,
    parameter int WW = 2,
    localparam int WAIT_W = $clog2(N * (1 << WW) + 1)
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic [N-1:0]         req,
    input  logic [N-1:0][WW-1:0] weight,
    input  logic                 accept,
    output logic [N-1:0]         grant
);
  logic [N-1:0][WAIT_W-1:0] waited;
  logic [N-1:0][WAIT_W-1:0] bound;  // sum of the other requesters' weights
  logic [N-1:0][WW-1:0] weight_q;
  logic rst_q;

  ers_wrr_arb #(
      .N (N),
      .WW(WW)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .req   (req),
      .weight(weight),
      .accept(accept),
      .grant (grant)
  );

  always_ff @(posedge clk) begin
    rst_q    <= rst;
    weight_q <= weight;
  end

  m_weight_stable :
  assume property (@(posedge clk) rst || rst_q || weight == weight_q);

  always_comb begin
    for (int i = 0; i < N; i++) begin
      bound[i] = '0;
      for (int j = 0; j < N; j++) begin
        if (j != i) begin
          bound[i] = bound[i] + ((weight[j] == '0) ? WAIT_W'(1) : WAIT_W'(weight[j]));
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk) begin
      if (rst || !req[i] || (accept && grant[i])) begin
        waited[i] <= '0;
      end else if (accept && grant != '0 && waited[i] != '1) begin
        waited[i] <= waited[i] + WAIT_W'(1);
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk) rst || waited[i] <= bound[i]);
  end

  a_onehot0 :
  assert property (@(posedge clk) rst || (grant & (grant - N'(1))) == '0);
  a_grant_req :
  assert property (@(posedge clk) rst || (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) rst || req == '0 || grant != '0);
`ifdef FORMAL
  // Proof only: the first cycle is a reset cycle (registers start from any value).
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  m_reset_first :
  assume property (@(posedge clk) !fv_first || rst);
`endif
endmodule
