// ers_dm_chk: checker bound into ers_dm (internal properties of the data mover).
// Read engine: reads outstanding within AXI_MAX_RD and each covered by an allocated reorder- buffer
// slot; a slot is allocated only when free and released only when allocated; no list entry beyond
// its stream's cap; every R beat finds an unfilled burst entry (never a dummy) and RLAST falls on
// the entry's last beat; RREADY stays high; a read command is never refused, and its length fits
// the length bits of its stream's command queue. Write engine: writes outstanding within AXI_MAX_WR
// and matching the engine's counter; no W burst before its AW; burst buffers never over- or
// underflow; byte streams full but the last; the data channel never takes a byte that the packer
// has not promised, and its count of promised bytes never overflows; the issue lag of every channel
// stays in its range; the issued beats of a failed job's data command are written (zero beats)
// within a bound while W is not held; a status burst is never granted while a data burst can go.
// Read pacing: the command bytes of a copy-0 command's bursts add up to its length, and a copy-0
// burst held by the pacing's count is released within PACE_LAG cycles once the data bytes written
// on W have brought the exact count below the limit (K codewords plus the allowance output, its
// lower value of this cycle and the one before); the allowance never exceeds its cap. Merge: the
// valid lanes of an input beat are contiguous. After a data beat with an error response no burst of
// that job is issued. Every internal stream is checked with ers_chk_vr, every arbiter grant with
// ers_chk_onehot. Parity: a W beat read from a burst buffer with a failing word, and each later
// beat of its completion burst, has WSTRB = 0; one burst-buffer report a cycle at most; each
// completion B finds its parity flag; only data beats bypass their buffer.
module ers_dm_chk #(
    parameter int AXI_DW = 128,
    parameter int AXI_MAX_RD = 16,
    parameter int AXI_MAX_WR = 8,
    parameter int P = 16,
    localparam int BW = AXI_DW / 8,
    localparam int OST_W = $clog2(AXI_MAX_WR + 1),
    localparam int MG_W = P * 11 + 7,  // symbols, lane flags, sof, eof, profile, discard, last
    localparam int BQ_W = 73,  // address, length, job slot, last, marker
    localparam int N_S = 5,
    localparam int N_C = 3,
    localparam int N_J = ers_pkg::N_JOBS,
    localparam int CAP = AXI_MAX_RD * 16 * BW,  // cap of the read-ahead allowance, bytes
    localparam int PACE_KX4 = (AXI_DW >= 256) ? 27 : 14,  // four times K, as the engine's
    localparam int NK_X = ((1 << ers_pkg::CNT_W) - 17) * BW,  // n-k part's bound, as the engine's
    localparam int PC_W = $clog2(
        (PACE_KX4 * 1279) / 4 + 1 + NK_X + CAP + 16 * BW + 1
    ),  // as the engine's
    localparam int ST_WORD = AXI_DW + BW + (AXI_DW + BW + 7) / 8,  // status buffer word
    localparam int ST_DEPTH = (16 * ST_WORD <= 4096) ? 16 : 8,  // its beats, as the engine's
    localparam int AL_W = ers_reg_pkg::PACE_BYTES_W,
    localparam int PB_W = $clog2(BW) + 5
) (
    input logic                  clk,
    input logic                  rst,
    // AXI4 manager handshakes
    input logic                  arvalid,
    input logic                  arready,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  rlast,
    // read commands from the queue manager
    input logic                  rdcmd_valid,
    input logic                  rdcmd_ready,
    input logic [           2:0] rdcmd_stream,
    input logic [           1:0] rdcmd_slot,
    input logic [          31:0] rdcmd_len,
    input logic [        BW-1:0] wstrb,
    input logic                  awvalid,
    input logic                  awready,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    // reorder buffer
    input logic [AXI_MAX_RD-1:0] free_q,
    input logic                  alloc_valid,
    input logic                  alloc_dummy,
    input logic [           1:0] alloc_jslot,
    input logic [           3:0] err_fail,          // read engine: slot had a read error beat
    input logic [           2:0] alloc_stream,
    input logic [AXI_MAX_RD-1:0] alloc_mask,
    input logic [AXI_MAX_RD-1:0] release_mask,
    input logic [       N_S-1:0] list_full,
    input logic [       N_S-1:0] r_hit,
    input logic [       N_S-1:0] fill_open,         // stream has an unfilled entry
    input logic [       N_S-1:0] fill_dummy,        // that entry is a dummy
    input logic [       N_S-1:0] fill_end,          // the next R beat of the stream ends its entry
    input logic [       N_S-1:0] dsel,
    // arbiters
    input logic [       N_S-1:0] sched_req,
    input logic [       N_S-1:0] sched_grant,
    input logic [       N_S-1:0] rob_req,
    input logic [       N_S-1:0] rob_grant,
    input logic [       N_C-1:0] aw_req,
    input logic [       N_C-1:0] aw_req_raw,        // before the status channel yields
    input logic [       N_C-1:0] aw_grant,
    input logic [       N_C-1:0] cpl_req,
    input logic [       N_C-1:0] cpl_grant,
    // write engine
    input logic [     OST_W-1:0] outst_q,
    input logic [           5:0] buf_count_data,
    input logic [           4:0] buf_count_status,
    input logic [           2:0] buf_count_cpl,
    input logic [       N_C-1:0] buf_rd,
    input logic [       N_C-1:0] buf_wr,            // the channel writes a beat (bypass)
    input logic [          11:0] lag_data,          // issue lag of each channel
    input logic [          11:0] lag_status,
    input logic [          11:0] lag_cpl,
    input logic                  prom_valid,        // packer promise
    input logic [          10:0] prom_bytes,
    input logic [          13:0] pend,              // data channel: promised bytes not taken
    input logic                  dw_take,           // data channel takes a stream beat
    input logic                  kill_data,         // data channel: its command's job failed
    // read pacing
    input logic                  c0_wait,           // a copy-0 burst of the current job waits
    input logic                  c0_take,           // the copy-0 stream's burst is taken
    input logic                  c0_cut,            // with take: the command is cut
    input logic                  c0_last,           // the burst ends its command
    input logic [      PB_W-1:0] c0_bytes,          // command bytes of the burst
    input logic [           1:0] c0_slot,
    input logic                  pace_full,         // the pacing's sum reaches the limit
    input logic                  pace_known,        // the limit of the job being read is known
    input logic [      PC_W-1:0] pace_lim,          // its K codewords' part
    input logic [      AL_W-1:0] pace_allow,        // the read-ahead allowance in use
    input logic [       N_J-1:0] failed,            // jobstat
    input logic                  aw_push,           // a burst enters the W order list
    input logic                  aw_push_data,      // of the data channel
    input logic [           1:0] aw_push_slot,
    // internal byte streams (data, status)
    input logic                  dw_valid,
    input logic                  dw_ready,
    input logic                  dw_last,
    input logic [  $clog2(BW):0] dw_nbytes,
    input logic [    AXI_DW-1:0] dw_data,
    input logic                  sw_valid,
    input logic                  sw_ready,
    input logic                  sw_last,
    input logic [  $clog2(BW):0] sw_nbytes,
    input logic [    AXI_DW-1:0] sw_data,
    // merged codeword stream and the two inputs
    input logic                  mg_valid,
    input logic                  mg_ready,
    input logic [      MG_W-1:0] mg_payload,
    input logic                  enc_valid,
    input logic [         P-1:0] enc_lane_vld,
    input logic                  dec_valid,
    input logic [         P-1:0] dec_lane_vld,
    // burst queues of the write channels
    input logic [       N_C-1:0] bq_valid,
    input logic [       N_C-1:0] bq_ready,
    input logic [      BQ_W-1:0] bq_payload0,
    input logic [      BQ_W-1:0] bq_payload1,
    input logic [      BQ_W-1:0] bq_payload2,
    // read data outputs, in stream order
    input logic [       N_S-1:0] rd_valid,
    input logic [       N_S-1:0] rd_ready,
    input logic [    AXI_DW+5:0] rd_payload0,
    input logic [    AXI_DW+5:0] rd_payload1,
    input logic [    AXI_DW+5:0] rd_payload2,
    input logic [    AXI_DW+5:0] rd_payload3,
    input logic [    AXI_DW+5:0] rd_payload4,
    // read data parity flags, in stream order
    input logic [       N_S-1:0] rd_perr,
    // parity of the W beats: a beat enters the W FIFO, its buffer word failed, the FIFO's fill
    input logic                  wf_push,
    input logic                  wf_push_perr,
    input logic                  wf_push_cpl,       // the beat is a completion beat
    input logic                  wf_push_last,      // the last beat of its burst
    input logic [           1:0] wf_count,
    input logic [       N_C-1:0] wb_perr_valid,     // burst-buffer reports
    input logic                  cpl_b,             // a B of the completion channel
    input logic                  cpl_par_avail,     // a completion burst's parity flag waits
    input logic                  w_byp,             // the W engine takes a beat being written
    input logic [           1:0] w_byp_chan         // of this channel
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  localparam int RC_W = $clog2(AXI_MAX_RD + 2);
  localparam int WC_W = $clog2(AXI_MAX_WR + 2);

  // ---------------------------------------------------------------- read engine
  logic [RC_W-1:0] rd_out;  // AR handshakes minus last R beats
  logic [RC_W-1:0] slots_used;

  always_ff @(posedge clk) begin
    if (rst) rd_out <= '0;
    else rd_out <= rd_out + RC_W'(arvalid && arready) - RC_W'(rvalid && rready && rlast);
  end

  always_comb begin
    slots_used = RC_W'(AXI_MAX_RD);
    for (int i = 0; i < AXI_MAX_RD; i++) slots_used = slots_used - RC_W'(free_q[i]);
  end

  // The command queues hold every command that can be outstanding, so a command is never
  // refused and no stream's command waits behind another stream's at rdcmd.
  a_rdcmd_taken :
  assert property (@(posedge clk) disable iff (chk_off) rdcmd_valid |-> rdcmd_ready)
  else $error("ers_dm: read command refused (a command queue is full)");

  // The read engine keeps CW_IDX_W + CWB_W length bits of a data command (count x codeword
  // bytes at most) and those of PF_DEPTH descriptors of a descriptor fetch.
  a_rdcmd_len :
  assert property (@(posedge clk) disable iff (chk_off) rdcmd_valid && rdcmd_ready |->
      (rdcmd_stream == 3'(ers_pkg::RS_DESC)
       ? (rdcmd_len <= 32'(ers_qm_pkg::PF_DEPTH * ers_pkg::DESC_BYTES))
       : (rdcmd_len < (32'd1 << (ers_pkg::CW_IDX_W + ers_pkg::CWB_W)))))
  else $error("ers_dm: read command length beyond the read engine's length width");

  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (chk_off) rd_out <= RC_W'(AXI_MAX_RD))
  else $error("ers_dm: more than AXI_MAX_RD reads outstanding");

  a_rd_slot_per_read :
  assert property (@(posedge clk) disable iff (chk_off) rd_out <= slots_used)
  else $error("ers_dm: an outstanding read holds no reorder-buffer slot");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (chk_off) alloc_valid && !alloc_dummy |-> $onehot(
      alloc_mask
  ) && ((alloc_mask & ~free_q) == '0))
  else $error("ers_dm: burst slot allocated while not free");

  a_release_used :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      release_mask
  ) && ((release_mask & free_q) == '0))
  else $error("ers_dm: burst slot released while free");

  a_list_cap :
  assert property (@(posedge clk) disable iff (chk_off) alloc_valid |-> !list_full[alloc_stream])
  else $error("ers_dm: list entry pushed beyond the stream's cap");

  a_r_has_slot :
  assert property (@(posedge clk) disable iff (chk_off) (r_hit & ~(fill_open & ~fill_dummy)) == '0)
  else $error("ers_dm: R beat without an unfilled burst entry of its stream");

  a_rlast_entry :
  assert property (@(posedge clk) disable iff (chk_off)
      rvalid && rready && (r_hit != '0) |-> (rlast == ((r_hit & fill_end) != '0)))
  else $error("ers_dm: RLAST does not fall on the burst's last beat");

  a_r_id :
  assert property (@(posedge clk) disable iff (chk_off) rvalid && rready |-> (r_hit != '0))
  else $error("ers_dm: R beat with an RID that is no read stream");

  a_dummy_fill :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      dsel
  ) && ((dsel & ~(fill_open & fill_dummy)) == '0) && ((dsel & r_hit) == '0))
  else $error("ers_dm: dummy fill without a dummy entry, or with an R beat");

  a_rready :
  assert property (@(posedge clk) disable iff (chk_off) !$past(rst) |-> rready)
  else $error("ers_dm: RREADY low after reset");

  // ---------------------------------------------------------------- write engine
  logic [WC_W-1:0] wr_out;  // AW handshakes minus B handshakes
  logic [WC_W-1:0] w_open;  // AW handshakes minus W bursts started
  logic w_mid_q;  // a W burst is under way
  logic w_start;

  assign w_start = wvalid && wready && !w_mid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_out  <= '0;
      w_open  <= '0;
      w_mid_q <= 1'b0;
    end else begin
      wr_out <= wr_out + WC_W'(awvalid && awready) - WC_W'(bvalid && bready);
      w_open <= w_open + WC_W'(awvalid && awready) - WC_W'(w_start);
      if (wvalid && wready) w_mid_q <= !wlast;
    end
  end

  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (chk_off) wr_out <= WC_W'(AXI_MAX_WR))
  else $error("ers_dm: more than AXI_MAX_WR writes outstanding");

  // The engine counts a burst from its entry into the two-entry AW skid buffer.
  a_wr_counter :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_out <= WC_W'(outst_q) && WC_W'(outst_q) <= wr_out + WC_W'(2))
  else $error("ers_dm: write outstanding counter differs from the AW and B handshakes");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (chk_off) w_start |-> (w_open != '0))
  else $error("ers_dm: W burst started before its AW handshake");

  a_buf_level :
  assert property (@(posedge clk) disable iff (chk_off)
      buf_count_data <= 6'd32 && buf_count_status <= 5'(ST_DEPTH) && buf_count_cpl <= 3'd4)
  else $error("ers_dm: write burst buffer over its depth");

  a_buf_read :
  assert property (@(posedge clk) disable iff (chk_off)
      (!buf_rd[0] || buf_count_data != '0 || buf_wr[0])
      && (!buf_rd[1] || buf_count_status != '0 || buf_wr[1])
      && (!buf_rd[2] || buf_count_cpl != '0 || buf_wr[2]))
  else $error("ers_dm: write burst buffer read while empty");

  a_promise_cover :
  assert property (@(posedge clk) disable iff (chk_off)
      dw_take |-> (15'(pend) + 15'(prom_valid ? prom_bytes : 11'd0) >= 15'(dw_nbytes)))
  else $error("ers_dm: data channel took bytes that the packer had not promised");

  a_promise_range :
  assert property (@(posedge clk) disable iff (chk_off)
      prom_valid |-> (15'(pend) + 15'(prom_bytes) < 15'(1 << 14)))
  else $error("ers_dm: promised byte count overflows");

  // Issue lag: at most the buffer depth behind (written, not issued), and bounded ahead.
  a_lag_range :
  assert property (@(posedge clk) disable iff (chk_off) $signed(
      lag_data
  ) >= -32 && $signed(
      lag_data
  ) <= 1040 && $signed(
      lag_status
  ) >= -ST_DEPTH && $signed(
      lag_status
  ) <= 1040 && $signed(
      lag_cpl
  ) >= -4 && $signed(
      lag_cpl
  ) <= 1040)
  else $error("ers_dm: write channel issue lag out of range");

  // A failed job's issued beats are written (as zero beats) without waiting for anything but
  // room in the burst buffer, which the W channel frees: while the W channel is not held back
  // by WREADY, an issued beat of a killed command is written within KILL_WAIT cycles.
  localparam int KILL_WAIT = 1024;
  logic [10:0] kill_wait_q;  // cycles the killed command's issued beats wait for a write

  always_ff @(posedge clk) begin
    if (rst || !kill_data || $signed(lag_data) <= 0 || buf_wr[0]) kill_wait_q <= '0;
    else if (!(wvalid && !wready) && kill_wait_q != 11'(KILL_WAIT))
      kill_wait_q <= kill_wait_q + 11'd1;
  end

  a_kill_written :
  assert property (@(posedge clk) disable iff (chk_off) kill_wait_q < 11'(KILL_WAIT))
  else
    $error(
        "ers_dm: issued beats of a failed job's data command not written within %0d cycles",
        KILL_WAIT
    );

  // A status burst is never granted ahead of a data burst that can go (W follows AW order).
  a_status_yields :
  assert property (@(posedge clk) disable iff (chk_off)
      aw_grant[ers_pkg::WC_STATUS] |-> !aw_req_raw[ers_pkg::WC_DATA])
  else $error("ers_dm: status burst granted while a data burst could go");

  // ---------------------------------------------------------------- read pacing
  // The exact count of the specification, kept here without the engine's pipeline: per job
  // slot, the command bytes of each copy-0 burst granted, less the strobed bytes of each data
  // W beat of the slot (matched to its burst through the W order list's pushes, which follow
  // AW order), never below zero, cleared by the slot's copy-0 read command, zero while failed.
  localparam int PACE_LAG = 3;  // cycles by which the engine's sum lags a W beat
  localparam int WQ_N = 16;  // bursts from the W order list to their last W beat, at most
  logic [PC_W-1:0] m_cnt[N_J];
  logic [PC_W-1:0] m_sum;
  logic [1:0] wq_slot[WQ_N];
  logic wq_data[WQ_N];
  logic [3:0] wq_wp;
  logic [3:0] wq_rp;
  logic [$clog2(BW):0] w_bytes;
  logic w_fire;
  logic w_is_data;
  logic [1:0] w_slot;

  assign w_fire    = wvalid && wready;
  assign w_is_data = wq_data[wq_rp];
  assign w_slot    = wq_slot[wq_rp];

  always_comb begin
    w_bytes = '0;
    for (int i = 0; i < BW; i++) w_bytes = w_bytes + ($clog2(BW) + 1)'(wstrb[i]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wq_wp <= '0;
      wq_rp <= '0;
    end else begin
      if (aw_push) begin
        wq_data[wq_wp] <= aw_push_data;
        wq_slot[wq_wp] <= aw_push_slot;
        wq_wp <= wq_wp + 4'd1;
      end
      if (w_fire && wlast) wq_rp <= wq_rp + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_J; j++) begin
      logic signed [PC_W+1:0] nx;
      nx = (PC_W + 2)'(m_cnt[j]);
      if (c0_take && !c0_cut && c0_slot == 2'(j)) nx = nx + (PC_W + 2)'(c0_bytes);
      if (w_fire && w_is_data && w_slot == 2'(j)) nx = nx - (PC_W + 2)'(w_bytes);
      if (rst || failed[j] || (rdcmd_valid && rdcmd_ready && rdcmd_stream == 3'(ers_pkg::RS_COPY0)
                               && rdcmd_slot == 2'(j)))
        m_cnt[j] <= '0;
      else m_cnt[j] <= (nx < 0) ? '0 : nx[PC_W-1:0];
    end
  end

  always_comb begin
    m_sum = '0;
    for (int j = 0; j < N_J; j++) m_sum = m_sum + m_cnt[j];
  end

  // A hold by the count outlasts the exact count's fall below the limit by at most the
  // engine's lag: the data bytes written since the hold began bound its length. The check
  // fails if a data W beat is not counted, or counted for another slot or too little, or if
  // the engine's limit is below K codewords plus the allowance it reports. The engine forms
  // its limit from the allowance one cycle after the allowance output changes, so the limit
  // checked takes the lower of this cycle's allowance and the previous cycle's. A fall of the
  // allowance restarts the measure: the count may have been below the old limit and not below
  // the new one, which the engine then holds to as it should.
  logic [AL_W-1:0] allow_prev_q;  // the allowance output one cycle ago
  logic [AL_W-1:0] allow_min;
  logic [PC_W-1:0] chk_lim;  // the limit in use, as the checker forms it
  logic [2:0] pace_over_q;  // cycles held by the count while the exact count is below the limit

  always_ff @(posedge clk) allow_prev_q <= pace_allow;

  assign allow_min = (allow_prev_q < pace_allow) ? allow_prev_q : pace_allow;
  assign chk_lim   = pace_lim + PC_W'(allow_min);

  always_ff @(posedge clk) begin
    if (rst || !(c0_wait && pace_known && pace_full) || m_sum >= chk_lim
        || pace_allow < allow_prev_q)
      pace_over_q <= '0;
    else if (pace_over_q != 3'd7) pace_over_q <= pace_over_q + 3'd1;
  end

  a_pace_allow_cap :
  assert property (@(posedge clk) disable iff (chk_off) pace_allow <= AL_W'(CAP))
  else $error("ers_dm: read-ahead allowance %0d above its cap %0d", pace_allow, CAP);

  a_pace_hold_bounded :
  assert property (@(posedge clk) disable iff (chk_off) pace_over_q <= 3'(PACE_LAG))
  else
    $error(
        "ers_dm: copy-0 burst held by the read pacing %0d cycles after its count fell below %0d",
        pace_over_q,
        chk_lim
    );

  // The bursts of a copy-0 command count its bytes exactly: their command bytes add up to its
  // length (a cut command ends early and is not compared).
  logic [31:0] c0_len[N_J];  // lengths of the copy-0 commands in arrival order
  logic [1:0] c0_lwp;
  logic [1:0] c0_lrp;
  logic [31:0] c0_acc;  // command bytes of the current copy-0 command's bursts so far

  always_ff @(posedge clk) begin
    if (rst) begin
      c0_lwp <= '0;
      c0_lrp <= '0;
      c0_acc <= '0;
    end else begin
      if (rdcmd_valid && rdcmd_ready && rdcmd_stream == 3'(ers_pkg::RS_COPY0)) begin
        c0_len[c0_lwp] <= rdcmd_len;
        c0_lwp <= c0_lwp + 2'd1;
      end
      if (c0_take && (c0_cut || c0_last)) begin
        c0_acc <= '0;
        c0_lrp <= c0_lrp + 2'd1;
      end else if (c0_take) begin
        c0_acc <= c0_acc + 32'(c0_bytes);
      end
    end
  end

  a_pace_burst_bytes :
  assert property (@(posedge clk) disable iff (chk_off)
      c0_take && !c0_cut && c0_last |-> (c0_acc + 32'(c0_bytes) == c0_len[c0_lrp]))
  else
    $error(
        "ers_dm: copy-0 bursts count %0d bytes of a %0d-byte command",
        c0_acc + 32'(c0_bytes),
        c0_len[c0_lrp]
    );

  a_data_stream_full :
  assert property (@(posedge clk) disable iff (chk_off) dw_valid |-> (dw_nbytes <= ($clog2(
      BW
  ) + 1)'(BW)) && (dw_last || dw_nbytes == ($clog2(
      BW
  ) + 1)'(BW)))
  else $error("ers_dm: data byte stream beat not full before its last");

  a_status_stream_full :
  assert property (@(posedge clk) disable iff (chk_off) sw_valid |-> (sw_nbytes <= ($clog2(
      BW
  ) + 1)'(BW)) && (sw_last || sw_nbytes == ($clog2(
      BW
  ) + 1)'(BW)))
  else $error("ers_dm: status byte stream beat not full before its last");

  // ---------------------------------------------------------------- merge inputs
  function automatic logic contiguous(input logic [P-1:0] v);
    logic [P-1:0] low;
    logic [P-1:0] run;
    low = v & (~v + P'(1));
    run = v + low;  // clears a contiguous run and sets the bit above it
    return (run & v) == '0;
  endfunction

  a_enc_lanes :
  assert property (@(posedge clk) disable iff (chk_off) enc_valid |-> contiguous(enc_lane_vld))
  else $error("ers_dm: encoder beat with non-contiguous valid lanes");

  a_dec_lanes :
  assert property (@(posedge clk) disable iff (chk_off) dec_valid |-> contiguous(dec_lane_vld))
  else $error("ers_dm: decoder beat with non-contiguous valid lanes");

  // ---------------------------------------------------------------- handshakes and grants
  ers_chk_vr #(
      .W   (MG_W),
      .NAME("ers_dm merged")
  ) u_vr_merged (
      .clk    (clk),
      .rst    (rst),
      .valid  (mg_valid),
      .ready  (mg_ready),
      .payload(mg_payload)
  );

  ers_chk_vr #(
      .W   (AXI_DW + $clog2(BW) + 2),
      .NAME("ers_dm data bytes")
  ) u_vr_data (
      .clk    (clk),
      .rst    (rst),
      .valid  (dw_valid),
      .ready  (dw_ready),
      .payload({dw_data, dw_nbytes, dw_last})
  );

  ers_chk_vr #(
      .W   (AXI_DW + $clog2(BW) + 2),
      .NAME("ers_dm status bytes")
  ) u_vr_status (
      .clk    (clk),
      .rst    (rst),
      .valid  (sw_valid),
      .ready  (sw_ready),
      .payload({sw_data, sw_nbytes, sw_last})
  );

  logic [  BQ_W-1:0] bq_payload[N_C];
  logic [AXI_DW+6:0] rd_payload[N_S];

  assign bq_payload = '{bq_payload0, bq_payload1, bq_payload2};
  assign rd_payload = '{
          {rd_perr[0], rd_payload0},
          {rd_perr[1], rd_payload1},
          {rd_perr[2], rd_payload2},
          {rd_perr[3], rd_payload3},
          {rd_perr[4], rd_payload4}
      };

  for (genvar c = 0; c < N_C; c++) begin : g_bq
    ers_chk_vr #(
        .W   (BQ_W),
        .NAME("ers_dm burst queue")
    ) u_vr (
        .clk    (clk),
        .rst    (rst),
        .valid  (bq_valid[c]),
        .ready  (bq_ready[c]),
        .payload(bq_payload[c])
    );
  end

  for (genvar s = 0; s < N_S; s++) begin : g_rd
    ers_chk_vr #(
        .W   (AXI_DW + 6),
        .NAME("ers_dm read data")
    ) u_vr (
        .clk    (clk),
        .rst    (rst),
        .valid  (rd_valid[s]),
        .ready  (rd_ready[s]),
        .payload(rd_payload[s])
    );
  end

  ers_chk_onehot #(
      .N   (N_S),
      .NAME("ers_dm AR scheduler")
  ) u_oh_sched (
      .clk  (clk),
      .rst  (rst),
      .req  (sched_req),
      .grant(sched_grant)
  );

  ers_chk_onehot #(
      .N   (N_S),
      .NAME("ers_dm reorder-buffer read")
  ) u_oh_rob (
      .clk  (clk),
      .rst  (rst),
      .req  (rob_req),
      .grant(rob_grant)
  );

  ers_chk_onehot #(
      .N   (N_C),
      .NAME("ers_dm AW arbiter")
  ) u_oh_aw (
      .clk  (clk),
      .rst  (rst),
      .req  (aw_req),
      .grant(aw_grant)
  );

  ers_chk_onehot #(
      .N   (N_C),
      .NAME("ers_dm write completion")
  ) u_oh_cpl (
      .clk  (clk),
      .rst  (rst),
      .req  (cpl_req),
      .grant(cpl_grant)
  );
  // A read error beat of a data stream cuts its job's remaining bursts: no real burst of a data
  // stream is allocated for a slot marked by an error beat.
  // ---------------------------------------------------------------- parity
  // A model of the W FIFO's parity flags (entry 0 the head): a beat whose buffer word failed
  // its check never leaves with strobes, nor does a later beat of a completion burst (one
  // entry) with such a beat.
  logic [3:0] wf_perr_q;
  logic       cpl_failed_q;  // an earlier beat of the completion burst being pushed failed
  logic       wf_push_zero;  // the pushed beat must leave with WSTRB = 0

  assign wf_push_zero = wf_push_perr || (wf_push_cpl && cpl_failed_q);

  always_ff @(posedge clk) begin
    if (rst) cpl_failed_q <= 1'b0;
    else if (wf_push && wf_push_cpl) cpl_failed_q <= !wf_push_last && wf_push_zero;
  end

  always_ff @(posedge clk) begin
    logic [3:0] m;
    logic [2:0] n;
    if (rst) begin
      wf_perr_q <= '0;
    end else begin
      m = wf_perr_q;
      n = 3'(wf_count);
      if (wvalid && wready) begin
        m = m >> 1;
        n = n - 3'd1;
      end
      if (wf_push) m[n[1:0]] = wf_push_zero;
      wf_perr_q <= m;
    end
  end

  a_perr_wstrb :
  assert property (@(posedge clk) disable iff (chk_off) wvalid && wf_perr_q[0] |-> wstrb == '0)
  else $error("ers_dm: a W beat with a burst-buffer parity error (or after one) has strobes");

  a_perr_wb_one :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(wb_perr_valid))
  else $error("ers_dm: more than one burst-buffer parity report in a cycle");

  a_perr_cpl_flag :
  assert property (@(posedge clk) disable iff (chk_off) cpl_b |-> cpl_par_avail)
  else $error("ers_dm: completion B before its burst's parity flag");

  // Only the data channel (bursts queued on promised bytes) hands a beat over in the cycle it
  // is written; status and completion beats are always read from their buffer RAM, so their
  // parity is always checked.
  a_byp_data_only :
  assert property (@(posedge clk) disable iff (chk_off)
      w_byp |-> w_byp_chan == 2'(ers_pkg::WC_DATA))
  else $error("ers_dm: a status or completion beat bypassed its burst buffer");

  a_err_cut :
  assert property (@(posedge clk) disable iff (chk_off)
      alloc_valid && !alloc_dummy && alloc_stream != 3'(ers_pkg::RS_DESC) |->
      !err_fail[alloc_jslot])
  else $error("ers_dm: burst issued for job slot %0d after its read error", alloc_jslot);

endmodule
