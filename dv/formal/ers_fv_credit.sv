// ers_fv_credit: proof harness of ers_credit, also simulated by tb_fv in Verilator.
// Under the user's rules (an assumption here, what tb_fv drives): take only while avail is
// high, give only while count is not zero or in the cycle of a take. Properties: count never
// exceeds MAX, avail is exactly count < MAX, count moves by take minus give from one cycle to
// the next, and a reset leaves count zero with avail high. Every property is one clocked
// expression (SymbiYosys and Verilator).
module ers_fv_credit #(
    parameter  int MAX = 3,
    localparam int CW  = $clog2(MAX + 1)
) (
    input  logic          clk,
    input  logic          rst,
    // user side
    input  logic          take,
    input  logic          give,
    // state of the counter
    output logic          avail,
    output logic [CW-1:0] count
);
  logic rst_q = 1'b0;  // reset in the previous cycle (none before the first cycle)
  logic take_q;
  logic give_q;
  logic [CW-1:0] count_q;

  ers_credit #(
      .MAX(MAX)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .take (take),
      .give (give),
      .avail(avail),
      .count(count)
  );

  always_ff @(posedge clk) begin
    rst_q   <= rst;
    take_q  <= take;
    give_q  <= give;
    count_q <= count;
  end

  m_take_avail :
  assume property (@(posedge clk) rst || !take || avail);
  m_give_held :
  assume property (@(posedge clk) rst || !give || take || count != '0);

  a_count_max :
  assert property (@(posedge clk) rst || count <= CW'(MAX));
  a_avail :
  assert property (@(posedge clk) rst || avail == (count < CW'(MAX)));
  // One bit wider, so that a step past MAX or below zero cannot wrap into a legal value.
  a_count_step :
  assert property (@(posedge clk) rst || rst_q ||
                   (CW + 1)'(count) == (CW + 1)'(count_q) + (CW + 1)'(take_q) - (CW + 1)'(give_q));
  a_reset_state :
  assert property (@(posedge clk) !rst_q || (count == '0 && avail));
`ifdef FORMAL
  // Proof only: the first cycle is a reset cycle (registers start from any value).
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  m_reset_first :
  assume property (@(posedge clk) !fv_first || rst);
`endif
endmodule
