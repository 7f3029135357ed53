// ers_qm_cpl: completion writer, CQ tail and completion events of the queue manager.
// C0 takes a ready job from the job table (round robin over the slots; the take frees the
// slot), C1 adds the low address word CQ base + index x 16, C2 the high word, C3 presents the
// write command (16 bytes, channel WC_CPL) and the entry's beats (16 bytes, AXI_DW wide) at
// once; at AXI_DW = 256 the entry is one beat of 16 bytes (nbytes 16) that the write engine
// places at the entry address's byte offset with its strobes. An issued entry is remembered in
// order until its wrdone; then the CQ tail of its queue advances and, if the descriptor asked
// for an interrupt, it counts toward the queue's coalescing: cq_event pulses when COUNT entries
// (0 counts as 1) are pending or TIMEOUT cycles after the first pending one (TIMEOUT 0: at
// once). err_job pulses for an entry with an error status or whose own write failed; cq_wr_err
// pulses for the queue of an entry whose own write failed.
// Latency: take to command valid three cycles; one entry every two cycles at AXI_DW >= 128.
// Handshakes: valid/ready on cpl_wcmd and cpl_wdata from registers; wrdone monitored.
module ers_qm_cpl
  import ers_pkg::*;
  import ers_qm_pkg::*;
#(
    parameter int N_QUEUES = 8,
    parameter int AXI_DW   = 128
) (
    input  logic                                        clk,
    input  logic                                        rst,
    // job table
    input  logic             [  N_JOBS-1:0]             cpl_ready,
    output logic                                        cpl_take,
    output logic             [   JOB_W-1:0]             cpl_slot,
    input  cpl_info_t                                   cpl_info,
    // completion ring configuration
    input  logic             [N_QUEUES-1:0][ADDR_W-1:0] cq_base,
    input  logic             [N_QUEUES-1:0][RING_W-1:0] cq_size,
    input  logic             [N_QUEUES-1:0]             cq_reset,
    input  logic             [N_QUEUES-1:0][       7:0] coal_count,
    input  logic             [N_QUEUES-1:0][      15:0] coal_timeout,
    // completion entry writes
           ers_wrcmd_if.src                             cpl_wcmd,
           ers_wrdata_if.src                            cpl_wdata,
           ers_wrdone_if.dst                            wrdone,
    // completion ring state and events
    output logic             [N_QUEUES-1:0][RING_W-1:0] cq_tail,
    output logic             [N_QUEUES-1:0]             cq_event,
    output logic                                        err_job,
    output logic             [N_QUEUES-1:0]             cq_wr_err,     // entry's write failed
    output logic                                        cpl_busy
);
  localparam int CPL_BEATS = (CPL_W > AXI_DW) ? CPL_W / AXI_DW : 1;
  localparam int OUT_W = (CPL_W > AXI_DW) ? AXI_DW : CPL_W;  // entry bits of a beat
  localparam int BT_W = (CPL_BEATS > 1) ? $clog2(CPL_BEATS) : 1;
  localparam int NB_W = $clog2(AXI_DW / 8) + 1;
  localparam int IF_W = QUEUE_W + 2;  // in-flight record: queue, irq, err
  localparam int IF_CW = $clog2(CPL_OUTST + 1);

  if (AXI_DW != 32 && AXI_DW != 64 && AXI_DW != 128 && AXI_DW != 256) begin : g_bad_param0
    $fatal(1, "ers_qm_cpl: AXI_DW must be 32, 64, 128 or 256");
  end

  // ---------------------------------------------------------------- pipeline state
  logic      [  N_JOBS-1:0]       arb_req;
  logic      [  N_JOBS-1:0]       arb_grant;
  logic                           c0_ok;
  logic                           c1_v;
  logic                           c2_v;
  logic                           c1_adv;
  logic                           c2_adv;
  cpl_info_t                      c1_info;
  logic      [   JOB_W-1:0]       c1_slot;
  logic      [   CPL_W-1:0]       c2_entry;
  logic      [ QUEUE_W-1:0]       c2_q;
  logic                           c2_irq;
  logic                           c2_err;
  logic      [   JOB_W-1:0]       c2_slot;
  logic      [        32:0]       c2_lo;  // CQ base[31:0] + index x 16, with carry
  logic                           out_free;
  logic      [    BT_W-1:0]       o_beat;
  logic      [   CPL_W-1:0]       o_shift;  // entry, next beat in the low AXI_DW bits
  logic                           beat;

  // ---------------------------------------------------------------- in flight and landing
  logic                           if_ready;
  logic                           if_valid;
  logic      [    IF_W-1:0]       if_head;
  logic      [   IF_CW-1:0]       unused_if_count;  // fullness is if_ready
  logic                           ld_v;  // a completion entry has landed (registered wrdone)
  logic                           ld_resp_err;  // the entry's own write failed
  logic      [ QUEUE_W-1:0]       ld_q;
  logic                           ld_irq;
  logic                           ld_err;
  logic      [N_QUEUES-1:0][ 7:0] pend;  // landed entries not yet signalled
  logic      [N_QUEUES-1:0][15:0] timer;  // cycles since the first of them landed
  logic      [N_QUEUES-1:0][ 7:0] pend_n;
  logic      [N_QUEUES-1:0]       fire;

  function automatic logic [RING_W-1:0] ring_next(input logic [RING_W-1:0] v,
                                                  input logic [RING_W-1:0] size);
    return (v + RING_W'(1) == size) ? '0 : v + RING_W'(1);
  endfunction

  // ---------------------------------------------------------------- C0: take
  assign c0_ok = !c1_v || c1_adv;
  assign arb_req = c0_ok ? cpl_ready : '0;
  assign cpl_take = (arb_grant != '0);

  ers_rr_arb #(
      .N(N_JOBS)
  ) u_arb (
      .clk   (clk),
      .rst   (rst),
      .req   (arb_req),
      .accept(cpl_take),
      .grant (arb_grant)
  );

  always_comb begin
    cpl_slot = '0;
    for (int s = 0; s < N_JOBS; s++) begin
      if (arb_grant[s]) cpl_slot = JOB_W'(s);
    end
  end

  // ---------------------------------------------------------------- C1-C2: address
  // The output stage takes the next entry only once both handshakes of the previous one are
  // done (registered valids), so the data mover's ready never reaches back into the take.
  assign out_free = !cpl_wcmd.valid && !cpl_wdata.valid;
  assign c2_adv   = c2_v && out_free && if_ready;
  assign c1_adv   = c1_v && (!c2_v || c2_adv);

  always_ff @(posedge clk) begin
    if (rst) begin
      c1_v <= 1'b0;
      c2_v <= 1'b0;
    end else begin
      if (cpl_take) c1_v <= 1'b1;
      else if (c1_adv) c1_v <= 1'b0;
      if (c1_adv) c2_v <= 1'b1;
      else if (c2_adv) c2_v <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_take) begin
      c1_info <= cpl_info;
      c1_slot <= cpl_slot;
    end
    if (c1_adv) begin
      c2_entry <= c1_info.entry;
      c2_q <= c1_info.qidx;
      c2_irq <= c1_info.irq;
      c2_err <= c1_info.err;
      c2_slot <= c1_slot;
      c2_lo <= {1'b0, cq_base[c1_info.qidx][31:0]} +
          {{(33 - RING_W - CPL_SHIFT) {1'b0}}, c1_info.cq_idx, {CPL_SHIFT{1'b0}}};
    end
  end

  // ---------------------------------------------------------------- C3: command and data
  assign beat = cpl_wdata.valid && cpl_wdata.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      cpl_wcmd.valid <= 1'b0;
      cpl_wdata.valid <= 1'b0;
      o_beat <= '0;
    end else begin
      if (c2_adv) cpl_wcmd.valid <= 1'b1;
      else if (cpl_wcmd.ready) cpl_wcmd.valid <= 1'b0;
      if (c2_adv) begin
        cpl_wdata.valid <= 1'b1;
        o_beat <= '0;
      end else if (beat) begin
        cpl_wdata.valid <= !cpl_wdata.last;
        o_beat <= o_beat + BT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (c2_adv) begin
      cpl_wcmd.slot <= c2_slot;
      cpl_wcmd.addr <= {cq_base[c2_q][63:32] + {31'h0, c2_lo[32]}, c2_lo[31:0]};
      cpl_wcmd.len  <= LEN_W'(CPL_BYTES);
    end
  end

  // The entry register shifts down one beat per data handshake (a single beat at 128 bits).
  if (CPL_BEATS > 1) begin : g_shift
    always_ff @(posedge clk) begin
      if (c2_adv) o_shift <= c2_entry;
      else if (beat) o_shift <= {{OUT_W{1'b0}}, o_shift[CPL_W-1:OUT_W]};
    end
  end else begin : g_hold
    always_ff @(posedge clk) begin
      if (c2_adv) o_shift <= c2_entry;
    end
  end

  // An entry narrower than a beat fills its low bytes (the stream is dense from byte 0).
  assign cpl_wdata.data   = AXI_DW'(o_shift[OUT_W-1:0]);
  assign cpl_wdata.nbytes = NB_W'(OUT_W / 8);
  assign cpl_wdata.last   = (o_beat == BT_W'(CPL_BEATS - 1));

  // ---------------------------------------------------------------- entries in flight
  ers_fifo #(
      .W    (IF_W),
      .DEPTH(CPL_OUTST)
  ) u_inflight (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(c2_adv),
      .wr_ready(if_ready),
      .wr_data ({c2_q, c2_irq, c2_err}),
      .rd_valid(if_valid),
      .rd_ready(ld_v),
      .rd_data (if_head),
      .count   (unused_if_count)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      ld_v <= 1'b0;
    end else begin
      ld_v <= wrdone.valid && (wrdone.chan == WC_CPL);
    end
  end

  always_ff @(posedge clk) begin
    if (wrdone.valid) ld_resp_err <= wrdone.resp[1];
  end

  assign ld_q   = if_head[IF_W-1-:QUEUE_W];
  assign ld_irq = if_head[1];
  assign ld_err = if_head[0];

  // ---------------------------------------------------------------- CQ tail
  always_ff @(posedge clk) begin
    if (rst) begin
      cq_tail <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        if (cq_reset[q]) cq_tail[q] <= '0;
        else if (ld_v && ld_q == QUEUE_W'(q)) cq_tail[q] <= ring_next(cq_tail[q], cq_size[q]);
      end
    end
  end

  // ---------------------------------------------------------------- coalescing
  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      pend_n[q] = pend[q] + 8'(ld_v && ld_irq && ld_q == QUEUE_W'(q));
      fire[q] = (pend_n[q] != '0) &&
          ((pend_n[q] >= coal_count[q]) || (timer[q] >= coal_timeout[q]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pend <= '0;
      timer <= '0;
      cq_event <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        cq_event[q] <= fire[q] && !cq_reset[q];
        if (cq_reset[q] || fire[q]) begin
          pend[q]  <= '0;
          timer[q] <= '0;
        end else begin
          pend[q]  <= pend_n[q];
          timer[q] <= (pend_n[q] == '0) ? '0 : (timer[q] == '1) ? timer[q] : timer[q] + 16'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err_job <= 1'b0;
    end else begin
      err_job <= ld_v && (ld_err || ld_resp_err);
    end
  end

  // A completion entry whose own write answered SLVERR or DECERR puts its queue in the CQ
  // error state (queue registers): the entry may be missing from the ring.
  always_ff @(posedge clk) begin
    if (rst) begin
      cq_wr_err <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        cq_wr_err[q] <= ld_v && ld_resp_err && (ld_q == QUEUE_W'(q));
      end
    end
  end

  assign cpl_busy = c1_v || c2_v || cpl_wcmd.valid || cpl_wdata.valid || if_valid;

endmodule
