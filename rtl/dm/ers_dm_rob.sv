// ers_dm_rob: read reorder buffer of the data mover.
// One 1R1W RAM of MAX_RD burst slots x 16 beats x (DW data + 2 RRESP bits). The scheduler
// allocates a free slot per burst before its AR and pushes it on the stream's in-order list;
// RREADY is always high because every R beat has a slot. AXI returns the bursts of one ID in
// order, so an R beat with RID = stream fills that stream's oldest unfilled slot. Consumers
// read their stream's beats in list order, at most one RAM read per cycle (round robin over
// the streams whose output FIFO has room); a slot is freed by the read of its last beat.
// A dummy entry (cut command of a failed job) holds no slot: it fills without R and reads as
// one beat (last = 1, resp = SLVERR, data 0).
// Latency: R handshake (RAM write) in cycle 0, RAM read in 1, output FIFO write in 2, beat
// valid at the consumer in 3. Throughput: R every cycle; one consumer beat per cycle in total.
// rddone pulses one cycle after a command's last R beat (or its dummy fill), worst RRESP of
// the command's received beats; err_beat pulses one cycle after each error beat of a data stream.
// Parity: a beat read from the RAM (into its output FIFO, so always delivered) whose word fails
// its check carries perr to the consumer; perr_valid pulses one cycle after that RAM read's
// data (cycle 3), with the word address and the job slot; perr_job = 0 on the descriptor stream
// and for a beat of a job that has failed or left its slot (job generation, below).
module ers_dm_rob #(
    parameter int DW = 128,  // AXI data width
    parameter int MAX_RD = 16,  // burst slots = reads outstanding
    localparam int SLOT_W = (MAX_RD > 1) ? $clog2(MAX_RD) : 1,
    localparam int N_S = ers_pkg::N_RD_STREAMS
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
    // allocation of one list entry per scheduled burst (or dummy)
    input logic alloc_valid,
    input logic [ers_pkg::STREAM_W-1:0] alloc_stream,
    input logic [3:0] alloc_blen_m1,  // burst length - 1
    input logic alloc_first,  // first burst of its command
    input logic alloc_last,  // last burst of its command
    input logic alloc_dummy,  // cut command: no slot, no AR
    input logic [ers_pkg::JOB_W-1:0] alloc_jslot,
    // failed job slots (queue manager): a parity report names a job only while it is live
    input logic [ers_pkg::N_JOBS-1:0] failed,
    output logic [N_S-1:0] list_full,  // stream holds its cap of entries
    output logic [N_S-1:0] dummy_pend,  // stream has an unfilled dummy entry
    output logic free_any,  // a burst slot is free
    // AXI4 R channel
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [ers_pkg::AXI_ID_W-1:0] m_axi_rid,
    input logic [DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    // consumers, one per read stream
    ers_rddata_if.src desc_rd,
    ers_rddata_if.src bmp_rd,
    ers_rddata_if.src copy0_rd,
    ers_rddata_if.src copy1_rd,
    ers_rddata_if.src copy2_rd,
    // command completions
    ers_rddone_if.src rddone,
    // an R beat of a data stream answered SLVERR or DECERR (registered pulse, its job slot)
    output logic err_beat_valid,
    output logic [ers_pkg::JOB_W-1:0] err_beat_slot,
    // a beat read from the RAM failed its parity check (registered pulse)
    output logic perr_valid,
    output logic [ers_pkg::PAR_ADDR_W-1:0] perr_addr,  // RAM word address
    output logic perr_job,  // a data stream's beat: its job fails
    output logic [ers_pkg::JOB_W-1:0] perr_slot
);
  import ers_pkg::*;

  // Slot caps per stream. A data stream that the consumer waits for holds no entry; the other
  // data streams hold at most their caps, which leave it a free slot: COPY0 + 2 * OTHER < MAX_RD
  // (the other data streams of a job are copy 0 and two of bitmap, copy 1, copy 2). The
  // descriptor stream is drained by its consumer whatever the data streams do, so its slots
  // always come back. COPY0 is the large cap because single-stream jobs (encode, hard decode)
  // read copy 0 only: 11 of 16 slots, 176 beats in flight.
  localparam int CAP_OTHER = (MAX_RD >= 8) ? 2 : 1;
  localparam int CAP_DESC = (MAX_RD >= 8) ? 2 : 1;
  localparam int CAP_COPY0 = MAX_RD - 1 - 2 * CAP_OTHER;
  localparam int CAP_W = $clog2(MAX_RD + 1);
  localparam int BEATS = AXI_MAX_BURST;
  localparam int RAM_W = DW + 2;
  localparam int AV_W = $clog2(MAX_RD * BEATS + 1);
  localparam int OF_DEPTH = 3;  // output FIFO: covers the RAM read and FIFO write latency
  localparam int OF_CW = $clog2(OF_DEPTH + 1);
  localparam int OF_W = JOB_W + 3 + 2 + DW;  // slot, perr, last, first, RRESP, data
  localparam int OF_CTL_LSB = 2 + DW;  // slot, perr, last, first above RRESP and data
  localparam int RAM_AW = SLOT_W + 4;  // RAM word address: slot, beat
  localparam int RAM_NG = (RAM_W + PAR_GRAIN - 1) / PAR_GRAIN;  // parity bytes of a word

  if (N_S != 5) begin : g_bad_param0
    $fatal(1, "ers_dm_rob: the consumer ports assume five read streams");
  end
  if (MAX_RD < 4 || MAX_RD > 64) begin : g_bad_param1
    $fatal(1, "ers_dm_rob: MAX_RD must be 4..64");
  end
  if (CAP_COPY0 + 2 * CAP_OTHER >= MAX_RD) begin : g_bad_param2
    $fatal(1, "ers_dm_rob: stream caps leave no slot for a waiting stream");
  end
  if (RAM_AW > PAR_ADDR_W) begin : g_bad_param4
    $fatal(1, "ers_dm_rob: RAM word address wider than a parity report's address");
  end
  if (desc_rd.DW != DW || bmp_rd.DW != DW || copy0_rd.DW != DW || copy1_rd.DW != DW
      || copy2_rd.DW != DW) begin : g_bad_param3
    $fatal(1, "ers_dm_rob: read data interfaces must be DW wide");
  end

  function automatic int cap_of(input int s);
    if (s == int'(RS_DESC)) return CAP_DESC;
    if (s == int'(RS_COPY0)) return CAP_COPY0;
    return CAP_OTHER;
  endfunction

  typedef struct packed {
    logic [JOB_W-1:0]  jslot;
    logic              gen;        // job generation of the slot at allocation
    logic              dummy;
    logic              cmd_first;
    logic              cmd_last;
    logic [3:0]        blen_m1;
    logic [SLOT_W-1:0] rob_slot;
  } entry_t;

  // ---------------------------------------------------------------- per-stream state
  entry_t fill_e[N_S];  // entry at the fill head
  entry_t rd_e[N_S];  // entry at the read head
  logic [CAP_W-1:0] list_cnt[N_S];
  logic [CAP_W-1:0] list_unfill[N_S];
  logic [CAP_W-1:0] dpend_q[N_S];  // unfilled dummies
  logic [3:0] fill_beat_q[N_S];
  logic [3:0] rd_beat_q[N_S];
  logic [AV_W-1:0] avail_q[N_S];  // beats filled and not read
  logic [1:0] acc_q[N_S];  // worst RRESP of the command's beats so far
  logic [N_S-1:0] push_s;
  logic [N_S-1:0] fill_adv;
  logic [N_S-1:0] rd_adv;
  logic [N_S-1:0] of_wr;
  logic [N_S-1:0] of_valid;
  logic [N_S-1:0] of_ready;
  logic [OF_W-1:0] of_rdata[N_S];
  logic [OF_CW-1:0] of_count[N_S];
  logic [N_S-1:0] inflight;  // RAM read issued last cycle for the stream
  logic [N_S-1:0] of_space_unused;  // never full: reads are issued against its room

  // ---------------------------------------------------------------- job generations
  // A failed job's streams are drained after its cut, and their beats may leave the RAM after
  // the job has retired and its slot has been given to the next job. Each job slot's
  // generation bit toggles when the slot's failed flag falls (the slot is freed); an entry
  // keeps the generation of its allocation, so a parity report of a beat names its job only
  // when the entry's generation is the slot's and the slot has not failed (a failed job needs
  // no second failure). No entry outlives two frees of its slot: a slot's next job retires
  // only after its own reads, which follow the entry in the stream's list.
  logic [N_JOBS-1:0] slot_gen;
  logic [N_JOBS-1:0] failed_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_gen <= '0;
      failed_q <= '0;
    end else begin
      failed_q <= failed;
      slot_gen <= slot_gen ^ (failed_q & ~failed);
    end
  end

  // ---------------------------------------------------------------- slot allocation
  logic [MAX_RD-1:0] free_q;
  logic [MAX_RD-1:0] free_low;  // lowest free slot, one-hot
  logic [SLOT_W-1:0] free_idx;
  logic alloc_real;
  logic [MAX_RD-1:0] alloc_mask;
  logic [MAX_RD-1:0] release_mask;
  entry_t alloc_e;

  assign free_any   = (free_q != '0);
  assign free_low   = free_q & (~free_q + MAX_RD'(1));
  assign alloc_real = alloc_valid && !alloc_dummy;
  assign alloc_mask = alloc_real ? free_low : '0;

  always_comb begin
    free_idx = '0;
    for (int i = 0; i < MAX_RD; i++) begin
      if (free_low[i]) free_idx = SLOT_W'(i);
    end
  end

  always_comb begin
    alloc_e.jslot     = alloc_jslot;
    alloc_e.gen       = slot_gen[alloc_jslot];
    alloc_e.dummy     = alloc_dummy;
    alloc_e.cmd_first = alloc_first;
    alloc_e.cmd_last  = alloc_last;
    alloc_e.blen_m1   = alloc_dummy ? 4'd0 : alloc_blen_m1;
    alloc_e.rob_slot  = alloc_dummy ? '0 : free_idx;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q & ~alloc_mask) | release_mask;
    end
  end

  // ---------------------------------------------------------------- per-stream lists
  for (genvar s = 0; s < N_S; s++) begin : g_list
    localparam int CAP = cap_of(s);
    localparam int LCW = $clog2(CAP + 1);
    logic [LCW-1:0] cnt;
    logic [LCW-1:0] unfill;
    logic [$bits(entry_t)-1:0] fill_raw;
    logic [$bits(entry_t)-1:0] rd_raw;

    assign push_s[s] = alloc_valid && (alloc_stream == STREAM_W'(s));

    ers_dm_rd_list #(
        .DEPTH(CAP),
        .W    ($bits(entry_t))
    ) u_list (
        .clk       (clk),
        .rst       (rst),
        .push      (push_s[s]),
        .push_entry(alloc_e),
        .fill_entry(fill_raw),
        .fill_adv  (fill_adv[s]),
        .rd_entry  (rd_raw),
        .rd_adv    (rd_adv[s]),
        .count     (cnt),
        .unfilled  (unfill)
    );

    assign fill_e[s]      = entry_t'(fill_raw);
    assign rd_e[s]        = entry_t'(rd_raw);
    assign list_cnt[s]    = CAP_W'(cnt);
    assign list_unfill[s] = CAP_W'(unfill);
    assign list_full[s]   = (list_cnt[s] == CAP_W'(CAP));
    assign dummy_pend[s]  = (dpend_q[s] != '0);
  end

  // ---------------------------------------------------------------- R channel: fill
  logic                r_fire;
  logic                rid_ok;
  logic [STREAM_W-1:0] rs;
  logic [  SLOT_W-1:0] r_slot;  // slot of the stream's oldest unfilled burst
  logic                r_cmd_last;
  logic [   JOB_W-1:0] r_jslot;
  logic [         1:0] r_acc;  // worst response including this beat
  logic                r_done;  // this beat completes a command
  logic [     N_S-1:0] r_hit;  // stream of an accepted R beat
  logic [     N_S-1:0] dreq;
  logic [     N_S-1:0] dsel;  // dummy filled this cycle, one-hot or zero
  logic [STREAM_W-1:0] didx;

  always_ff @(posedge clk) begin
    if (rst) m_axi_rready <= 1'b0;
    else m_axi_rready <= 1'b1;
  end

  function automatic logic [1:0] worst(input logic [1:0] a, input logic [1:0] b);
    // DECERR > SLVERR > EXOKAY > OKAY
    return (a > b) ? a : b;
  endfunction

  assign r_fire     = m_axi_rvalid && m_axi_rready;
  assign rid_ok     = (m_axi_rid < AXI_ID_W'(N_S));
  assign rs         = m_axi_rid[STREAM_W-1:0];
  assign r_slot     = fill_e[rs].rob_slot;
  assign r_cmd_last = fill_e[rs].cmd_last;
  assign r_jslot    = fill_e[rs].jslot;
  assign r_acc      = worst(acc_q[rs], m_axi_rresp);
  assign r_done     = r_fire && rid_ok && m_axi_rlast && r_cmd_last;

  always_comb begin
    for (int s = 0; s < N_S; s++) begin
      r_hit[s] = r_fire && rid_ok && (rs == STREAM_W'(s));
      dreq[s]  = (list_unfill[s] != '0) && fill_e[s].dummy;
    end
  end

  // A dummy fills when no real command completes in this cycle (one rddone per cycle). The
  // scheduler issues no burst behind an unfilled dummy, so no R beat targets a dummy.
  assign dsel = r_done ? '0 : (dreq & (~dreq + N_S'(1)));

  always_comb begin
    didx = '0;
    for (int s = 0; s < N_S; s++) begin
      if (dsel[s]) didx = STREAM_W'(s);
    end
  end

  always_comb begin
    for (int s = 0; s < N_S; s++) begin
      fill_adv[s] = (r_hit[s] && m_axi_rlast) || dsel[s];
    end
  end

  // Fill state per stream: beat counter, response accumulator, unfilled dummies.
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < N_S; s++) begin
        fill_beat_q[s] <= '0;
        acc_q[s]       <= AXI_RESP_OKAY;
        dpend_q[s]     <= '0;
      end
    end else begin
      for (int s = 0; s < N_S; s++) begin
        if (r_hit[s]) begin
          fill_beat_q[s] <= m_axi_rlast ? 4'd0 : fill_beat_q[s] + 4'd1;
          acc_q[s]       <= (m_axi_rlast && r_cmd_last) ? AXI_RESP_OKAY : r_acc;
        end else if (dsel[s]) begin
          acc_q[s] <= AXI_RESP_OKAY;
        end
        dpend_q[s] <= dpend_q[s] + CAP_W'(push_s[s] && alloc_dummy) - CAP_W'(dsel[s]);
      end
    end
  end

  // Error beat of a data stream: the read engine stops the job's bursts at once, without
  // waiting for the command's rddone (descriptor fetches are never cut).
  always_ff @(posedge clk) begin
    if (rst) begin
      err_beat_valid <= 1'b0;
    end else begin
      err_beat_valid <= r_fire && rid_ok && (rs != STREAM_W'(RS_DESC)) && m_axi_rresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) err_beat_slot <= r_jslot;
  end

  // rddone: one registered pulse per command.
  always_ff @(posedge clk) begin
    if (rst) begin
      rddone.valid <= 1'b0;
    end else begin
      rddone.valid <= r_done || (dsel != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (r_done) begin
      rddone.stream <= rd_stream_e'(rs);
      rddone.slot   <= r_jslot;
      rddone.resp   <= r_acc;
    end else if (dsel != '0) begin
      rddone.stream <= rd_stream_e'(didx);
      rddone.slot   <= fill_e[didx].jslot;
      rddone.resp   <= acc_q[didx];
    end
  end

  // ---------------------------------------------------------------- reorder RAM
  logic              ram_wr_en;
  logic [RAM_AW-1:0] ram_wr_addr;
  logic              ram_rd_en;
  logic [RAM_AW-1:0] ram_rd_addr;
  logic [ RAM_W-1:0] ram_rd_data;
  logic [RAM_NG-1:0] ram_rd_perr;  // failing bytes of the word read

  assign ram_wr_en   = r_fire && rid_ok;
  assign ram_wr_addr = {r_slot, fill_beat_q[rs]};

  ers_ram_1r1w #(
      .W     (RAM_W),
      .DEPTH (MAX_RD * BEATS),
      .PAR_ID(PAR_ROB)
  ) u_ram (
      .clk    (clk),
      .rst    (rst),
      .inj    (par_inj),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data({m_axi_rresp, m_axi_rdata}),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .rd_perr(ram_rd_perr)
  );

  // ---------------------------------------------------------------- read-out to consumers
  logic   [     N_S-1:0] rreq;
  logic   [     N_S-1:0] rgrant;
  logic   [STREAM_W-1:0] rg;
  entry_t                re;
  logic   [         3:0] rbeat;
  logic                  rend;  // the read ends its entry
  logic                  rgo;
  logic                  p_valid;
  logic   [STREAM_W-1:0] p_stream;
  logic                  p_first;
  logic                  p_last;
  logic                  p_dummy;
  logic   [   JOB_W-1:0] p_jslot;
  logic                  p_gen;
  logic   [  RAM_AW-1:0] p_addr;  // RAM word of the read
  logic                  p_perr;  // the word read failed its parity check
  logic   [    OF_W-1:0] of_wdata;

  always_comb begin
    for (int s = 0; s < N_S; s++) begin
      inflight[s] = p_valid && (p_stream == STREAM_W'(s));
      rreq[s] = (avail_q[s] != '0) && ((OF_CW + 1)'(of_count[s]) + (OF_CW + 1)'(inflight[s])
                < (OF_CW + 1)'(OF_DEPTH));
    end
  end

  ers_rr_arb #(
      .N(N_S)
  ) u_rd_arb (
      .clk   (clk),
      .rst   (rst),
      .req   (rreq),
      .accept(1'b1),
      .grant (rgrant)
  );

  always_comb begin
    rg = '0;
    for (int s = 0; s < N_S; s++) begin
      if (rgrant[s]) rg = STREAM_W'(s);
    end
  end

  assign rgo         = (rgrant != '0);
  assign re          = rd_e[rg];
  assign rbeat       = rd_beat_q[rg];
  assign rend        = re.dummy || (rbeat == re.blen_m1);
  assign ram_rd_en   = rgo && !re.dummy;
  assign ram_rd_addr = {re.rob_slot, rbeat};

  always_comb begin
    release_mask = '0;
    if (rgo && rend && !re.dummy) release_mask[re.rob_slot] = 1'b1;
    for (int s = 0; s < N_S; s++) begin
      rd_adv[s] = rgrant[s] && rend;
    end
  end

  // Beat counters: avail rises with each filled beat (or dummy), falls with each read.
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < N_S; s++) begin
        rd_beat_q[s] <= '0;
        avail_q[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < N_S; s++) begin
        if (rgrant[s]) rd_beat_q[s] <= rend ? 4'd0 : rd_beat_q[s] + 4'd1;
        avail_q[s] <= avail_q[s] + AV_W'(r_hit[s] || dsel[s]) - AV_W'(rgrant[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) p_valid <= 1'b0;
    else p_valid <= rgo;
  end

  always_ff @(posedge clk) begin
    if (rgo) begin
      p_stream <= rg;
      p_first  <= re.cmd_first && (re.dummy || (rbeat == 4'd0));
      p_last   <= re.cmd_last && rend;
      p_dummy  <= re.dummy;
      p_jslot  <= re.jslot;
      p_gen    <= re.gen;
      p_addr   <= ram_rd_addr;
    end
  end

  // Parity: the word read in the cycle before is checked as it enters the output FIFO (one OR
  // of the wrapper's byte flags); the flag travels with the beat. A dummy reads no word.
  assign p_perr = !p_dummy && (ram_rd_perr != '0);

  assign of_wdata = p_dummy ? {p_jslot, 1'b0, p_last, p_first, AXI_RESP_SLVERR, {DW{1'b0}}}
                            : {p_jslot, p_perr, p_last, p_first, ram_rd_data};

  // Report: one registered pulse per failing word read. A descriptor beat's job is the queue
  // manager's own (it completes the descriptor itself), so no job is named.
  always_ff @(posedge clk) begin
    if (rst) perr_valid <= 1'b0;
    else perr_valid <= p_valid && p_perr;
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      perr_addr <= PAR_ADDR_W'(p_addr);
      perr_job  <= (p_stream != STREAM_W'(RS_DESC)) && (p_gen == slot_gen[p_jslot])
          && !failed[p_jslot];
      perr_slot <= p_jslot;
    end
  end

  for (genvar s = 0; s < N_S; s++) begin : g_out
    assign of_wr[s] = p_valid && (p_stream == STREAM_W'(s));

    ers_fifo #(
        .W    (OF_W),
        .DEPTH(OF_DEPTH)
    ) u_of (
        .clk     (clk),
        .rst     (rst),
        .wr_valid(of_wr[s]),
        .wr_ready(of_space_unused[s]),
        .wr_data (of_wdata),
        .rd_valid(of_valid[s]),
        .rd_ready(of_ready[s]),
        .rd_data (of_rdata[s]),
        .count   (of_count[s])
    );
  end

  // Consumer ports: stream numbers as in ers_pkg (desc, bitmap, copy 0..2).
  assign desc_rd.valid = of_valid[RS_DESC];
  assign {desc_rd.slot, desc_rd.perr, desc_rd.last, desc_rd.first} =
      of_rdata[RS_DESC][OF_W-1:OF_CTL_LSB];
  assign {desc_rd.resp, desc_rd.data} = of_rdata[RS_DESC][OF_CTL_LSB-1:0];
  assign of_ready[RS_DESC] = desc_rd.ready;
  assign bmp_rd.valid = of_valid[RS_BITMAP];
  assign {bmp_rd.slot, bmp_rd.perr, bmp_rd.last, bmp_rd.first} =
      of_rdata[RS_BITMAP][OF_W-1:OF_CTL_LSB];
  assign {bmp_rd.resp, bmp_rd.data} = of_rdata[RS_BITMAP][OF_CTL_LSB-1:0];
  assign of_ready[RS_BITMAP] = bmp_rd.ready;
  assign copy0_rd.valid = of_valid[RS_COPY0];
  assign {copy0_rd.slot, copy0_rd.perr, copy0_rd.last, copy0_rd.first} =
      of_rdata[RS_COPY0][OF_W-1:OF_CTL_LSB];
  assign {copy0_rd.resp, copy0_rd.data} = of_rdata[RS_COPY0][OF_CTL_LSB-1:0];
  assign of_ready[RS_COPY0] = copy0_rd.ready;
  assign copy1_rd.valid = of_valid[RS_COPY1];
  assign {copy1_rd.slot, copy1_rd.perr, copy1_rd.last, copy1_rd.first} =
      of_rdata[RS_COPY1][OF_W-1:OF_CTL_LSB];
  assign {copy1_rd.resp, copy1_rd.data} = of_rdata[RS_COPY1][OF_CTL_LSB-1:0];
  assign of_ready[RS_COPY1] = copy1_rd.ready;
  assign copy2_rd.valid = of_valid[RS_COPY2];
  assign {copy2_rd.slot, copy2_rd.perr, copy2_rd.last, copy2_rd.first} =
      of_rdata[RS_COPY2][OF_W-1:OF_CTL_LSB];
  assign {copy2_rd.resp, copy2_rd.data} = of_rdata[RS_COPY2][OF_CTL_LSB-1:0];
  assign of_ready[RS_COPY2] = copy2_rd.ready;
endmodule
