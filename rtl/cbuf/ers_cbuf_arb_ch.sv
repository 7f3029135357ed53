// ers_cbuf_arb_ch: one channel of ers_cbuf_arb: two valid/ready inputs merged into one output
// register, round robin per transfer. Each input has a one-entry hold register: in_ready[i] is
// high while it is empty. A transfer taken from input i goes into the output register when that
// register is free (empty or drained in this cycle) and i wins, else into hold[i]. The output
// register loads from the candidates of the two inputs (hold[i] if full, else the transfer taken
// now); with both candidates present the input not served last wins (last_src), so under
// contention the inputs alternate and none waits more than one output transfer. A held transfer
// is never passed by a later one of its own input, so each input's order is kept.
// Latency: one cycle from the input handshake to out_valid when the output drains.
// Throughput: one transfer a cycle at the output; either input alone at one a cycle.
// Handshakes: in_ready and out_valid are registers; out_data is a register.
module ers_cbuf_arb_ch #(
    parameter int W = 8
) (
    input  logic                clk,
    input  logic                rst,
    // inputs (0 and 1)
    input  logic [  1:0]        in_valid,
    output logic [  1:0]        in_ready,
    input  logic [  1:0][W-1:0] in_data,
    // merged output
    output logic                out_valid,
    input  logic                out_ready,
    output logic [W-1:0]        out_data
);
  logic [1:0]        hold_v;
  logic [1:0]        hold_v_nx;
  logic [1:0][W-1:0] hold_d;
  logic [1:0]        take;  // input handshake
  logic [1:0]        cand;  // input has a transfer for the output register
  logic [1:0][W-1:0] cand_d;
  logic              out_free;
  logic [1:0]        win;  // one-hot: the candidate loaded into the output register
  logic              last_src;  // input served last under contention
  logic              out_valid_nx;

  assign take = in_valid & in_ready;
  assign in_ready = ~hold_v;
  assign out_free = !out_valid || out_ready;

  always_comb begin : p_cand
    for (int i = 0; i < 2; i++) begin
      cand[i]   = hold_v[i] || take[i];
      cand_d[i] = hold_v[i] ? hold_d[i] : in_data[i];
    end
  end

  // Winner: the only candidate, or with two the input not served last.
  always_comb begin : p_win
    win = 2'b00;
    if (out_free) begin
      if (cand == 2'b11) win = last_src ? 2'b01 : 2'b10;
      else win = cand;
    end
  end

  // Next hold state: a winner's hold empties; a transfer taken now that does not win is held.
  always_comb begin : p_hold_next
    for (int i = 0; i < 2; i++) begin
      hold_v_nx[i] = (hold_v[i] && !win[i]) || (take[i] && !win[i]);
    end
    out_valid_nx = (out_valid && !out_ready) || (win != 2'b00);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_v    <= '0;
      out_valid <= 1'b0;
      last_src  <= 1'b1;
    end else begin
      hold_v    <= hold_v_nx;
      out_valid <= out_valid_nx;
      if (win[0]) last_src <= 1'b0;
      else if (win[1]) last_src <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      if (take[i] && !win[i]) hold_d[i] <= in_data[i];
    end
    if (win[0]) out_data <= cand_d[0];
    else if (win[1]) out_data <= cand_d[1];
  end
endmodule
