// ers_fv_rr_arb: proof harness of ers_rr_arb, also simulated by tb_fv in Verilator.
// Properties: the grant is one-hot or zero, goes only to a requester, is given whenever there
// is a request, and a requester that keeps its request is granted before N-1 grants to others
// have been accepted (bounded waiting). Each property is one clocked expression.
module ers_fv_rr_arb #(
    parameter int N = 3,
    localparam int WAIT_W = $clog2(N + 1)
) (
    input  logic         clk,
    input  logic         rst,
    input  logic [N-1:0] req,
    input  logic         accept,
    output logic [N-1:0] grant
);
  // Accepted grants to others while requester i has been waiting.
  logic [N-1:0][WAIT_W-1:0] waited;

  ers_rr_arb #(
      .N(N)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .req   (req),
      .accept(accept),
      .grant (grant)
  );

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk) begin
      if (rst || !req[i] || (accept && grant[i])) begin
        waited[i] <= '0;
      end else if (accept && grant != '0 && waited[i] != '1) begin
        waited[i] <= waited[i] + WAIT_W'(1);
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk) rst || waited[i] <= WAIT_W'(N - 1));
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
