// ers_qm_chk: checker bound into ers_qm (job table, retire order, credits, prefetch, lock).
// Checks, outside reset: completion events (rddone, wrdone, out_done, status records) only for
// busy slots and never past the counts the slot expects; the order mask names only busy slots
// of the same queue; a completion entry is taken only for the oldest unwritten job of its
// queue (by an allocation sequence kept here); a dispatch returned for a computing profile
// frees only a freshly allocated slot, and its queue is not granted while it waits; per queue,
// reserved and unconsumed CQ entries stay below the ring size (counted here from allocations,
// returns and the software head's moves, independently of the design's pointers; software may
// consume an entry, seen in memory, before its B response lands); prefetch entries held and in
// flight never exceed the buffer; a descriptor fetch command of 1 to PF_DEPTH descriptors
// that crosses neither the ring wrap nor a 4 KB boundary; descriptor data and completion landings
// only with a matching outstanding command; the profile lock raised only for a valid profile;
// failed only on busy slots; eng_idle only with no busy slot. Parity: a report that fails a job
// names a busy slot with traffic that is not yet finished (the report precedes the job's
// retire), and the slot is failed with an error status in the next cycle; the prefetch report
// follows, once, each dispatch result CPL_PARITY of RAM PAR_PREFETCH and nothing else, with
// job = 0; an entry taken with status CPL_PARITY carries a RAM number in bits 115:112, zero
// write flag, zero counts. Job fails of the datapath: like a parity report, for a busy slot
// with traffic not yet finished, with an error status, failing the slot in the next cycle; an
// entry taken with CPL_BAD_LIST has zero bits 117:112 and zero counts. Write error reports
// likewise, with a write command outstanding, never on the completion channel.
module ers_qm_chk
  import ers_pkg::*;
  import ers_qm_pkg::*;
#(
    parameter int N_QUEUES   = 8,
    parameter int N_PROFILES = 8
) (
    input logic                                       clk,
    input logic                                       rst,
    // job table state
    input logic        [    N_JOBS-1:0]               busy,
    input logic        [    N_JOBS-1:0]               info_vld,
    input logic        [    N_JOBS-1:0][   RDP_W-1:0] rd_pend,
    input logic        [    N_JOBS-1:0][   WRP_W-1:0] wr_pend,
    input logic        [    N_JOBS-1:0]               out_seen,
    input logic        [    N_JOBS-1:0]               rec_seen,
    input logic        [    N_JOBS-1:0][  N_JOBS-1:0] wait_mask,
    input logic        [    N_JOBS-1:0][ QUEUE_W-1:0] qidx,
    input logic        [    N_JOBS-1:0]               failed,
    input logic        [    N_JOBS-1:0]               acquired,
    input logic        [    N_JOBS-1:0]               finished,
    input cpl_status_e [    N_JOBS-1:0]               status,
    // parity reports (every RAM) and the prefetch report
    input logic        [N_PAR_RAMS-1:0]               perr_valid,
    input logic        [N_PAR_RAMS-1:0]               perr_job,
    input logic        [N_PAR_RAMS-1:0][   JOB_W-1:0] perr_slot,
    input logic                                       jf_valid,
    input logic        [     JOB_W-1:0]               jf_slot,
    // write error reports of data and status bursts (wrdone.err)
    input logic                                       wb_err_valid,
    input logic        [     JOB_W-1:0]               wb_err_slot,
    input wr_chan_e                                   wb_err_chan,
    input cpl_status_e                                jf_status,
    input logic                                       pf_rep_valid,
    input logic                                       pf_rep_job,
    input logic                                       info_valid,
    input cpl_status_e                                info_status,
    input par_ram_e                                   info_ram,
    input logic        [     CPL_W-1:0]               cpl_entry,
    // registered completion events as the table applies them
    input logic                                       ev_rd_v,
    input logic        [     JOB_W-1:0]               ev_rd_slot,
    input logic                                       ev_wr_v,
    input logic        [     JOB_W-1:0]               ev_wr_slot,
    input logic                                       ev_od_v,
    input logic        [     JOB_W-1:0]               ev_od_slot,
    input logic                                       ev_rec_v,
    input logic        [     JOB_W-1:0]               ev_rec_slot,
    // allocation and completion take
    input logic                                       alloc_valid,
    input logic        [     JOB_W-1:0]               alloc_slot,
    input logic        [   QUEUE_W-1:0]               alloc_queue,
    input logic                                       cancel_valid,
    input logic        [     JOB_W-1:0]               cancel_slot,
    input logic        [   QUEUE_W-1:0]               cancel_queue,
    input logic        [  N_QUEUES-1:0]               prof_wait,     // queue waits for a profile
    input logic        [  N_QUEUES-1:0]               q_aborting,
    input logic                                       cpl_take,
    input logic        [     JOB_W-1:0]               cpl_slot,
    // completion ring state and landings
    input logic        [  N_QUEUES-1:0][  RING_W-1:0] cq_size,
    input logic        [  N_QUEUES-1:0][  RING_W-1:0] cq_head,
    input logic        [  N_QUEUES-1:0][  RING_W-1:0] cq_tail,
    input logic        [  N_QUEUES-1:0]               cq_reset,
    input logic                                       land_v,
    input logic        [   QUEUE_W-1:0]               land_q,
    input logic                                       if_valid,
    // prefetch
    input logic        [  N_QUEUES-1:0][PF_CNT_W-1:0] pf_count,
    input logic        [  N_QUEUES-1:0][PF_CNT_W-1:0] pf_inflight,
    input logic                                       desc_beat,
    input logic                                       fq_valid,
    input logic                                       desc_last,
    input logic                                       desc_final,    // expected last beat
    input logic                                       fcmd_take,
    input logic        [    ADDR_W-1:0]               fcmd_addr,
    input logic        [     LEN_W-1:0]               fcmd_len,
    input logic        [    RING_W-1:0]               fcmd_idx,      // ring index of its first
    input logic        [    RING_W-1:0]               fcmd_size,     // ring size of its queue
    // profile lock
    input logic                                       acq_valid,
    input logic        [    PROF_W-1:0]               acq_prof,
    input prof_state_e [N_PROFILES-1:0]               prof_state,
    // engine idle
    input logic                                       eng_idle
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  localparam int SEQ_W = 16;
  localparam int OUT_W = RING_W + 1;

  logic [N_JOBS-1:0][SEQ_W-1:0] seq;  // allocation order of each slot
  logic [SEQ_W-1:0] seq_next;
  logic [N_QUEUES-1:0][OUT_W-1:0] outstanding;  // reserved, not landed
  logic [N_QUEUES-1:0][OUT_W-1:0] unconsumed_q;  // reserved, not consumed, to last cycle's head
  logic [N_QUEUES-1:0][OUT_W-1:0] unconsumed;  // reserved, not consumed by software
  logic [N_QUEUES-1:0][RING_W-1:0] head_q;  // software head in the previous cycle
  logic [N_QUEUES-1:0][RING_W-1:0] consumed;  // entries the head moved past this cycle
  logic take_oldest;
  logic acq_ok;
  logic [N_JOBS-1:0] par_hit;  // a job report names the slot
  logic [N_JOBS-1:0] par_hit_q;
  logic pf_expect_q;  // a dispatch result of CPL_PARITY, RAM PAR_PREFETCH, last cycle
  logic [N_JOBS-1:0] jf_hit;  // a job fail names the slot
  logic [N_JOBS-1:0] jf_hit_q;
  logic [N_JOBS-1:0] wb_hit;  // a write error report names the slot
  logic [N_JOBS-1:0] wb_hit_q;

  always_comb begin
    for (int s = 0; s < N_JOBS; s++) jf_hit[s] = jf_valid && jf_slot == JOB_W'(s);
    for (int s = 0; s < N_JOBS; s++) wb_hit[s] = wb_err_valid && wb_err_slot == JOB_W'(s);
  end

  always_comb begin
    for (int s = 0; s < N_JOBS; s++) begin
      par_hit[s] = 1'b0;
      for (int r = 0; r < N_PAR_RAMS; r++) begin
        if (perr_valid[r] && perr_job[r] && perr_slot[r] == JOB_W'(s)) par_hit[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      par_hit_q   <= '0;
      jf_hit_q    <= '0;
      wb_hit_q    <= '0;
      pf_expect_q <= 1'b0;
    end else begin
      par_hit_q   <= par_hit;
      jf_hit_q    <= jf_hit;
      wb_hit_q    <= wb_hit;
      pf_expect_q <= info_valid && info_status == CPL_PARITY && info_ram == PAR_PREFETCH;
    end
  end

  // ---------------------------------------------------------------- reference bookkeeping
  always_ff @(posedge clk) begin
    if (rst) begin
      seq_next <= '0;
    end else if (alloc_valid) begin
      seq_next <= seq_next + SEQ_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < N_JOBS; s++) begin
      if (alloc_valid && alloc_slot == JOB_W'(s)) seq[s] <= seq_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        outstanding[q] <= outstanding[q] + OUT_W'(alloc_valid && alloc_queue == QUEUE_W'(q)) -
            OUT_W'(land_v && land_q == QUEUE_W'(q)) -
            OUT_W'(cancel_valid && cancel_queue == QUEUE_W'(q));
      end
    end
  end

  // Reserved entries not yet consumed by software. The software head may pass the CQ tail:
  // an entry is in memory, and owned by software by its phase bit, before its B response
  // lands, so the count follows the head's moves and not the tail. The count as of this cycle
  // (allocations up to the previous cycle, this cycle's head) matches the registered
  // eligibility of the design, which sees the head of this cycle and the previous grants.
  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      consumed[q] = (cq_head[q] >= head_q[q]) ? cq_head[q] - head_q[q] :
          cq_head[q] + cq_size[q] - head_q[q];
      // A head moved past entries that were never reserved is a software error outside the
      // credit rule (register tests write the doorbell freely): the count stops at zero.
      unconsumed[q] = (OUT_W'(consumed[q]) > unconsumed_q[q]) ? '0 :
          unconsumed_q[q] - OUT_W'(consumed[q]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      unconsumed_q <= '0;
      head_q <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        head_q[q] <= cq_head[q];
        if (cq_reset[q]) begin
          unconsumed_q[q] <= '0;
        end else begin
          unconsumed_q[q] <= unconsumed[q] + OUT_W'(alloc_valid && alloc_queue == QUEUE_W'(q)) -
              OUT_W'(cancel_valid && cancel_queue == QUEUE_W'(q));
        end
      end
    end
  end

  always_comb begin
    take_oldest = 1'b1;
    for (int s = 0; s < N_JOBS; s++) begin
      if (busy[s] && JOB_W'(s) != cpl_slot && qidx[s] == qidx[cpl_slot] &&
          (seq[s] - seq[cpl_slot]) >= (SEQ_W'(1) << (SEQ_W - 1))) begin
        take_oldest = 1'b0;
      end
    end
  end

  always_comb begin
    acq_ok = 1'b0;
    for (int p = 0; p < N_PROFILES; p++) begin
      if (acq_prof == PROF_W'(p) && prof_state[p] == PS_VALID) acq_ok = 1'b1;
    end
  end

  // ---------------------------------------------------------------- completion events
  a_rd_busy :
  assert property (@(posedge clk) disable iff (chk_off)
      ev_rd_v |-> busy[ev_rd_slot] && info_vld[ev_rd_slot] && rd_pend[ev_rd_slot] != '0)
  else $error("ers_qm: rddone for a slot with no read command outstanding");

  a_wr_busy :
  assert property (@(posedge clk) disable iff (chk_off)
      ev_wr_v |-> busy[ev_wr_slot] && info_vld[ev_wr_slot] && wr_pend[ev_wr_slot] != '0)
  else $error("ers_qm: wrdone for a slot with no write command outstanding");

  a_od_busy :
  assert property (@(posedge clk) disable iff (chk_off)
      ev_od_v |-> busy[ev_od_slot] && info_vld[ev_od_slot] && !out_seen[ev_od_slot])
  else $error("ers_qm: out_done for a slot that expects none");

  a_rec_busy :
  assert property (@(posedge clk) disable iff (chk_off)
      ev_rec_v |-> busy[ev_rec_slot] && info_vld[ev_rec_slot] && !rec_seen[ev_rec_slot])
  else $error("ers_qm: status record for a slot that expects none");

  // ---------------------------------------------------------------- retire order
  for (genvar s = 0; s < N_JOBS; s++) begin : g_slot
    a_mask_busy :
    assert property (@(posedge clk) disable iff (chk_off) (wait_mask[s] & ~busy) == '0)
    else $error("ers_qm: order mask of slot %0d names a free slot", s);

    a_failed_busy :
    assert property (@(posedge clk) disable iff (chk_off) failed[s] |-> busy[s])
    else $error("ers_qm: slot %0d failed while free", s);
  end

  a_cancel_new :
  assert property (@(posedge clk) disable iff (chk_off)
      cancel_valid |-> busy[cancel_slot] && !info_vld[cancel_slot] &&
      !(cpl_take && cpl_slot == cancel_slot))
  else $error("ers_qm: dispatch returned a slot that is not freshly allocated");

  a_cancel_no_alloc :
  assert property (@(posedge clk) disable iff (chk_off) cancel_valid |-> !alloc_valid)
  else $error("ers_qm: allocation while a dispatch is returned");

  a_prof_wait_grant :
  assert property (@(posedge clk) disable iff (chk_off)
      alloc_valid |-> !prof_wait[alloc_queue] || q_aborting[alloc_queue])
  else $error("ers_qm: queue %0d granted while it waits for a computing profile", alloc_queue);

  a_take_busy :
  assert property (@(posedge clk) disable iff (chk_off) cpl_take |-> busy[cpl_slot])
  else $error("ers_qm: completion taken for a free slot");

  a_take_oldest :
  assert property (@(posedge clk) disable iff (chk_off) cpl_take |-> take_oldest)
  else $error("ers_qm: completion entry out of submission order");

  // ---------------------------------------------------------------- credits and rings
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_queue
    a_cq_credit :
    assert property (@(posedge clk) disable iff (chk_off || cq_reset[q])
        cq_size[q] > RING_W'(1) |-> unconsumed[q] < OUT_W'(cq_size[q]))
    else $error("ers_qm: queue %0d: CQ entries reserved beyond the ring", q);

    a_cq_land :
    assert property (@(posedge clk) disable iff (chk_off || cq_reset[q])
        land_v && land_q == QUEUE_W'(q) |-> outstanding[q] != '0)
    else $error("ers_qm: queue %0d: completion entry landed with none reserved", q);

    a_pf_room :
    assert property (@(posedge clk) disable iff (chk_off)
        ({1'b0, pf_count[q]} + {1'b0, pf_inflight[q]}) <= (PF_CNT_W + 1)'(PF_DEPTH))
    else $error("ers_qm: queue %0d: prefetch buffer overfilled", q);
  end

  a_land_inflight :
  assert property (@(posedge clk) disable iff (chk_off) land_v |-> if_valid)
  else $error("ers_qm: completion wrdone with no completion write outstanding");

  a_fetch_len :
  assert property (@(posedge clk) disable iff (chk_off)
      fcmd_take |-> fcmd_len[DESC_SHIFT-1:0] == '0 && fcmd_len != '0 &&
      fcmd_len <= LEN_W'(PF_DEPTH * DESC_BYTES))
  else $error("ers_qm: descriptor fetch of %0d bytes", fcmd_len);

  a_fetch_4k :
  assert property (@(posedge clk) disable iff (chk_off)
      fcmd_take |-> ({1'b0, fcmd_addr[11:0]} + 13'(fcmd_len)) <= 13'(AXI_4K))
  else $error("ers_qm: descriptor fetch at 0x%0h crosses 4 KB", fcmd_addr);

  a_fetch_wrap :
  assert property (@(posedge clk) disable iff (chk_off)
      fcmd_take |-> ({1'b0, fcmd_idx} + (RING_W + 1)'(fcmd_len >> DESC_SHIFT)) <=
      {1'b0, fcmd_size})
  else $error("ers_qm: descriptor fetch crosses the ring wrap");

  a_desc_cmd :
  assert property (@(posedge clk) disable iff (chk_off) desc_beat |-> fq_valid)
  else $error("ers_qm: descriptor data with no fetch command outstanding");

  a_desc_last :
  assert property (@(posedge clk) disable iff (chk_off) desc_beat && desc_final |-> desc_last)
  else $error("ers_qm: descriptor command longer than requested");

  // ---------------------------------------------------------------- parity
  for (genvar s = 0; s < N_JOBS; s++) begin : g_par_slot
    a_par_live :
    assert property (@(posedge clk) disable iff (chk_off)
        par_hit[s] |-> busy[s] && acquired[s] && !finished[s])
    else $error("ers_qm: parity report for slot %0d after its job's last event, or no job", s);

    a_par_fails :
    assert property (@(posedge clk) disable iff (chk_off)
        par_hit_q[s] |-> failed[s] && status[s] != CPL_OK)
    else $error("ers_qm: parity report did not fail the job of slot %0d", s);
  end

  a_pf_report :
  assert property (@(posedge clk) disable iff (chk_off) pf_rep_valid == pf_expect_q)
  else $error("ers_qm: prefetch parity report without its CPL_PARITY dispatch, or missing");

  a_pf_report_job :
  assert property (@(posedge clk) disable iff (chk_off) pf_rep_valid |-> !pf_rep_job)
  else $error("ers_qm: prefetch parity report names a job");

  a_cpl_parity :
  assert property (@(posedge clk) disable iff (chk_off)
      cpl_take && cpl_entry[CPL_STATUS_LSB+:8] == CPL_PARITY |->
      cpl_entry[CPL_PAR_RAM_LSB+:PAR_RAM_W] < PAR_RAM_W'(N_PAR_RAMS) &&
      cpl_entry[CPL_PAR_RAM_LSB+PAR_RAM_W+:2] == '0 && cpl_entry[CPL_NCW_LSB+:64] == '0)
  else $error("ers_qm: CPL_PARITY entry with a bad RAM field, write bits or counts");

  // ---------------------------------------------------------------- job fails of the datapath
  for (genvar s = 0; s < N_JOBS; s++) begin : g_jf_slot
    a_jf_live :
    assert property (@(posedge clk) disable iff (chk_off)
        jf_hit[s] |-> busy[s] && acquired[s] && !finished[s])
    else $error("ers_qm: job fail for slot %0d after its job's last event, or no job", s);

    a_jf_fails :
    assert property (@(posedge clk) disable iff (chk_off)
        jf_hit_q[s] |-> failed[s] && status[s] != CPL_OK)
    else $error("ers_qm: job fail did not fail the job of slot %0d", s);
  end

  // ---------------------------------------------------------------- write error reports
  // A data or status burst's error comes before its command's wrdone: the job is live, with a
  // write command outstanding, and fails in the next cycle.
  for (genvar s = 0; s < N_JOBS; s++) begin : g_wb_slot
    a_wb_err_live :
    assert property (@(posedge clk) disable iff (chk_off)
        wb_hit[s] |-> busy[s] && acquired[s] && !finished[s] && wr_pend[s] != '0)
    else $error("ers_qm: write error report for slot %0d without a live write command", s);

    a_wb_err_fails :
    assert property (@(posedge clk) disable iff (chk_off)
        wb_hit_q[s] |-> failed[s] && status[s] != CPL_OK)
    else $error("ers_qm: write error report did not fail the job of slot %0d", s);
  end

  a_wb_err_chan :
  assert property (@(posedge clk) disable iff (chk_off) wb_err_valid |-> wb_err_chan != WC_CPL)
  else $error("ers_qm: write error report on the completion channel");

  a_jf_status :
  assert property (@(posedge clk) disable iff (chk_off) jf_valid |-> jf_status != CPL_OK)
  else $error("ers_qm: job fail with status OK");

  a_cpl_bad_list :
  assert property (@(posedge clk) disable iff (chk_off)
      cpl_take && cpl_entry[CPL_STATUS_LSB+:8] == CPL_BAD_LIST |->
      cpl_entry[CPL_RESP_LSB+:6] == '0 && cpl_entry[CPL_NCW_LSB+:64] == '0)
  else $error("ers_qm: CPL_BAD_LIST entry with response, stream, write bits or counts");

  // ---------------------------------------------------------------- lock and idle
  a_acq_valid :
  assert property (@(posedge clk) disable iff (chk_off) acq_valid |-> acq_ok)
  else $error("ers_qm: profile lock raised for a profile that is not valid");

  a_idle :
  assert property (@(posedge clk) disable iff (chk_off) eng_idle |-> busy == '0)
  else $error("ers_qm: idle with a busy job slot");

endmodule
