// ers_fork: eager valid/ready fork of one stream to N consumers that share its payload.
// Each branch holds valid until its own handshake; a branch that has taken the current beat is
// masked until every branch has taken it, then the source beat is retired (in_ready).
// Latency: zero cycles (payload is broadcast by the parent). in_ready depends combinationally on
// the branches' ready and the fork's own register, not on in_valid; each consumer must drive
// ready from a register, so the path is one AND of registered signals and no path runs from
// in_valid to in_ready. Branch valid never drops before its handshake.
module ers_fork #(
    parameter int N = 2
) (
    input  logic         clk,
    input  logic         rst,
    // source side
    input  logic         in_valid,
    output logic         in_ready,
    // branches
    output logic [N-1:0] out_valid,
    input  logic [N-1:0] out_ready
);
  logic [N-1:0] taken;  // branch already took the current beat
  logic [N-1:0] done;  // branch has taken the beat, now or earlier

  if (N < 2) begin : g_bad_n
    $fatal(1, "ers_fork: N must be at least 2");
  end

  assign out_valid = {N{in_valid}} & ~taken;
  assign done = taken | (out_valid & out_ready);
  // With in_valid high, taken | out_ready is done; with it low there is no handshake, so the
  // source's ready need not see its valid.
  assign in_ready = &(taken | out_ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      taken <= '0;
    end else if (in_valid && in_ready) begin
      taken <= '0;
    end else begin
      taken <= done;
    end
  end
endmodule
