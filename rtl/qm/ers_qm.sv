// ers_qm: queue manager. N_QUEUES submission rings of 32-byte descriptors and completion rings
// of 16-byte entries; descriptor prefetch (ers_qm_fetch), weighted round-robin dispatch with
// the descriptor checks (ers_qm_disp), command issue (ers_qm_issue), the job and retire table
// of N_JOBS slots (ers_qm_jobtab), completion writes with coalesced events (ers_qm_cpl) and the
// queue registers (ers_qm_regs). All of them run concurrently: a job is fetched, dispatched,
// issued and retired while others are in flight.
// Latency (idle engine, no stalls): descriptor's last beat to dispatch grant two cycles; grant
// to the job and the data write command seven cycles, to the first read command eight; a job's
// last completion event to its entry's write command five cycles; the entry's wrdone to CQ tail
// and cq_event two cycles. Throughput: one dispatch every three cycles, one completion entry
// every two cycles, one read command per cycle.
// Handshakes: valid/ready on rdcmd, desc_rd, data_wcmd, status_wcmd, cpl_wcmd, cpl_wdata and
// job, all outputs from registers; rddone, wrdone, out_done and rec are monitored pulses, and
// so are the job failures on perr, jobfail and wrdone (a write burst's error response).
module ers_qm
  import ers_pkg::*;
  import ers_qm_pkg::*;
#(
    parameter int N_QUEUES   = 8,
    parameter int AXI_DW     = 128,
    parameter int P          = 16,
    parameter int T_MAX      = 16,
    parameter int N_PROFILES = 8
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
    ers_perr_if.src perr_out,  // 0 descriptor prefetch
    ers_perr_if.dst perr,  // every RAM (ers_pkg::par_ram_e): job failures
    ers_jobfail_if.dst jobfail,  // job failures of the datapath (rebuild: bad position list)
    // register bus (queue range)
    ers_regbus_if.unit bus,
    // engine control and status
    input logic eng_enable,
    output logic eng_idle,
    output logic [N_QUEUES-1:0] cq_event,
    output logic err_job,
    // read commands, descriptor data, read completions
    ers_rdcmd_if.src rdcmd,
    ers_rddata_if.dst desc_rd,
    ers_rddone_if.dst rddone,
    // write commands, completion entry data, write completions
    ers_wrcmd_if.src data_wcmd,
    ers_wrcmd_if.src status_wcmd,
    ers_wrcmd_if.src cpl_wcmd,
    ers_wrdata_if.src cpl_wdata,
    ers_wrdone_if.dst wrdone,
    // output merge: last codeword of a job passed
    ers_evt_if.dst out_done,
    // jobs to the packer, per-slot failed state, status records
    ers_job_if.src job,
    ers_jobstat_if.src jobstat,
    ers_rec_if.mon rec,
    // profile lock and profile table
    ers_prof_if.lock prof_lock,
    ers_prof_if.user prof,
    // state and events observed by the debug and performance monitor
    ers_qmmon_if.src mon
);
  if (N_QUEUES < 1 || N_QUEUES > 8) begin : g_bad_param0
    $fatal(1, "ers_qm: N_QUEUES must be 1..8");
  end
  if (AXI_DW != 32 && AXI_DW != 64 && AXI_DW != 128 && AXI_DW != 256) begin : g_bad_param1
    $fatal(1, "ers_qm: AXI_DW must be 32, 64, 128 or 256");
  end
  if (P < 1 || T_MAX < 1 || N_PROFILES < 1 || N_PROFILES > 8) begin : g_bad_param2
    $fatal(1, "ers_qm: P and T_MAX must be positive, N_PROFILES 1..8");
  end

  // ---------------------------------------------------------------- queue configuration
  logic      [   N_QUEUES-1:0][  ADDR_W-1:0] sq_base;
  logic      [   N_QUEUES-1:0][  RING_W-1:0] sq_size;
  logic      [   N_QUEUES-1:0][  RING_W-1:0] sq_tail;
  logic      [   N_QUEUES-1:0][  ADDR_W-1:0] cq_base;
  logic      [   N_QUEUES-1:0][  RING_W-1:0] cq_size;
  logic      [   N_QUEUES-1:0][  RING_W-1:0] cq_head;
  logic      [   N_QUEUES-1:0]               sq_reset;
  logic      [   N_QUEUES-1:0]               cq_reset;
  logic      [   N_QUEUES-1:0]               q_enable;
  logic      [   N_QUEUES-1:0]               q_aborting;
  logic      [   N_QUEUES-1:0]               abort_start;
  logic      [   N_QUEUES-1:0][         7:0] weight;
  logic      [   N_QUEUES-1:0][        23:0] addr_ext;
  logic      [   N_QUEUES-1:0][         7:0] coal_count;
  logic      [   N_QUEUES-1:0][        15:0] coal_timeout;

  // ---------------------------------------------------------------- engine state
  logic      [   N_QUEUES-1:0][  RING_W-1:0] sq_head;
  logic      [   N_QUEUES-1:0][  RING_W-1:0] cq_tail;
  logic      [   N_QUEUES-1:0][  RING_W-1:0] resv_ptr;
  logic      [   N_QUEUES-1:0][PF_CNT_W-1:0] pf_count;
  logic      [   N_QUEUES-1:0][PF_CNT_W-1:0] pf_inflight;
  logic      [   N_QUEUES-1:0]               q_quiet;
  logic      [   N_QUEUES-1:0]               q_run;
  logic      [   N_QUEUES-1:0]               fetch_en;
  logic                                      fetch_busy;
  logic                                      issue_busy;
  logic                                      cpl_busy;
  logic      [   N_QUEUES-1:0]               cq_wr_err;  // a completion entry's write failed
  logic      [   N_QUEUES-1:0]               abort_event;  // an abort has completed
  logic                                      cpl_err_job;

  // ---------------------------------------------------------------- fetch to dispatch
  logic                                      fcmd_valid;
  logic                                      fcmd_take;
  logic      [     ADDR_W-1:0]               fcmd_addr;
  logic      [      LEN_W-1:0]               fcmd_len;
  logic                                      pop_valid;
  logic      [    QUEUE_W-1:0]               pop_q;
  pf_entry_t                                 pop_entry;
  logic      [   N_QUEUES-1:0]               pop_pend;
  logic                                      unpop_valid;
  logic      [    QUEUE_W-1:0]               unpop_q;
  logic                                      pop_perr;
  logic                                      pop_perr_tag;
  logic                                      pop_perr_head;
  logic      [ PAR_ADDR_W-1:0]               pop_addr;
  logic                                      pf_perr_valid;
  logic      [ PAR_ADDR_W-1:0]               pf_perr_addr;

  // ---------------------------------------------------------------- dispatch to table, issue
  logic      [     N_JOBS-1:0]               slot_busy;
  logic      [     N_JOBS-1:0]               slot_aborted;
  logic                                      alloc_valid;
  logic      [      JOB_W-1:0]               alloc_slot;
  logic      [    QUEUE_W-1:0]               alloc_queue;
  logic      [     RING_W-1:0]               alloc_cq_idx;
  logic                                      alloc_phase;
  logic                                      cancel_valid;
  logic      [      JOB_W-1:0]               cancel_slot;
  logic                                      info_valid;
  logic      [      JOB_W-1:0]               info_slot;
  jt_info_t                                  info;
  logic                                      hdr_valid;
  logic      [      JOB_W-1:0]               hdr_slot;
  cmd_hdr_t                                  hdr;
  logic                                      len_valid;
  logic      [      JOB_W-1:0]               len_slot;
  logic      [     XLEN_W-1:0]               len_cw;
  logic      [     XLEN_W-1:0]               len_aux;
  logic                                      st_valid;
  logic      [      JOB_W-1:0]               st_slot;
  logic      [   CW_IDX_W-1:0]               st_count;
  logic      [DESC_ADDR_W-1:0]               st_lo;
  logic                                      st_c;

  // ---------------------------------------------------------------- table to writer
  logic      [     N_JOBS-1:0]               cpl_ready;
  logic                                      cpl_take;
  logic      [      JOB_W-1:0]               cpl_slot;
  cpl_info_t                                 cpl_info;

  // ---------------------------------------------------------------- queue state
  // A ring of fewer than two entries is not configured: the queue fetches only when both its
  // rings are configured (a fetched descriptor must be able to complete), and dispatches only
  // with a configured CQ. A queue is quiet when nothing accepted is left: no descriptor
  // prefetched or being fetched, and every reserved CQ entry has landed (the reservation
  // pointer equals the tail).
  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      q_quiet[q] = (pf_count[q] == '0) && (pf_inflight[q] == '0) && (resv_ptr[q] == cq_tail[q]);
      q_run[q] = eng_enable && q_enable[q];
      fetch_en[q] = q_run[q] && !q_aborting[q] && (sq_size[q] > RING_W'(1)) &&
          (cq_size[q] > RING_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      eng_idle <= 1'b1;
    end else begin
      eng_idle <= (q_quiet == '1) && !fetch_busy && !issue_busy && !cpl_busy;
    end
  end

  // ---------------------------------------------------------------- blocks
  ers_qm_regs #(
      .N_QUEUES(N_QUEUES)
  ) u_regs (
      .clk         (clk),
      .rst         (rst),
      .bus         (bus),
      .sq_head     (sq_head),
      .cq_tail     (cq_tail),
      .q_quiet     (q_quiet),
      .sq_base     (sq_base),
      .sq_size     (sq_size),
      .sq_tail     (sq_tail),
      .cq_base     (cq_base),
      .cq_size     (cq_size),
      .cq_head     (cq_head),
      .sq_reset    (sq_reset),
      .cq_reset    (cq_reset),
      .q_enable    (q_enable),
      .q_aborting  (q_aborting),
      .abort_start (abort_start),
      .abort_event (abort_event),
      .cq_wr_err   (cq_wr_err),
      .weight      (weight),
      .addr_ext    (addr_ext),
      .coal_count  (coal_count),
      .coal_timeout(coal_timeout)
  );

  ers_qm_fetch #(
      .N_QUEUES(N_QUEUES),
      .AXI_DW  (AXI_DW)
  ) u_fetch (
      .clk          (clk),
      .rst          (rst),
      .par_inj      (par_inj),
      .sq_base      (sq_base),
      .sq_size      (sq_size),
      .sq_tail      (sq_tail),
      .sq_reset     (sq_reset),
      .fetch_en     (fetch_en),
      .fcmd_valid   (fcmd_valid),
      .fcmd_take    (fcmd_take),
      .fcmd_addr    (fcmd_addr),
      .fcmd_len     (fcmd_len),
      .desc_rd      (desc_rd),
      .sq_head      (sq_head),
      .pf_count     (pf_count),
      .pf_inflight  (pf_inflight),
      .fetch_busy   (fetch_busy),
      .pop_valid    (pop_valid),
      .pop_q        (pop_q),
      .pop_entry    (pop_entry),
      .pop_pend     (pop_pend),
      .unpop_valid  (unpop_valid),
      .unpop_q      (unpop_q),
      .pop_perr     (pop_perr),
      .pop_perr_tag (pop_perr_tag),
      .pop_perr_head(pop_perr_head),
      .pop_addr     (pop_addr)
  );

  ers_qm_disp #(
      .N_QUEUES  (N_QUEUES),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_disp (
      .clk          (clk),
      .rst          (rst),
      .q_run        (q_run),
      .q_aborting   (q_aborting),
      .pf_count     (pf_count),
      .weight       (weight),
      .addr_ext     (addr_ext),
      .cq_size      (cq_size),
      .cq_head      (cq_head),
      .cq_reset     (cq_reset),
      .resv_ptr     (resv_ptr),
      .pop_valid    (pop_valid),
      .pop_q        (pop_q),
      .pop_entry    (pop_entry),
      .pop_pend     (pop_pend),
      .unpop_valid  (unpop_valid),
      .unpop_q      (unpop_q),
      .pop_perr     (pop_perr),
      .pop_perr_tag (pop_perr_tag),
      .pop_perr_head(pop_perr_head),
      .sq_head      (sq_head),
      .pop_addr     (pop_addr),
      .pf_perr_valid(pf_perr_valid),
      .pf_perr_addr (pf_perr_addr),
      .slot_busy    (slot_busy),
      .slot_aborted (slot_aborted),
      .alloc_valid  (alloc_valid),
      .alloc_slot   (alloc_slot),
      .alloc_queue  (alloc_queue),
      .alloc_cq_idx (alloc_cq_idx),
      .alloc_phase  (alloc_phase),
      .cancel_valid (cancel_valid),
      .cancel_slot  (cancel_slot),
      .info_valid   (info_valid),
      .info_slot    (info_slot),
      .info         (info),
      .prof         (prof),
      .acq_valid    (prof_lock.acq_valid),
      .acq_prof     (prof_lock.acq_prof),
      .hdr_valid    (hdr_valid),
      .hdr_slot     (hdr_slot),
      .hdr          (hdr),
      .len_valid    (len_valid),
      .len_slot     (len_slot),
      .len_cw       (len_cw),
      .len_aux      (len_aux),
      .st_valid     (st_valid),
      .st_slot      (st_slot),
      .st_count     (st_count),
      .st_lo        (st_lo),
      .st_c         (st_c)
  );

  ers_qm_issue u_issue (
      .clk        (clk),
      .rst        (rst),
      .hdr_valid  (hdr_valid),
      .hdr_slot   (hdr_slot),
      .hdr        (hdr),
      .len_valid  (len_valid),
      .len_slot   (len_slot),
      .len_cw     (len_cw),
      .len_aux    (len_aux),
      .st_valid   (st_valid),
      .st_slot    (st_slot),
      .st_count   (st_count),
      .st_lo      (st_lo),
      .st_c       (st_c),
      .fcmd_valid (fcmd_valid),
      .fcmd_take  (fcmd_take),
      .fcmd_addr  (fcmd_addr),
      .fcmd_len   (fcmd_len),
      .rdcmd      (rdcmd),
      .data_wcmd  (data_wcmd),
      .status_wcmd(status_wcmd),
      .job        (job),
      .issue_busy (issue_busy)
  );

  ers_qm_jobtab #(
      .N_QUEUES(N_QUEUES),
      .T_MAX   (T_MAX)
  ) u_jobtab (
      .clk         (clk),
      .rst         (rst),
      .alloc_valid (alloc_valid),
      .alloc_slot  (alloc_slot),
      .alloc_queue (alloc_queue),
      .alloc_cq_idx(alloc_cq_idx),
      .alloc_phase (alloc_phase),
      .cancel_valid(cancel_valid),
      .cancel_slot (cancel_slot),
      .info_valid  (info_valid),
      .info_slot   (info_slot),
      .info        (info),
      .out_done    (out_done),
      .rddone      (rddone),
      .wrdone      (wrdone),
      .rec         (rec),
      .perr_valid  (perr.valid),
      .perr_job    (perr.job),
      .perr_slot   (perr.slot),
      .jf_valid    (jobfail.valid),
      .jf_slot     (jobfail.slot),
      .jf_status   (jobfail.status),
      .abort_start (abort_start),
      .slot_busy   (slot_busy),
      .slot_aborted(slot_aborted),
      .jobstat     (jobstat),
      .cpl_ready   (cpl_ready),
      .cpl_take    (cpl_take),
      .cpl_slot    (cpl_slot),
      .cpl_info    (cpl_info),
      .rel_valid   (prof_lock.rel_valid),
      .rel_prof    (prof_lock.rel_prof)
  );

  ers_qm_cpl #(
      .N_QUEUES(N_QUEUES),
      .AXI_DW  (AXI_DW)
  ) u_cpl (
      .clk         (clk),
      .rst         (rst),
      .cpl_ready   (cpl_ready),
      .cpl_take    (cpl_take),
      .cpl_slot    (cpl_slot),
      .cpl_info    (cpl_info),
      .cq_base     (cq_base),
      .cq_size     (cq_size),
      .cq_reset    (cq_reset),
      .coal_count  (coal_count),
      .coal_timeout(coal_timeout),
      .cpl_wcmd    (cpl_wcmd),
      .cpl_wdata   (cpl_wdata),
      .wrdone      (wrdone),
      .cq_tail     (cq_tail),
      .cq_event    (cq_event),
      .err_job     (cpl_err_job),
      .cq_wr_err   (cq_wr_err),
      .cpl_busy    (cpl_busy)
  );

  // The error interrupt's job cause: an entry with an error status or whose own write
  // failed landed, or a queue abort completed (its last entry landed).
  always_ff @(posedge clk) begin
    if (rst) begin
      err_job <= 1'b0;
    end else begin
      err_job <= cpl_err_job || (abort_event != '0);
    end
  end

  // ---------------------------------------------------------------- monitor
  assign mon.sq_head = sq_head;
  assign mon.sq_tail = sq_tail;
  assign mon.sq_size = sq_size;
  assign mon.cq_head = cq_head;
  assign mon.cq_tail = cq_tail;
  assign mon.cq_size = cq_size;
  assign mon.alloc_valid = alloc_valid;
  assign mon.alloc_slot = alloc_slot;
  assign mon.alloc_queue = alloc_queue;
  assign mon.info_valid = info_valid;
  assign mon.info_slot = info_slot;
  assign mon.info_tag = info.tag;
  assign mon.info_count = info.count;
  assign mon.info_encode = info.encode;
  assign mon.info_prof = info.prof;
  assign mon.info_status = info.status;
  assign mon.cpl_valid = cpl_take;
  assign mon.cpl_slot = cpl_slot;
  assign mon.cpl_tag = cpl_info.entry[CPL_TAG_LSB+:TAG_W];
  assign mon.cpl_status = cpl_info.entry[CPL_STATUS_LSB+:8];
  assign mon.cpl_queue = cpl_info.entry[CPL_QUEUE_LSB+:QUEUE_W];
  assign mon.cpl_ncw = cpl_info.entry[CPL_NCW_LSB+:16];
  assign mon.cpl_nsym = cpl_info.entry[CPL_NSYM_LSB+:32];
  assign mon.abort_start = abort_start;


  // ---------------------------------------------------------------- parity error reports
  // Entry 0, the descriptor prefetch RAM: a failing entry used by the dispatcher (registered
  // there). It belongs to no job slot: the descriptor completes as CPL_PARITY itself. The
  // reports of every RAM fail their jobs in the job table; their addresses are not needed.
  assign perr_out.valid = pf_perr_valid;
  assign perr_out.addr = pf_perr_addr;
  assign perr_out.job = 1'b0;
  assign perr_out.slot = '0;
  logic unused_perr_addr;
  assign unused_perr_addr = ^perr.addr;
endmodule
