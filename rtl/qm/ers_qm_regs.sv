// ers_qm_regs: queue registers of the queue manager (RANGE_QUEUE + q*QUEUE_STRIDE).
// Holds the software-written ring configuration, doorbells, queue control, weight, address
// extension and coalescing settings; reads back the engine-owned SQ head and CQ tail; runs the
// abort request / abort done state and the CQ error state. Ring base and size writes are
// refused (err) while the queue is enabled or holds accepted work, and a size below 2 is
// refused; a size write clears that ring's pointers. A doorbell value outside a configured
// ring (size 2 or more) is refused. Unmapped offsets answer err.
// Latency: ack one cycle after req rises (registered ack, rdata and err); a write takes effect
// at the ack edge. Handshake: ers_regbus_if (req held until the one-cycle ack).
module ers_qm_regs
  import ers_pkg::*;
  import ers_reg_pkg::*;
  import ers_qm_pkg::*;
#(
    parameter int N_QUEUES = 8
) (
    input  logic                                         clk,
    input  logic                                         rst,
    // register bus from the register block
           ers_regbus_if.unit                            bus,
    // engine state read back and used by the write checks
    input  logic              [N_QUEUES-1:0][RING_W-1:0] sq_head,
    input  logic              [N_QUEUES-1:0][RING_W-1:0] cq_tail,
    input  logic              [N_QUEUES-1:0]             q_quiet,      // no accepted work left
    // ring configuration and doorbells
    output logic              [N_QUEUES-1:0][ADDR_W-1:0] sq_base,
    output logic              [N_QUEUES-1:0][RING_W-1:0] sq_size,
    output logic              [N_QUEUES-1:0][RING_W-1:0] sq_tail,
    output logic              [N_QUEUES-1:0][ADDR_W-1:0] cq_base,
    output logic              [N_QUEUES-1:0][RING_W-1:0] cq_size,
    output logic              [N_QUEUES-1:0][RING_W-1:0] cq_head,
    output logic              [N_QUEUES-1:0]             sq_reset,     // SQ pointers to zero
    output logic              [N_QUEUES-1:0]             cq_reset,     // CQ pointers to zero
    // queue control
    output logic              [N_QUEUES-1:0]             q_enable,
    output logic              [N_QUEUES-1:0]             q_aborting,   // abort requested, not done
    output logic              [N_QUEUES-1:0]             abort_start,  // first cycle of an abort
    output logic              [N_QUEUES-1:0]             abort_event,  // an abort has completed
    input  logic              [N_QUEUES-1:0]             cq_wr_err,    // an entry's write failed
    output logic              [N_QUEUES-1:0][       7:0] weight,
    output logic              [N_QUEUES-1:0][      23:0] addr_ext,
    output logic              [N_QUEUES-1:0][       7:0] coal_count,
    output logic              [N_QUEUES-1:0][      15:0] coal_timeout
);
  if (N_QUEUES < 1 || N_QUEUES > 8) begin : g_bad_param0
    $fatal(1, "ers_qm_regs: N_QUEUES must be 1..8");
  end

  localparam int QSEL_W = 6;  // address bits 11:6 select the queue

  logic                acc;  // first cycle of a request: it is answered at the next edge
  logic                in_range;
  logic [  QSEL_W-1:0] qsel;
  logic [ QUEUE_W-1:0] qi;
  logic [         5:0] off;
  logic                mapped;
  logic [        31:0] old_img;  // current image of the addressed register
  logic [        31:0] wval;  // write value merged under the byte strobes
  logic                cfg_locked;  // ring configuration may not change now
  logic                refuse;
  logic                wr;  // accepted write
  logic [N_QUEUES-1:0] wq;  // queue of the accepted write, one-hot
  logic [N_QUEUES-1:0] abort_done;
  logic [N_QUEUES-1:0] cq_error;  // sticky: a completion entry's write failed
  logic [  RING_W-1:0] sel_sq_size;
  logic [  RING_W-1:0] sel_cq_size;

  // ---------------------------------------------------------------- address decode
  assign acc = bus.req && !bus.ack;
  assign in_range = (bus.addr[15:12] == RANGE_QUEUE[15:12]);
  assign qsel = bus.addr[11:6];
  assign qi = qsel[QUEUE_W-1:0];
  assign off = {bus.addr[5:2], 2'b00};

  always_comb begin
    mapped = in_range && (qsel < QSEL_W'(N_QUEUES));
    if (off == 6'h3C || bus.addr[1:0] != 2'b00) mapped = 1'b0;
  end

  // ---------------------------------------------------------------- register images
  function automatic logic [31:0] img(input logic [QUEUE_W-1:0] q, input logic [5:0] o);
    logic [31:0] v;
    v = '0;
    case (o)
      Q_SQ_BASE_LO: v = {sq_base[q][31:DESC_SHIFT], {DESC_SHIFT{1'b0}}};
      Q_SQ_BASE_HI: v = sq_base[q][63:32];
      Q_SQ_SIZE: v = {16'h0, sq_size[q]};
      Q_SQ_TAIL: v = {16'h0, sq_tail[q]};
      Q_SQ_HEAD: v = {16'h0, sq_head[q]};
      Q_CQ_BASE_LO: v = {cq_base[q][31:CPL_SHIFT], {CPL_SHIFT{1'b0}}};
      Q_CQ_BASE_HI: v = cq_base[q][63:32];
      Q_CQ_SIZE: v = {16'h0, cq_size[q]};
      Q_CQ_HEAD: v = {16'h0, cq_head[q]};
      Q_CQ_TAIL: v = {16'h0, cq_tail[q]};
      Q_CTRL: v = {31'h0, q_bit(8'(q_enable), q)};  // abort reads 0
      Q_STATUS:
      v = {29'h0, q_bit(8'(cq_error), q), q_bit(8'(abort_done), q), !q_bit(8'(q_quiet), q)};
      Q_WEIGHT: v = {24'h0, weight[q]};
      Q_ADDR_EXT: v = {8'h0, addr_ext[q]};
      Q_COAL: v = {coal_timeout[q], 8'h0, coal_count[q]};
      default: v = '0;
    endcase
    return v;
  endfunction

  always_comb begin
    old_img = '0;
    if (mapped) old_img = img(qi, off);
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wval[8*b+:8] = bus.wstrb[b] ? bus.wdata[8*b+:8] : old_img[8*b+:8];
    end
  end

  // ---------------------------------------------------------------- write checks
  always_comb begin
    sel_sq_size = '0;
    sel_cq_size = '0;
    cfg_locked  = 1'b0;
    for (int q = 0; q < N_QUEUES; q++) begin
      if (qi == QUEUE_W'(q)) begin
        sel_sq_size = sq_size[q];
        sel_cq_size = cq_size[q];
        cfg_locked  = q_enable[q] || !q_quiet[q];
      end
    end
  end

  always_comb begin
    refuse = !mapped;
    if (mapped && bus.we) begin
      case (off)
        Q_SQ_BASE_LO, Q_SQ_BASE_HI, Q_CQ_BASE_LO, Q_CQ_BASE_HI: refuse = cfg_locked;
        Q_SQ_SIZE, Q_CQ_SIZE: refuse = cfg_locked || (wval[RING_W-1:0] < RING_W'(2));
        Q_SQ_TAIL: refuse = (sel_sq_size > RING_W'(1)) && (wval[RING_W-1:0] >= sel_sq_size);
        Q_CQ_HEAD: refuse = (sel_cq_size > RING_W'(1)) && (wval[RING_W-1:0] >= sel_cq_size);
        default: refuse = 1'b0;
      endcase
    end
  end

  assign wr = acc && bus.we && !refuse;

  always_comb begin
    wq = '0;
    for (int q = 0; q < N_QUEUES; q++) begin
      if (qi == QUEUE_W'(q)) wq[q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------- bus answer
  always_ff @(posedge clk) begin
    if (rst) begin
      bus.ack   <= 1'b0;
      bus.err   <= 1'b0;
      bus.rdata <= '0;
    end else begin
      bus.ack <= acc;
      if (acc) begin
        bus.err   <= refuse;
        bus.rdata <= (bus.we || refuse) ? 32'h0 : old_img;
      end
    end
  end

  // ---------------------------------------------------------------- per-queue registers
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_q
    logic wr_q;
    logic wr_ctrl_abort;  // abort requested by this write
    logic wr_done_clr;  // abort done cleared by this write (W1C, raw data under the strobe)
    logic abort_end;  // the queue's abort has drained
    logic wr_cqerr_clr;  // CQ error cleared by this write (W1C)
    assign wr_q = wr && wq[q];
    assign wr_ctrl_abort = wr_q && (off == Q_CTRL) && wval[QCTRL_ABORT] && !q_aborting[q];
    assign wr_done_clr = wr_q && (off == Q_STATUS) && bus.wstrb[0] && bus.wdata[QSTATUS_ABORT_DONE];
    assign abort_end = q_aborting[q] && !abort_start[q] && q_quiet[q];
    assign wr_cqerr_clr = wr_q && (off == Q_STATUS) && bus.wstrb[0] && bus.wdata[QSTATUS_CQ_ERROR];

    // Ring configuration and doorbells. A size write clears the ring's software pointer here
    // and, through the reset pulse, the engine's pointers.
    always_ff @(posedge clk) begin
      if (rst) begin
        sq_base[q]  <= '0;
        sq_size[q]  <= '0;
        sq_tail[q]  <= '0;
        cq_base[q]  <= '0;
        cq_size[q]  <= '0;
        cq_head[q]  <= '0;
        sq_reset[q] <= 1'b0;
        cq_reset[q] <= 1'b0;
      end else begin
        sq_reset[q] <= wr_q && (off == Q_SQ_SIZE);
        cq_reset[q] <= wr_q && (off == Q_CQ_SIZE);
        if (wr_q) begin
          case (off)
            Q_SQ_BASE_LO: sq_base[q][31:0] <= {wval[31:DESC_SHIFT], {DESC_SHIFT{1'b0}}};
            Q_SQ_BASE_HI: sq_base[q][63:32] <= wval;
            Q_SQ_SIZE: begin
              sq_size[q] <= wval[RING_W-1:0];
              sq_tail[q] <= '0;
            end
            Q_SQ_TAIL: sq_tail[q] <= wval[RING_W-1:0];
            Q_CQ_BASE_LO: cq_base[q][31:0] <= {wval[31:CPL_SHIFT], {CPL_SHIFT{1'b0}}};
            Q_CQ_BASE_HI: cq_base[q][63:32] <= wval;
            Q_CQ_SIZE: begin
              cq_size[q] <= wval[RING_W-1:0];
              cq_head[q] <= '0;
            end
            Q_CQ_HEAD: cq_head[q] <= wval[RING_W-1:0];
            default: ;
          endcase
        end
      end
    end

    // Queue control. An abort clears the enable and stays requested until nothing accepted
    // is left of the queue; then abort done is set (a set wins over a clear in one cycle).
    always_ff @(posedge clk) begin
      if (rst) begin
        q_enable[q] <= 1'b0;
        q_aborting[q] <= 1'b0;
        abort_start[q] <= 1'b0;
        abort_done[q] <= 1'b0;
        abort_event[q] <= 1'b0;
        cq_error[q] <= 1'b0;
      end else begin
        abort_start[q] <= wr_ctrl_abort;
        abort_event[q] <= abort_end;
        // The CQ error state clears the enable and holds it clear until software clears the
        // state; the error wins over an enable write in the same cycle.
        if (cq_wr_err[q] || cq_error[q]) begin
          q_enable[q] <= 1'b0;
        end else if (wr_q && (off == Q_CTRL)) begin
          q_enable[q] <= wval[QCTRL_ENABLE] && !wval[QCTRL_ABORT];
        end
        if (cq_wr_err[q]) begin
          cq_error[q] <= 1'b1;
        end else if (wr_cqerr_clr) begin
          cq_error[q] <= 1'b0;
        end
        if (wr_ctrl_abort) begin
          q_aborting[q] <= 1'b1;
        end else if (abort_end) begin
          q_aborting[q] <= 1'b0;
        end
        if (abort_end) begin
          abort_done[q] <= 1'b1;
        end else if (wr_done_clr) begin
          abort_done[q] <= 1'b0;
        end
      end
    end

    // Weight, address extension, coalescing.
    always_ff @(posedge clk) begin
      if (rst) begin
        weight[q] <= 8'd1;
        addr_ext[q] <= '0;
        coal_count[q] <= '0;
        coal_timeout[q] <= '0;
      end else if (wr_q) begin
        case (off)
          Q_WEIGHT: weight[q] <= wval[7:0];
          Q_ADDR_EXT: addr_ext[q] <= wval[23:0];
          Q_COAL: begin
            coal_count[q]   <= wval[7:0];
            coal_timeout[q] <= wval[31:16];
          end
          default: ;
        endcase
      end
    end
  end

endmodule
