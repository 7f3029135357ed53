// ers_rr_arb: round-robin arbiter over N requesters.
// Combinational grant (one-hot, or zero when no request) from req and the registered priority
// pointer; the pointer moves past the granted requester when accept is high (the grant was
// taken). Latency: zero cycles from req to grant.
module ers_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst,
    input  logic [N-1:0] req,
    input  logic         accept,
    output logic [N-1:0] grant
);
  if (N < 1) begin : g_bad_param0
    $fatal(1, "ers_rr_arb: N must be at least 1");
  end

  // mask[i] is high for requesters at or after the pointer: they win over the others.
  logic [N-1:0] mask;
  logic [N-1:0] req_hi;
  logic [N-1:0] grant_hi;
  logic [N-1:0] grant_lo;

  assign req_hi = req & mask;

  // Lowest set bit of a vector.
  function automatic logic [N-1:0] lowest(input logic [N-1:0] v);
    return v & (~v + N'(1));
  endfunction

  assign grant_hi = lowest(req_hi);
  assign grant_lo = lowest(req);
  assign grant = (req_hi != '0) ? grant_hi : grant_lo;

  // After a grant at position g, the mask covers positions above g.
  always_ff @(posedge clk) begin
    if (rst) begin
      mask <= '1;
    end else if (accept && grant != '0) begin
      mask <= ~((grant << 1) - N'(1)) & ~grant;
      if (grant[N-1]) mask <= '1;
    end
  end
endmodule
