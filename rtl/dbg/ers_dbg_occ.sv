// ers_dbg_occ: queue occupancy counters of the debug and performance monitor.
// Per queue and cycle: SQ entries pending (SQ tail - SQ head mod SQ size) and CQ entries not
// consumed (CQ tail - CQ head mod CQ size), zero for a ring of size below 2. Stage 1 registers
// the differences (from the queue manager's pointer registers), stage 2 the occupancies; the sums
// go to a counter bank (ers_dbg_cnt) and the maxima to registers, both with the monitor's
// snapshot-and-clear: a maximum restarts from the value of the snapshot cycle.
// Latency: two cycles from a pointer change to the counted occupancy. No handshake.
module ers_dbg_occ
  import ers_pkg::*;
#(
    parameter int N_QUEUES = 8
) (
    input  logic                                          clk,
    input  logic                                          rst,
    // queue manager pointers
           ers_qmmon_if.mon                               qm,
    // snapshot request and snapshot values
    input  logic                                          snap,
    output logic            [N_QUEUES-1:0][DBG_SUM_W-1:0] sq_sum,
    output logic            [N_QUEUES-1:0][DBG_MAX_W-1:0] sq_max,
    output logic            [N_QUEUES-1:0][DBG_SUM_W-1:0] cq_sum,
    output logic            [N_QUEUES-1:0][DBG_MAX_W-1:0] cq_max
);
  localparam int RW = 16;  // ring index width
  localparam int N_RINGS = 2 * N_QUEUES;  // ring 2q: SQ of queue q, 2q+1: CQ of queue q

  logic [N_RINGS-1:0][       RW-1:0] tail;
  logic [N_RINGS-1:0][       RW-1:0] head;
  logic [N_RINGS-1:0][       RW-1:0] size;
  logic [N_RINGS-1:0][         RW:0] diff_q;
  logic [N_RINGS-1:0][       RW-1:0] size_q;
  logic [N_RINGS-1:0]                used_q;
  logic [N_RINGS-1:0][       RW-1:0] occ_q;
  logic [N_RINGS-1:0][       RW-1:0] max_live;
  logic [N_RINGS-1:0][       RW-1:0] max_snap;
  logic [N_RINGS-1:0][DBG_SUM_W-1:0] sum_snap;

  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      tail[2*q]   = qm.sq_tail[q];
      head[2*q]   = qm.sq_head[q];
      size[2*q]   = qm.sq_size[q];
      tail[2*q+1] = qm.cq_tail[q];
      head[2*q+1] = qm.cq_head[q];
      size[2*q+1] = qm.cq_size[q];
    end
  end

  // Stage 1: difference; stage 2: wrapped into the ring.
  always_ff @(posedge clk) begin
    for (int r = 0; r < N_RINGS; r++) begin
      diff_q[r] <= {1'b0, tail[r]} - {1'b0, head[r]};
      size_q[r] <= size[r];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      used_q <= '0;
      occ_q  <= '0;
    end else begin
      for (int r = 0; r < N_RINGS; r++) begin
        used_q[r] <= (size[r] > RW'(1));
        occ_q[r]  <= !used_q[r] ? '0 : diff_q[r][RW] ? diff_q[r][RW-1:0] + size_q[r] :
            diff_q[r][RW-1:0];
      end
    end
  end

  // Sums.
  ers_dbg_cnt #(
      .N    (N_RINGS),
      .LO_W (DBG_SUM_W / 2),
      .HI_W (DBG_SUM_W / 2),
      .INC_W(RW)
  ) u_sum (
      .clk     (clk),
      .rst     (rst),
      .inc     (occ_q),
      .snap    (snap),
      .snap_val(sum_snap)
  );

  // Maxima.
  always_ff @(posedge clk) begin
    if (rst) begin
      max_live <= '0;
      max_snap <= '0;
    end else begin
      for (int r = 0; r < N_RINGS; r++) begin
        if (snap) begin
          max_live[r] <= occ_q[r];
          max_snap[r] <= max_live[r];
        end else if (occ_q[r] > max_live[r]) begin
          max_live[r] <= occ_q[r];
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      sq_sum[q] = sum_snap[2*q];
      cq_sum[q] = sum_snap[2*q+1];
      sq_max[q] = DBG_MAX_W'(max_snap[2*q]);
      cq_max[q] = DBG_MAX_W'(max_snap[2*q+1]);
    end
  end
endmodule
