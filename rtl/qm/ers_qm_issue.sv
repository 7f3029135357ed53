// ers_qm_issue: command issue of the queue manager.
// Keeps the command record of each job slot (job header from the dispatch check with the five
// addresses' low bits and their common extension; lengths from D5, status record count and
// address from D7) and four in-order slot FIFOs, one per output: read commands (rdcmd, shared
// with the descriptor fetch, which has priority), data write commands, status write commands
// (decode and combine jobs) and jobs to the packer. Each output runs on its own, so a stalled
// output never holds the others; each FIFO holds at most one entry per slot and cannot
// overflow. A job's read commands go out one per cycle in the order position list (rebuild
// jobs with a list: 2 x n_list bytes on the bitmap stream, taken by the packer before the first
// codeword), copy 0, copy 1, copy 2, bitmap.
// Latency: lengths written to write command and job valid two cycles, to the first read
// command three; status fields written to status command valid two. Handshakes: valid/ready
// on rdcmd, data_wcmd, status_wcmd and job, all driven from registers.
module ers_qm_issue
  import ers_pkg::*;
  import ers_qm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst,
    // command record writes from the dispatcher
    input  logic                              hdr_valid,
    input  logic            [      JOB_W-1:0] hdr_slot,
    input  cmd_hdr_t                          hdr,
    input  logic                              len_valid,
    input  logic            [      JOB_W-1:0] len_slot,
    input  logic            [     XLEN_W-1:0] len_cw,       // count x codeword bytes
    input  logic            [     XLEN_W-1:0] len_aux,      // count x message or bitmap bytes
    input  logic                              st_valid,
    input  logic            [      JOB_W-1:0] st_slot,
    input  logic            [   CW_IDX_W-1:0] st_count,     // status records
    input  logic            [DESC_ADDR_W-1:0] st_lo,        // status address without extension
    input  logic                              st_c,         // carry into the extension
    // descriptor fetch command
    input  logic                              fcmd_valid,
    output logic                              fcmd_take,
    input  logic            [     ADDR_W-1:0] fcmd_addr,
    input  logic            [      LEN_W-1:0] fcmd_len,
    // outputs
           ers_rdcmd_if.src                   rdcmd,
           ers_wrcmd_if.src                   data_wcmd,
           ers_wrcmd_if.src                   status_wcmd,
           ers_job_if.src                     job,
    output logic                              issue_busy
);
  localparam int N_SRC = 5;  // position list, copy 0, copy 1, copy 2, bitmap
  localparam int N_FIFO = 4;  // slot FIFOs: read commands, data write, status write, job
  localparam int CNT_FW = $clog2(N_JOBS + 1);

  // ---------------------------------------------------------------- command records
  cmd_hdr_t   [N_JOBS-1:0]                  r_hdr;
  logic       [N_JOBS-1:0][     XLEN_W-1:0] r_cw;
  logic       [N_JOBS-1:0][     XLEN_W-1:0] r_aux;
  logic       [N_JOBS-1:0][   CW_IDX_W-1:0] r_cnt;
  logic       [N_JOBS-1:0][DESC_ADDR_W-1:0] r_st_lo;
  logic       [N_JOBS-1:0]                  r_st_c;
  // the command fields they give (no state)
  job_t       [N_JOBS-1:0]                  r_job;
  logic       [N_JOBS-1:0][      LEN_W-1:0] r_len_cw;
  logic       [N_JOBS-1:0][      LEN_W-1:0] r_len_src;
  logic       [N_JOBS-1:0][      LEN_W-1:0] r_len_bmp;
  logic       [N_JOBS-1:0][      LEN_W-1:0] r_len_list;
  logic       [N_JOBS-1:0][      LEN_W-1:0] r_len_st;

  // ---------------------------------------------------------------- slot FIFOs
  logic                                     st_push;
  logic                                     rdq_valid;
  logic                                     rdq_pop;
  logic       [ JOB_W-1:0]                  rdq_slot;
  logic                                     wdq_valid;
  logic                                     wdq_pop;
  logic       [ JOB_W-1:0]                  wdq_slot;
  logic                                     wsq_valid;
  logic                                     wsq_pop;
  logic       [ JOB_W-1:0]                  wsq_slot;
  logic                                     jbq_valid;
  logic                                     jbq_pop;
  logic       [ JOB_W-1:0]                  jbq_slot;
  logic       [N_FIFO-1:0]                  unused_ready;  // the FIFOs hold one entry per slot
  logic       [N_FIFO-1:0][     CNT_FW-1:0] unused_count;

  // ---------------------------------------------------------------- read command sequencer
  logic                                     cur_v;
  logic       [ JOB_W-1:0]                  cur_slot;
  logic       [ N_SRC-1:0]                  cur_mask;  // read commands of the job still to go
  logic       [ N_SRC-1:0]                  cur_pick;  // lowest of them
  logic       [ N_SRC-1:0]                  head_mask;
  logic                                     rd_free;
  logic                                     job_load;
  logic                                     cur_last;
  rd_stream_e                               pick_stream;
  logic       [ADDR_W-1:0]                  pick_addr;
  logic       [ LEN_W-1:0]                  pick_len;

  // ---------------------------------------------------------------- records
  always_ff @(posedge clk) begin
    for (int s = 0; s < N_JOBS; s++) begin
      if (hdr_valid && hdr_slot == JOB_W'(s)) r_hdr[s] <= hdr;
      if (st_valid && st_slot == JOB_W'(s)) begin
        r_cnt[s]   <= st_count;
        r_st_lo[s] <= st_lo;
        r_st_c[s]  <= st_c;
      end
      if (len_valid && len_slot == JOB_W'(s)) begin
        r_cw[s]  <= len_cw;
        r_aux[s] <= len_aux;
      end
    end
  end

  // Full commands of each slot: addresses with the extension, the encode source length is
  // count x message bytes, the bitmap length count x bitmap bytes, the position list 2 bytes
  // per entry, 8 bytes per status record.
  always_comb begin
    for (int s = 0; s < N_JOBS; s++) begin
      r_job[s].slot = JOB_W'(s);
      r_job[s].opcode = r_hdr[s].opcode;
      r_job[s].copies = r_hdr[s].copies;
      r_job[s].bitmap = r_hdr[s].bitmap;
      r_job[s].strict = r_hdr[s].strict;
      r_job[s].n_list = r_hdr[s].n_list;
      r_job[s].prof = r_hdr[s].prof;
      r_job[s].count = r_hdr[s].count;
      r_job[s].src0 = {r_hdr[s].ext, r_hdr[s].src0};
      r_job[s].src1 = {r_hdr[s].ext, r_hdr[s].src1};
      r_job[s].src2 = {r_hdr[s].ext, r_hdr[s].src2};
      r_job[s].bmp = {r_hdr[s].ext, r_hdr[s].bmp};
      r_job[s].dst = {r_hdr[s].ext, r_hdr[s].dst};
      r_len_cw[s] = LEN_W'(r_cw[s]);
      r_len_src[s] = (r_hdr[s].opcode == OP_ENCODE) ? LEN_W'(r_aux[s]) : LEN_W'(r_cw[s]);
      r_len_bmp[s] = LEN_W'(r_aux[s]);
      r_len_list[s] = LEN_W'(r_hdr[s].n_list) << 1;
      r_len_st[s] = LEN_W'(r_cnt[s]) << 3;
    end
  end

  // The header was written five cycles before the status fields: its opcode is settled.
  assign st_push = st_valid && (r_hdr[st_slot].opcode != OP_ENCODE);

  ers_fifo #(
      .W    (JOB_W),
      .DEPTH(N_JOBS)
  ) u_rdq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(len_valid),
      .wr_ready(unused_ready[0]),
      .wr_data (len_slot),
      .rd_valid(rdq_valid),
      .rd_ready(rdq_pop),
      .rd_data (rdq_slot),
      .count   (unused_count[0])
  );

  ers_fifo #(
      .W    (JOB_W),
      .DEPTH(N_JOBS)
  ) u_wdq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(len_valid),
      .wr_ready(unused_ready[1]),
      .wr_data (len_slot),
      .rd_valid(wdq_valid),
      .rd_ready(wdq_pop),
      .rd_data (wdq_slot),
      .count   (unused_count[1])
  );

  ers_fifo #(
      .W    (JOB_W),
      .DEPTH(N_JOBS)
  ) u_wsq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(st_push),
      .wr_ready(unused_ready[2]),
      .wr_data (st_slot),
      .rd_valid(wsq_valid),
      .rd_ready(wsq_pop),
      .rd_data (wsq_slot),
      .count   (unused_count[2])
  );

  ers_fifo #(
      .W    (JOB_W),
      .DEPTH(N_JOBS)
  ) u_jbq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(len_valid),
      .wr_ready(unused_ready[3]),
      .wr_data (len_slot),
      .rd_valid(jbq_valid),
      .rd_ready(jbq_pop),
      .rd_data (jbq_slot),
      .count   (unused_count[3])
  );

  // ---------------------------------------------------------------- read commands
  assign rd_free   = !rdcmd.valid || rdcmd.ready;
  assign fcmd_take = rd_free && fcmd_valid;
  assign job_load  = rd_free && !fcmd_valid && cur_v;
  assign cur_pick  = cur_mask & (~cur_mask + N_SRC'(1));
  assign cur_last  = (cur_mask == cur_pick);
  assign rdq_pop   = rdq_valid && (!cur_v || (job_load && cur_last));

  // The position list goes first: the packer takes it before the job's first codeword. n_list
  // is 0 for every opcode but rebuild.
  always_comb begin
    head_mask[0] = (r_job[rdq_slot].n_list != '0);
    head_mask[1] = 1'b1;
    head_mask[2] = (r_job[rdq_slot].copies >= 2'd2);
    head_mask[3] = (r_job[rdq_slot].copies == 2'd3);
    head_mask[4] = r_job[rdq_slot].bitmap;
  end

  always_comb begin
    pick_stream = RS_COPY0;
    pick_addr = r_job[cur_slot].src0;
    pick_len = r_len_src[cur_slot];
    if (cur_pick[0]) begin
      pick_stream = RS_BITMAP;
      pick_addr = r_job[cur_slot].bmp;
      pick_len = r_len_list[cur_slot];
    end
    if (cur_pick[2]) begin
      pick_stream = RS_COPY1;
      pick_addr = r_job[cur_slot].src1;
      pick_len = r_len_cw[cur_slot];
    end
    if (cur_pick[3]) begin
      pick_stream = RS_COPY2;
      pick_addr = r_job[cur_slot].src2;
      pick_len = r_len_cw[cur_slot];
    end
    if (cur_pick[4]) begin
      pick_stream = RS_BITMAP;
      pick_addr = r_job[cur_slot].bmp;
      pick_len = r_len_bmp[cur_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cur_v <= 1'b0;
      cur_mask <= '0;
    end else begin
      if (rdq_pop) begin
        cur_v <= 1'b1;
        cur_mask <= head_mask;
      end else if (job_load) begin
        cur_v <= !cur_last;
        cur_mask <= cur_mask & ~cur_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rdq_pop) cur_slot <= rdq_slot;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rdcmd.valid <= 1'b0;
    end else if (rd_free) begin
      rdcmd.valid <= fcmd_valid || cur_v;
    end
  end

  always_ff @(posedge clk) begin
    if (fcmd_take) begin
      rdcmd.stream <= RS_DESC;
      rdcmd.slot   <= '0;
      rdcmd.addr   <= fcmd_addr;
      rdcmd.len    <= fcmd_len;
    end else if (job_load) begin
      rdcmd.stream <= pick_stream;
      rdcmd.slot   <= cur_slot;
      rdcmd.addr   <= pick_addr;
      rdcmd.len    <= pick_len;
    end
  end

  // ---------------------------------------------------------------- data write commands
  assign wdq_pop = wdq_valid && (!data_wcmd.valid || data_wcmd.ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      data_wcmd.valid <= 1'b0;
    end else if (!data_wcmd.valid || data_wcmd.ready) begin
      data_wcmd.valid <= wdq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wdq_pop) begin
      data_wcmd.slot <= wdq_slot;
      data_wcmd.addr <= r_job[wdq_slot].dst;
      data_wcmd.len  <= r_len_cw[wdq_slot];
    end
  end

  // ---------------------------------------------------------------- status write commands
  assign wsq_pop = wsq_valid && (!status_wcmd.valid || status_wcmd.ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      status_wcmd.valid <= 1'b0;
    end else if (!status_wcmd.valid || status_wcmd.ready) begin
      status_wcmd.valid <= wsq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wsq_pop) begin
      status_wcmd.slot <= wsq_slot;
      status_wcmd.addr <= {r_hdr[wsq_slot].ext + EXT_W'(r_st_c[wsq_slot]), r_st_lo[wsq_slot]};
      status_wcmd.len  <= r_len_st[wsq_slot];
    end
  end

  // ---------------------------------------------------------------- jobs to the packer
  assign jbq_pop = jbq_valid && (!job.valid || job.ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      job.valid <= 1'b0;
    end else if (!job.valid || job.ready) begin
      job.valid <= jbq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (jbq_pop) job.job <= r_job[jbq_slot];
  end

  assign issue_busy = rdq_valid || wdq_valid || wsq_valid || jbq_valid || cur_v || rdcmd.valid ||
      data_wcmd.valid || status_wcmd.valid || job.valid;

endmodule
