// ers_qm_jobtab: job table and retire table of the queue manager (N_JOBS slots).
// A slot is allocated at the dispatch grant (queue, reserved CQ entry, the set of earlier
// jobs of the same queue it must wait for), characterised when the dispatch checks resolve
// (read and write commands to complete, whether out_done and status records are expected),
// then tracks its completions: read and write command completions count down, out_done and the
// record of the last codeword are noted, records add up the completion counts. An error
// response (of a command, or of a write burst: wrdone.err) marks the slot failed and records
// the first error; a queue abort marks every
// unfinished slot of the queue failed and aborted. A finished slot whose earlier same-queue
// jobs have all had their completion entries issued is ready for the completion writer; the
// take frees the slot and releases its profile lock (registered pulse). A parity error report
// (perr_*, registered by the reporting unit) fails its slot's job like a read error, with
// CPL_PARITY and the RAM number; a job fail of the datapath (jf_*, the rebuild unit's bad
// position list) likewise, with the status it gives.
// Latency: completion inputs are registered once before they update the table, so cpl_ready
// follows the last completion event by two cycles; write burst errors, parity reports and job
// fails act in their own cycle.
// Handshakes: none (pulses, monitor).
module ers_qm_jobtab
  import ers_pkg::*;
  import ers_qm_pkg::*;
#(
    parameter int N_QUEUES = 8,
    parameter int T_MAX    = 16
) (
    input  logic                                          clk,
    input  logic                                          rst,
    // allocation at the dispatch grant
    input  logic                                          alloc_valid,
    input  logic              [     JOB_W-1:0]            alloc_slot,
    input  logic              [   QUEUE_W-1:0]            alloc_queue,
    input  logic              [    RING_W-1:0]            alloc_cq_idx,
    input  logic                                          alloc_phase,
    // allocation undone at the dispatch check (job returned for a computing profile)
    input  logic                                          cancel_valid,
    input  logic              [     JOB_W-1:0]            cancel_slot,
    // dispatch check result
    input  logic                                          info_valid,
    input  logic              [     JOB_W-1:0]            info_slot,
    input  jt_info_t                                      info,
    // completion events of the datapath and data mover
           ers_evt_if.dst                                 out_done,
           ers_rddone_if.dst                              rddone,
           ers_wrdone_if.dst                              wrdone,
           ers_rec_if.mon                                 rec,
    // parity error reports of every RAM (ers_pkg::par_ram_e order)
    input  logic              [N_PAR_RAMS-1:0]            perr_valid,
    input  logic              [N_PAR_RAMS-1:0]            perr_job,
    input  logic              [N_PAR_RAMS-1:0][JOB_W-1:0] perr_slot,
    // job fail of the datapath (registered by the reporting unit)
    input  logic                                          jf_valid,
    input  logic              [     JOB_W-1:0]            jf_slot,
    input  cpl_status_e                                   jf_status,
    // queue abort (first cycle of each abort)
    input  logic              [  N_QUEUES-1:0]            abort_start,
    // slot state
    output logic              [    N_JOBS-1:0]            slot_busy,
    output logic              [    N_JOBS-1:0]            slot_aborted,
           ers_jobstat_if.src                             jobstat,
    // completion writer
    output logic              [    N_JOBS-1:0]            cpl_ready,
    input  logic                                          cpl_take,
    input  logic              [     JOB_W-1:0]            cpl_slot,
    output cpl_info_t                                     cpl_info,      // of cpl_slot
    // profile lock release
    output logic                                          rel_valid,
    output logic              [    PROF_W-1:0]            rel_prof
);
  if (N_QUEUES < 1 || N_QUEUES > 8) begin : g_bad_param0
    $fatal(1, "ers_qm_jobtab: N_QUEUES must be 1..8");
  end

  // Symbols corrected per job: a correctable codeword corrects at most n-k <= 2*T_MAX symbols
  // (errors and erasures), a job has at most 2^CW_IDX_W - 1 codewords.
  localparam int NSYM_MAX = ((1 << CW_IDX_W) - 1) * 2 * T_MAX;
  localparam int NSYM_W = $clog2(NSYM_MAX + 1);
  if (T_MAX < 1 || NSYM_W > 32 || 2 * T_MAX > 511) begin : g_bad_param1
    $fatal(1, "ers_qm_jobtab: T_MAX must be 1..255");
  end

  // ---------------------------------------------------------------- registered events
  logic ev_od_v;
  logic [JOB_W-1:0] ev_od_slot;
  logic ev_rd_v;
  logic [JOB_W-1:0] ev_rd_slot;
  logic [1:0] ev_rd_resp;
  rd_stream_e ev_rd_stream;
  logic ev_wr_v;
  logic [JOB_W-1:0] ev_wr_slot;
  logic [1:0] ev_wr_resp;
  wr_chan_e ev_wr_chan;
  logic ev_rec_v;
  logic [JOB_W-1:0] ev_rec_slot;
  logic ev_rec_last;
  logic ev_rec_cnt;  // not discarded: a processed codeword
  logic ev_rec_unc;
  logic [8:0] ev_rec_sym;  // errors + erasures of a correctable codeword

  // ---------------------------------------------------------------- slot state (control)
  logic [N_JOBS-1:0] busy;
  logic [N_JOBS-1:0] info_vld;
  logic [N_JOBS-1:0] acquired;  // holds a profile lock
  logic [N_JOBS-1:0] aborted;
  logic [N_JOBS-1:0] failed;
  logic [N_JOBS-1:0] out_seen;
  logic [N_JOBS-1:0] rec_seen;
  logic [N_JOBS-1:0][RDP_W-1:0] rd_pend;
  logic [N_JOBS-1:0][WRP_W-1:0] wr_pend;
  logic [N_JOBS-1:0][N_JOBS-1:0] wait_mask;  // earlier same-queue jobs without an entry

  // ---------------------------------------------------------------- slot record (datapath)
  logic [N_JOBS-1:0][QUEUE_W-1:0] qidx;  // queue of the job
  logic [N_JOBS-1:0][RING_W-1:0] cq_idx;
  logic [N_JOBS-1:0] phase;
  logic [N_JOBS-1:0][TAG_W-1:0] tag;
  logic [N_JOBS-1:0][RING_W-1:0] sq_head;
  logic [N_JOBS-1:0] irq;
  logic [N_JOBS-1:0] encode;
  logic [N_JOBS-1:0][PROF_W-1:0] prof;
  logic [N_JOBS-1:0][CW_IDX_W-1:0] count;
  cpl_status_e [N_JOBS-1:0] status;
  logic [N_JOBS-1:0][1:0] err_resp;
  logic [N_JOBS-1:0][STREAM_W-1:0] err_stream;
  logic [N_JOBS-1:0] err_wr;
  par_ram_e [N_JOBS-1:0] err_ram;  // RAM of a CPL_PARITY status
  logic [N_JOBS-1:0][CW_IDX_W-1:0] n_cw;
  logic [N_JOBS-1:0][NSYM_W-1:0] n_sym;
  logic [N_JOBS-1:0][CW_IDX_W-1:0] n_unc;
  cpl_status_e [N_JOBS-1:0] status_n;
  logic [N_JOBS-1:0] err_n;  // error detail of the slot is written
  logic [N_JOBS-1:0][1:0] err_resp_n;
  logic [N_JOBS-1:0][STREAM_W-1:0] err_stream_n;
  logic [N_JOBS-1:0] err_wr_n;
  par_ram_e [N_JOBS-1:0] err_ram_n;

  // ---------------------------------------------------------------- per-slot strobes
  logic [N_JOBS-1:0] s_alloc;
  logic [N_JOBS-1:0] s_info;
  logic [N_JOBS-1:0] s_take;
  logic [N_JOBS-1:0] s_cancel;
  logic [N_JOBS-1:0] s_od;
  logic [N_JOBS-1:0] s_rd;
  logic [N_JOBS-1:0] s_wr;
  logic [N_JOBS-1:0] s_rec;
  logic [N_JOBS-1:0] s_rd_err;
  logic [N_JOBS-1:0] s_wr_err;
  logic [N_JOBS-1:0] s_wb_err;  // a data or status burst of the slot's job had an error response
  logic [N_JOBS-1:0] s_abort;
  logic [N_JOBS-1:0] s_par;  // a parity error report fails the slot's job
  par_ram_e [N_JOBS-1:0] s_par_ram;  // the lowest RAM reporting for the slot
  logic [N_JOBS-1:0] s_jf;  // a job fail of the datapath names the slot's job
  logic [N_JOBS-1:0] finished;
  logic [N_JOBS-1:0] same_q;  // busy slots of the allocated job's queue
  logic c_err;  // the entry of cpl_slot has an error status
  logic c_axi_err;  // ... a read or write error, with response and stream
  logic c_par_err;  // ... a parity error, with the RAM

  // ---------------------------------------------------------------- event input stage
  // One register stage keeps the relative order of all completion events, so the record of a
  // job's last codeword is counted before the status write completion that follows it.
  always_ff @(posedge clk) begin
    if (rst) begin
      ev_od_v  <= 1'b0;
      ev_rd_v  <= 1'b0;
      ev_wr_v  <= 1'b0;
      ev_rec_v <= 1'b0;
    end else begin
      ev_od_v  <= out_done.valid;
      ev_rd_v  <= rddone.valid && (rddone.stream != RS_DESC);
      ev_wr_v  <= wrdone.valid && (wrdone.chan != WC_CPL);
      ev_rec_v <= rec.valid && rec.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (out_done.valid) ev_od_slot <= out_done.slot;
    if (rddone.valid) begin
      ev_rd_slot   <= rddone.slot;
      ev_rd_resp   <= rddone.resp;
      ev_rd_stream <= rddone.stream;
    end
    if (wrdone.valid) begin
      ev_wr_slot <= wrdone.slot;
      ev_wr_resp <= wrdone.resp;
      ev_wr_chan <= wrdone.chan;
    end
    if (rec.valid && rec.ready) begin
      ev_rec_slot <= rec.ctx.slot;
      ev_rec_last <= rec.ctx.last_cw;
      ev_rec_cnt  <= !rec.ctx.discard && (rec.rec.reason != UNC_DISCARDED);
      ev_rec_unc  <= rec.rec.uncorrectable;
      ev_rec_sym  <= {1'b0, rec.rec.n_errors} + {1'b0, rec.rec.n_erasures};
    end
  end

  // ---------------------------------------------------------------- strobes
  always_comb begin
    for (int s = 0; s < N_JOBS; s++) begin
      s_alloc[s] = alloc_valid && (alloc_slot == JOB_W'(s));
      s_info[s] = info_valid && (info_slot == JOB_W'(s));
      s_take[s] = cpl_take && (cpl_slot == JOB_W'(s));
      s_cancel[s] = cancel_valid && (cancel_slot == JOB_W'(s));
      s_od[s] = ev_od_v && (ev_od_slot == JOB_W'(s));
      s_rd[s] = ev_rd_v && (ev_rd_slot == JOB_W'(s));
      s_wr[s] = ev_wr_v && (ev_wr_slot == JOB_W'(s));
      s_rec[s] = ev_rec_v && (ev_rec_slot == JOB_W'(s));
      s_rd_err[s] = s_rd[s] && ev_rd_resp[1];
      s_wr_err[s] = s_wr[s] && ev_wr_resp[1];
      finished[s] = busy[s] && info_vld[s] && (rd_pend[s] == '0) && (wr_pend[s] == '0) &&
          out_seen[s] && rec_seen[s];
      s_abort[s] = busy[s] && !finished[s] && q_bit(8'(abort_start), qidx[s]);
      same_q[s] = busy[s] && (qidx[s] == alloc_queue);
    end
  end

  // Parity reports naming a slot. Only a slot whose job has traffic (busy, characterised with
  // commands: acquired) can have used words; a report for any other slot would be late (its
  // job retired) and is dropped (the checker flags it). Reports come from registers of their
  // units and act in their own cycle, one cycle ahead of the registered completion events.
  always_comb begin
    for (int s = 0; s < N_JOBS; s++) begin
      s_par[s] = 1'b0;
      s_par_ram[s] = PAR_ROB;
      for (int r = N_PAR_RAMS - 1; r >= 0; r--) begin
        if (perr_valid[r] && perr_job[r] && perr_slot[r] == JOB_W'(s)) begin
          s_par[s] = busy[s] && acquired[s];
          s_par_ram[s] = par_ram_e'(r);
        end
      end
    end
  end

  // Write burst errors (wrdone.err) act in their own cycle, before the command's wrdone, so that
  // the job fails everywhere at once (the write engine's cut alone would wait for the stream).
  // They come with or before their command's wrdone, so the slot is always busy with traffic.
  always_comb begin
    for (int s = 0; s < N_JOBS; s++) begin
      s_wb_err[s] = wrdone.err && (wrdone.err_slot == JOB_W'(s)) && busy[s] && acquired[s];
    end
  end

  // Job fails of the datapath: the same guard as for parity reports (a busy slot with traffic).
  // The rebuild unit reports a bad list before any decision of the job leaves it, so the job
  // has not finished: its last record is still to come.
  always_comb begin
    for (int s = 0; s < N_JOBS; s++) begin
      s_jf[s] = jf_valid && (jf_slot == JOB_W'(s)) && busy[s] && acquired[s];
    end
  end

  // ---------------------------------------------------------------- occupancy and order
  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
      info_vld <= '0;
      acquired <= '0;
      wait_mask <= '0;
    end else begin
      for (int s = 0; s < N_JOBS; s++) begin
        if (s_alloc[s]) begin
          busy[s] <= 1'b1;
          info_vld[s] <= 1'b0;
          acquired[s] <= 1'b0;
          wait_mask[s] <= same_q & ~s_take;
        end else begin
          // A cancelled slot was allocated two cycles before and has no info yet: no other
          // slot's order mask names it (no allocation came between).
          if (s_take[s] || s_cancel[s]) busy[s] <= 1'b0;
          if (s_info[s]) begin
            info_vld[s] <= 1'b1;
            acquired[s] <= info.traffic;
          end
          wait_mask[s] <= wait_mask[s] & ~s_take;
        end
      end
    end
  end

  // ---------------------------------------------------------------- outstanding commands
  always_ff @(posedge clk) begin
    if (rst) begin
      rd_pend <= '0;
      wr_pend <= '0;
    end else begin
      for (int s = 0; s < N_JOBS; s++) begin
        if (s_info[s]) rd_pend[s] <= info.n_rd;
        else if (s_rd[s]) rd_pend[s] <= rd_pend[s] - RDP_W'(1);
        if (s_info[s]) wr_pend[s] <= info.n_wr;
        else if (s_wr[s]) wr_pend[s] <= wr_pend[s] - WRP_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------- output side events
  always_ff @(posedge clk) begin
    if (rst) begin
      out_seen <= '0;
      rec_seen <= '0;
    end else begin
      for (int s = 0; s < N_JOBS; s++) begin
        if (s_alloc[s]) out_seen[s] <= 1'b0;
        else if (s_info[s]) out_seen[s] <= !info.traffic;
        else if (s_od[s]) out_seen[s] <= 1'b1;
        if (s_alloc[s]) rec_seen[s] <= 1'b0;
        else if (s_info[s]) rec_seen[s] <= !info.recs;
        else if (s_rec[s] && ev_rec_last) rec_seen[s] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- failure state
  // failed drives jobstat: from the first error or the abort until the slot is freed. All
  // traffic of the job has completed by then, and the completion entry write that follows
  // must not be taken for the failed job's traffic.
  always_ff @(posedge clk) begin
    if (rst) begin
      failed  <= '0;
      aborted <= '0;
    end else begin
      for (int s = 0; s < N_JOBS; s++) begin
        if (s_alloc[s] || s_take[s] || s_cancel[s]) begin
          failed[s]  <= 1'b0;
          aborted[s] <= 1'b0;
        end else begin
          if (s_rd_err[s] || s_wr_err[s] || s_wb_err[s] || s_par[s] || s_jf[s] || s_abort[s]) begin
            failed[s] <= 1'b1;
          end
          if (s_abort[s]) aborted[s] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- status
  // The dispatch check sets the status; the first read error, write error (a write burst's
  // error response, then a command's), parity error, job fail of the datapath or abort of a job
  // that is still CPL_OK replaces it (in that order in one cycle). A job fail has no response,
  // stream, write side or RAM.
  always_comb begin
    for (int s = 0; s < N_JOBS; s++) begin
      status_n[s] = s_info[s] ? info.status : status[s];
      err_n[s] = 1'b1;
      err_resp_n[s] = info.resp;
      err_stream_n[s] = STREAM_W'(RS_DESC);
      err_wr_n[s] = 1'b0;
      err_ram_n[s] = info.ram;
      if (status_n[s] == CPL_OK && s_rd_err[s]) begin
        status_n[s] = CPL_READ_ERROR;
        err_resp_n[s] = ev_rd_resp;
        err_stream_n[s] = STREAM_W'(ev_rd_stream);
      end else if (status_n[s] == CPL_OK && s_wb_err[s]) begin
        status_n[s] = CPL_WRITE_ERROR;
        err_resp_n[s] = wrdone.err_resp;
        err_stream_n[s] = STREAM_W'(wrdone.err_chan);
        err_wr_n[s] = 1'b1;
      end else if (status_n[s] == CPL_OK && s_wr_err[s]) begin
        status_n[s] = CPL_WRITE_ERROR;
        err_resp_n[s] = ev_wr_resp;
        err_stream_n[s] = STREAM_W'(ev_wr_chan);
        err_wr_n[s] = 1'b1;
      end else if (status_n[s] == CPL_OK && s_par[s]) begin
        status_n[s]  = CPL_PARITY;
        err_ram_n[s] = s_par_ram[s];
      end else if (status_n[s] == CPL_OK && s_jf[s]) begin
        status_n[s] = jf_status;
        err_resp_n[s] = '0;
        err_stream_n[s] = '0;
      end else if (status_n[s] == CPL_OK && s_abort[s]) begin
        status_n[s] = CPL_ABORTED;
      end else if (!s_info[s]) begin
        err_n[s] = 1'b0;
      end
      if (s_alloc[s]) status_n[s] = CPL_OK;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < N_JOBS; s++) begin
      status[s] <= status_n[s];
      if (err_n[s]) begin
        err_resp[s]   <= err_resp_n[s];
        err_stream[s] <= err_stream_n[s];
        err_wr[s]     <= err_wr_n[s];
        err_ram[s]    <= err_ram_n[s];
      end
    end
  end

  // ---------------------------------------------------------------- slot record
  always_ff @(posedge clk) begin
    for (int s = 0; s < N_JOBS; s++) begin
      if (s_alloc[s]) begin
        qidx[s]   <= alloc_queue;
        cq_idx[s] <= alloc_cq_idx;
        phase[s]  <= alloc_phase;
      end
      if (s_info[s]) begin
        tag[s]     <= info.tag;
        sq_head[s] <= info.sq_head;
        irq[s]     <= info.irq;
        encode[s]  <= info.encode;
        prof[s]    <= info.prof;
        count[s]   <= info.count;
      end
    end
  end

  // ---------------------------------------------------------------- completion counts
  always_ff @(posedge clk) begin
    for (int s = 0; s < N_JOBS; s++) begin
      if (s_alloc[s]) begin
        n_cw[s]  <= '0;
        n_sym[s] <= '0;
        n_unc[s] <= '0;
      end else if (s_rec[s] && ev_rec_cnt) begin
        n_cw[s] <= n_cw[s] + CW_IDX_W'(1);
        if (ev_rec_unc) n_unc[s] <= n_unc[s] + CW_IDX_W'(1);
        else n_sym[s] <= n_sym[s] + NSYM_W'(ev_rec_sym);
      end
    end
  end

  // ---------------------------------------------------------------- completion writer side
  always_comb begin
    for (int s = 0; s < N_JOBS; s++) begin
      cpl_ready[s] = finished[s] && (wait_mask[s] == '0);
    end
  end

  // The entry of cpl_slot. Counts are reported for a job with status CPL_OK only (an encode
  // job: its count; a decode job: its records), zero for every error status.
  assign c_err = (status[cpl_slot] != CPL_OK);
  assign c_axi_err = (status[cpl_slot] == CPL_READ_ERROR) || (status[cpl_slot] == CPL_WRITE_ERROR);
  assign c_par_err = (status[cpl_slot] == CPL_PARITY);

  always_comb begin
    cpl_info.entry = '0;
    cpl_info.entry[CPL_TAG_LSB+:TAG_W] = tag[cpl_slot];
    cpl_info.entry[CPL_STATUS_LSB+:8] = status[cpl_slot];
    cpl_info.entry[CPL_QUEUE_LSB+:QUEUE_W] = qidx[cpl_slot];
    cpl_info.entry[CPL_SQHEAD_LSB+:RING_W] = sq_head[cpl_slot];
    if (!c_err) begin
      cpl_info.entry[CPL_NCW_LSB+:CW_IDX_W]  = encode[cpl_slot] ? count[cpl_slot] : n_cw[cpl_slot];
      cpl_info.entry[CPL_NSYM_LSB+:32]       = 32'(n_sym[cpl_slot]);
      cpl_info.entry[CPL_NUNC_LSB+:CW_IDX_W] = n_unc[cpl_slot];
    end
    if (c_axi_err) begin
      cpl_info.entry[CPL_RESP_LSB+:2] = err_resp[cpl_slot];
      cpl_info.entry[CPL_STREAM_LSB+:STREAM_W] = err_stream[cpl_slot];
      cpl_info.entry[CPL_WRSIDE] = err_wr[cpl_slot];
    end
    if (c_par_err) cpl_info.entry[CPL_PAR_RAM_LSB+:PAR_RAM_W] = err_ram[cpl_slot];
    cpl_info.entry[CPL_PHASE] = phase[cpl_slot];
    cpl_info.qidx = qidx[cpl_slot];
    cpl_info.cq_idx = cq_idx[cpl_slot];
    cpl_info.irq = irq[cpl_slot];
    cpl_info.err = c_err;
  end

  // ---------------------------------------------------------------- profile lock release
  always_ff @(posedge clk) begin
    if (rst) begin
      rel_valid <= 1'b0;
    end else begin
      rel_valid <= cpl_take && acquired[cpl_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_take) rel_prof <= prof[cpl_slot];
  end

  // ---------------------------------------------------------------- outputs
  assign slot_busy = busy;
  assign slot_aborted = aborted;
  assign jobstat.failed = failed;

endmodule
