// ers_fv_dbg_cnt: proof harness of ers_dbg_cnt (the monitor's counter bank), also simulated by
// tb_fv in Verilator. A reference count per counter adds every increment since the last
// snapshot and saturates at 2^W-1; at a snapshot it is captured before that cycle's increment
// and restarts from the increment. The bank's snapshot registers must equal the captured
// reference: exact counts below the maximum, all ones from the first overflow on, nothing lost
// or counted twice at the snapshot edge. Narrow widths make saturation reachable; the bank's
// logic is the same for every width. Every property is one clocked expression.
module ers_fv_dbg_cnt #(
    parameter int N = 2,
    parameter int LO_W = 3,
    parameter int HI_W = 2,
    parameter int INC_W = 2,
    localparam int W = LO_W + HI_W
) (
    input  logic                    clk,
    input  logic                    rst,
    // increments and snapshot request
    input  logic [N-1:0][INC_W-1:0] inc,
    input  logic                    snap,
    // snapshot registers of the bank
    output logic [N-1:0][    W-1:0] snap_val
);
  localparam logic [W:0] MAX = {1'b0, {W{1'b1}}};

  logic [N-1:0][  W:0] ref_live;  // saturating count of the period
  logic [N-1:0][  W:0] ref_sum;
  logic [N-1:0][W-1:0] ref_snap;

  ers_dbg_cnt #(
      .N    (N),
      .LO_W (LO_W),
      .HI_W (HI_W),
      .INC_W(INC_W)
  ) u_dut (
      .clk     (clk),
      .rst     (rst),
      .inc     (inc),
      .snap    (snap),
      .snap_val(snap_val)
  );

  always_comb begin
    for (int i = 0; i < N; i++) begin
      ref_sum[i] = ref_live[i] + (W + 1)'(inc[i]);
      if (ref_sum[i] > MAX) ref_sum[i] = MAX;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_live <= '0;
      ref_snap <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (snap) begin
          ref_snap[i] <= ref_live[i][W-1:0];
          ref_live[i] <= (W + 1)'(inc[i]);
        end else begin
          ref_live[i] <= ref_sum[i];
        end
      end
    end
  end

  a_snap_value :
  assert property (@(posedge clk) rst || snap_val == ref_snap);
`ifdef FORMAL
  // Proof only: the first cycle is a reset cycle (registers start from any value).
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  m_reset_first :
  assume property (@(posedge clk) !fv_first || rst);
`endif
endmodule
