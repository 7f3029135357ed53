// ers_dbg_cnt: bank of N saturating event counters with an atomic snapshot-and-clear.
// Each counter is LO_W + HI_W bits: the low part adds the increment, its carry is registered and
// added to the high part in the next cycle, so no adder is wider than max(LO_W, HI_W) + 1. The
// live value is {hi + carry, lo}. In the snapshot cycle every snapshot register takes the live
// value before that cycle's increment and every live counter restarts from the increment: an
// increment in the snapshot cycle counts in the new period, none is lost or counted twice. A
// counter that overflows sticks at all ones until the next snapshot.
// Latency: an increment shows in the next snapshot taken one cycle or more later.
// No handshake: inc and snap are one-cycle registered pulses.
module ers_dbg_cnt #(
    parameter int N = 8,
    parameter int LO_W = 16,
    parameter int HI_W = 16,
    parameter int INC_W = 1,
    localparam int W = LO_W + HI_W
) (
    input  logic                    clk,
    input  logic                    rst,
    // increments and snapshot request
    input  logic [N-1:0][INC_W-1:0] inc,
    input  logic                    snap,
    // snapshot registers
    output logic [N-1:0][    W-1:0] snap_val
);
  if (N < 1 || LO_W < INC_W || HI_W < 1) begin : g_bad_param0
    $fatal(1, "ers_dbg_cnt: N must be positive, LO_W at least INC_W, HI_W positive");
  end

  logic [N-1:0][LO_W-1:0] lo;
  logic [N-1:0][HI_W-1:0] hi;
  logic [N-1:0]           carry;
  logic [N-1:0]           sat;
  logic [N-1:0][  LO_W:0] lo_sum;
  logic [N-1:0][  HI_W:0] hi_sum;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      lo_sum[i] = {1'b0, lo[i]} + (LO_W + 1)'(inc[i]);
      hi_sum[i] = {1'b0, hi[i]} + (HI_W + 1)'(carry[i]);
    end
  end

  // Live counters: restart from the increment at a snapshot, saturate on overflow.
  always_ff @(posedge clk) begin
    if (rst) begin
      lo <= '0;
      hi <= '0;
      carry <= '0;
      sat <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (snap) begin
          lo[i] <= LO_W'(inc[i]);
          hi[i] <= '0;
          carry[i] <= 1'b0;
          sat[i] <= 1'b0;
        end else begin
          lo[i] <= lo_sum[i][LO_W-1:0];
          hi[i] <= hi_sum[i][HI_W-1:0];
          carry[i] <= lo_sum[i][LO_W];
          sat[i] <= sat[i] || hi_sum[i][HI_W];
        end
      end
    end
  end

  // Snapshot registers: the live value before the snapshot cycle's increment.
  always_ff @(posedge clk) begin
    if (rst) begin
      snap_val <= '0;
    end else if (snap) begin
      for (int i = 0; i < N; i++) begin
        snap_val[i] <= (sat[i] || hi_sum[i][HI_W]) ? '1 : {hi_sum[i][HI_W-1:0], lo[i]};
      end
    end
  end
endmodule
