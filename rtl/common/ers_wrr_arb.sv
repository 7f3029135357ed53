// ers_wrr_arb: weighted round-robin arbiter over N requesters.
// Requester i may win up to weight[i] consecutive grants (weight 0 counts as 1) before the turn
// passes on; a requester that drops its request loses the rest of its turn. Grant is one-hot
// (or zero), combinational from req and registered state; accept marks that it was taken.
module ers_wrr_arb #(
    parameter int N  = 8,
    parameter int WW = 8
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic [N-1:0]         req,
    input  logic [N-1:0][WW-1:0] weight,
    input  logic                 accept,
    output logic [N-1:0]         grant
);
  logic [ N-1:0] rr_grant;
  logic          rr_accept;
  logic [ N-1:0] holder;  // requester whose turn is running (one-hot or zero)
  logic [WW-1:0] used;  // grants given in the running turn
  logic          hold;  // the running turn continues
  logic [WW-1:0] holder_weight;

  always_comb begin
    holder_weight = '0;
    for (int i = 0; i < N; i++) begin
      if (holder[i]) holder_weight = weight[i];
    end
  end

  assign hold = ((holder & req) != '0) && ((used + WW'(1)) < holder_weight);
  assign grant = hold ? holder : rr_grant;
  assign rr_accept = accept && !hold;

  ers_rr_arb #(
      .N(N)
  ) u_rr (
      .clk   (clk),
      .rst   (rst),
      .req   (req),
      .accept(rr_accept),
      .grant (rr_grant)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      holder <= '0;
      used   <= '0;
    end else if (accept && grant != '0) begin
      if (hold) begin
        used <= used + WW'(1);
      end else begin
        holder <= rr_grant;
        used   <= '0;
      end
    end else if ((holder & req) == '0) begin
      // The holder dropped its request: its turn ends even though no grant was accepted.
      holder <= '0;
      used   <= '0;
    end
  end
endmodule
