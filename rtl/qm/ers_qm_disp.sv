// ers_qm_disp: arbitration and dispatch of the queue manager.
// D0: weighted round-robin among eligible queues (a prefetched descriptor, a reserved CQ entry,
//     enabled or aborting); the grant pops the descriptor, takes the lowest free job slot and
//     reserves the next CQ entry of the queue. D0 grants only with D1 and D2 empty, so the
//     registered eligibility always reflects the previous grant: one dispatch every three
//     cycles, and no path from the checks back into the grant.
// D1: the popped descriptor is registered (macro RAM), so the checks start from a flop; a RAM
//     of flops is read directly (its read register holds the word through D2).
// D2: descriptor checks (prefetch parity, registered in D1; fetch error, abort, opcode, count,
//     copies, profile, rebuild list). A job whose profile is being computed is returned: the
//     descriptor goes back to the head of its queue, the slot and the CQ reservation are
//     released, and the queue is not eligible until the profile leaves PS_COMPUTING.
//     Otherwise the result goes to the job table; a passing job raises its profile lock in
//     the same cycle and writes its command header.
// D3-D5: count x codeword bytes (D4), count x message or bitmap bytes (D5), one pipelined
//     multiplier used twice; D5 writes the lengths and starts the reads, data write and job.
// D5-D7: status record address dst + roundup16(count x codeword bytes), two adder stages; D7
//     writes it with the record count and starts the status write.
// Latency: grant to issue start five cycles, seven for the status write; a failing prefetch
// entry's report (pf_perr_*) one cycle after D2. Handshakes: none outward (pulses).
module ers_qm_disp
  import ers_pkg::*;
  import ers_qm_pkg::*;
#(
    parameter int N_QUEUES   = 8,
    parameter int T_MAX      = 16,
    parameter int N_PROFILES = 8
) (
    input logic clk,
    input logic rst,
    // queue state
    input logic [N_QUEUES-1:0] q_run,  // enabled, engine enabled
    input logic [N_QUEUES-1:0] q_aborting,
    input logic [N_QUEUES-1:0][PF_CNT_W-1:0] pf_count,
    input logic [N_QUEUES-1:0][7:0] weight,
    input logic [N_QUEUES-1:0][23:0] addr_ext,
    input logic [N_QUEUES-1:0][RING_W-1:0] cq_size,
    input logic [N_QUEUES-1:0][RING_W-1:0] cq_head,
    input logic [N_QUEUES-1:0] cq_reset,
    output logic [N_QUEUES-1:0][RING_W-1:0] resv_ptr,  // next CQ entry to reserve
    // prefetch pop
    output logic pop_valid,
    output logic [QUEUE_W-1:0] pop_q,
    input pf_entry_t pop_entry,
    output logic [N_QUEUES-1:0] pop_pend,  // popped, in D1 or D2
    output logic unpop_valid,  // D2 returns the entry
    output logic [QUEUE_W-1:0] unpop_q,
    input logic pop_perr,  // parity of the popped entry, with pop_entry
    input logic pop_perr_tag,
    input logic pop_perr_head,
    input logic [N_QUEUES-1:0][RING_W-1:0] sq_head,  // SQ heads (descriptors accepted)
    input logic [PAR_ADDR_W-1:0] pop_addr,  // its RAM word address
    // parity error report of the prefetch RAM (a failing entry used at D2)
    output logic pf_perr_valid,
    output logic [PAR_ADDR_W-1:0] pf_perr_addr,
    // job table: slot state, allocation at D0, check result at D2
    input logic [N_JOBS-1:0] slot_busy,
    input logic [N_JOBS-1:0] slot_aborted,
    output logic alloc_valid,
    output logic [JOB_W-1:0] alloc_slot,
    output logic [QUEUE_W-1:0] alloc_queue,
    output logic [RING_W-1:0] alloc_cq_idx,
    output logic alloc_phase,
    output logic cancel_valid,  // D2 releases the slot
    output logic [JOB_W-1:0] cancel_slot,
    output logic info_valid,
    output logic [JOB_W-1:0] info_slot,
    output jt_info_t info,
    // profile table and lock
    ers_prof_if.user prof,
    output logic acq_valid,
    output logic [PROF_W-1:0] acq_prof,
    // command issuer: header at D2, lengths at D5, status fields at D7
    output logic hdr_valid,
    output logic [JOB_W-1:0] hdr_slot,
    output cmd_hdr_t hdr,
    output logic len_valid,
    output logic [JOB_W-1:0] len_slot,
    output logic [XLEN_W-1:0] len_cw,  // count x codeword bytes
    output logic [XLEN_W-1:0] len_aux,  // x message or bitmap bytes
    output logic st_valid,
    output logic [JOB_W-1:0] st_slot,
    output logic [CW_IDX_W-1:0] st_count,  // count (status records)
    output logic [DESC_ADDR_W-1:0] st_lo,  // status address, low bits
    output logic st_c  // carry into the extension
);
  if (N_PROFILES < 1 || N_PROFILES > 8) begin : g_bad_param0
    $fatal(1, "ers_qm_disp: N_PROFILES must be 1..8");
  end
  if (2 * T_MAX >= (1 << CNT_W)) begin : g_bad_param1
    $fatal(1, "ers_qm_disp: 2*T_MAX must fit CNT_W bits");
  end

  localparam int CPL_RU = 15;  // round-up of the codeword bytes to the record array
  localparam int PF_BITS = N_QUEUES * PF_DEPTH * $bits(pf_entry_t);  // prefetch RAM size

  // ---------------------------------------------------------------- D0 state
  logic        [    N_QUEUES-1:0]             elig;
  logic        [    N_QUEUES-1:0]             grant;
  logic                                       d0_ok;
  logic                                       d0_go;
  logic        [     QUEUE_W-1:0]             gq;
  logic        [       JOB_W-1:0]             free_slot;
  logic        [    N_QUEUES-1:0][RING_W-1:0] resv_next;  // resv_ptr + 1 around the ring
  logic        [    N_QUEUES-1:0]             resv_phase;
  logic        [    N_QUEUES-1:0]             pw_valid;  // queue waits for a computing profile
  logic        [    N_QUEUES-1:0][PROF_W-1:0] pw_prof;
  logic        [    N_QUEUES-1:0]             pw_set;
  logic        [    N_QUEUES-1:0]             pw_busy;  // its profile is still computing

  // ---------------------------------------------------------------- D1 state
  logic                                       d1_v;
  logic        [       JOB_W-1:0]             d1_slot;
  logic        [     QUEUE_W-1:0]             d1_q;
  logic        [       EXT_W-1:0]             d1_ext;
  logic        [      RING_W-1:0]             d1_cq_idx;
  logic                                       d1_phase;

  // ---------------------------------------------------------------- D2 state and checks
  pf_entry_t                                  d2_entry;
  logic                                       d2_perr;  // the entry failed its parity check
  logic                                       d2_perr_tag;  // ... in a byte of tag or flag
  logic                                       d2_perr_head;  // ... in a byte of the SQ head
  logic                                       d2_rob_perr;  // failed fetch: parity, not RRESP
  logic                                       d2_v;
  logic        [       JOB_W-1:0]             d2_slot;
  logic        [     QUEUE_W-1:0]             d2_q;
  logic        [       EXT_W-1:0]             d2_ext;
  logic        [      DESC_W-1:0]             d2_desc;  // the descriptor, reserved fields zero
  logic        [      RING_W-1:0]             d2_cq_idx;
  logic                                       d2_phase;
  logic                                       d2_wait;
  logic                                       d2_ret;  // the job is returned to its queue
  logic                                       d2_fire;
  logic                                       d2_pass;
  logic        [             3:0]             dsc_op;
  logic        [             1:0]             dsc_copies;
  logic                                       dsc_bmp;
  logic                                       dsc_irq;
  logic        [      PROF_W-1:0]             dsc_prof;
  logic        [    CW_IDX_W-1:0]             dsc_count;
  logic        [DESC_NLIST_W-1:0]             dsc_nlist;
  logic                                       dsc_lodd;  // bit 0 of the position list address
  logic                                       is_enc;
  logic                                       is_cmb;
  logic                                       is_rbd;
  logic                                       aborted;
  logic                                       op_ok;
  logic                                       copies_ok;
  logic                                       prof_in;
  prof_state_e                                p_state;
  logic        [       CNT_W-1:0]             p_nk;
  logic        [       CWB_W-1:0]             p_cw_bytes;
  logic        [       CWB_W-1:0]             p_msg_bytes;
  logic        [             7:0]             p_bmp_bytes;
  logic                                       prof_ok;
  logic                                       prof_busy;
  logic        [  N_PROFILES-1:0]             long_p;  // n_list + punct > n-k, per profile
  logic                                       list_long;
  logic                                       list_ok;
  logic                                       list_rd;  // the job reads a position list
  logic        [       RDP_W-1:0]             n_rd_all;  // read commands of a passing job
  cpl_status_e                                d2_status;
  logic        [             1:0]             copies_eff;
  logic                                       bmp_eff;

  // ---------------------------------------------------------------- D3-D7 state
  logic                                       d3_v;
  logic                                       d4_v;
  logic                                       d5_v;
  logic                                       d6_v;
  logic                                       d7_v;
  logic        [       JOB_W-1:0]             d3_slot;
  logic        [       JOB_W-1:0]             d4_slot;
  logic        [       JOB_W-1:0]             d5_slot;
  logic        [       JOB_W-1:0]             d6_slot;
  logic        [       JOB_W-1:0]             d7_slot;
  logic        [    CW_IDX_W-1:0]             d3_count;
  logic        [    CW_IDX_W-1:0]             d4_count;
  logic        [    CW_IDX_W-1:0]             d5_count;
  logic        [    CW_IDX_W-1:0]             d6_count;
  logic        [    CW_IDX_W-1:0]             d7_count;
  logic        [ DESC_ADDR_W-1:0]             d3_dst;
  logic        [ DESC_ADDR_W-1:0]             d4_dst;
  logic        [ DESC_ADDR_W-1:0]             d5_dst;
  logic        [DESC_ADDR_W-33:0]             d6_dst_hi;
  logic                                       mul_en1;
  logic        [    CW_IDX_W-1:0]             mul_a;
  logic        [       CWB_W-1:0]             mul_b;
  logic        [       CWB_W-1:0]             d3_aux_b;  // message or bitmap bytes, for D3
  logic        [      XLEN_W-1:0]             p_prod;
  logic        [      XLEN_W-1:0]             p_cw;  // D4: count x codeword bytes
  logic        [      XLEN_W-1:0]             p_aux;  // D5: count x message or bitmap bytes
  logic        [      XLEN_W-1:0]             d5_cw;
  logic        [      XLEN_W-5:0]             d5_ru;  // roundup16(count x codeword bytes) / 16
  logic        [            32:0]             d6_lo;  // dst[31:0] + roundup16, with carry
  logic        [DESC_ADDR_W-32:0]             d7_hi;  // dst[39:32] + carry, with carry
  logic        [            31:0]             d7_lo;

  function automatic logic [RING_W-1:0] ring_next(input logic [RING_W-1:0] v,
                                                  input logic [RING_W-1:0] size);
    return (v + RING_W'(1) == size) ? '0 : v + RING_W'(1);
  endfunction

  // ---------------------------------------------------------------- D0: eligibility
  // Registered. The CQ credit is the ring-full test on the reservation pointer: the entry
  // after the next reserved one must not be the software head, so reserved, in-flight and
  // unconsumed entries together stay below the ring size.
  always_ff @(posedge clk) begin
    if (rst) begin
      elig <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        elig[q] <= (pf_count[q] != '0) && (cq_size[q] > RING_W'(1)) &&
            (resv_next[q] != cq_head[q]) && (q_run[q] || q_aborting[q]) &&
            (!(pw_valid[q] || pw_set[q]) || q_aborting[q]);
      end
    end
  end

  always_comb begin
    free_slot = '0;
    for (int s = N_JOBS - 1; s >= 0; s--) begin
      if (!slot_busy[s]) free_slot = JOB_W'(s);
    end
  end

  assign d0_ok = (slot_busy != '1) && !d1_v && !d2_v;

  ers_wrr_arb #(
      .N (N_QUEUES),
      .WW(8)
  ) u_wrr (
      .clk   (clk),
      .rst   (rst),
      .req   (elig),
      .weight(weight),
      .accept(d0_ok),
      .grant (grant)
  );

  always_comb begin
    gq = '0;
    for (int q = 0; q < N_QUEUES; q++) begin
      if (grant[q]) gq = QUEUE_W'(q);
    end
  end

  assign d0_go = d0_ok && (grant != '0);
  assign pop_valid = d0_go;
  assign pop_q = gq;
  assign alloc_valid = d0_go;
  assign alloc_slot = free_slot;
  assign alloc_queue = gq;
  assign alloc_cq_idx = resv_ptr[gq];
  assign alloc_phase = q_bit(8'(resv_phase), gq);

  // Reservation pointers: phase 1 on the first pass, toggled at each wrap.
  always_ff @(posedge clk) begin
    if (rst) begin
      resv_ptr   <= '0;
      resv_next  <= {N_QUEUES{RING_W'(1)}};
      resv_phase <= '1;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        if (cq_reset[q]) begin
          resv_ptr[q]   <= '0;
          resv_next[q]  <= RING_W'(1);
          resv_phase[q] <= 1'b1;
        end else if (d2_ret && d2_q == QUEUE_W'(q)) begin
          // Undo the grant's reservation: no other grant came between (D1, D2 were busy).
          resv_ptr[q]   <= d2_cq_idx;
          resv_next[q]  <= resv_ptr[q];
          resv_phase[q] <= d2_phase;
        end else if (d0_go && gq == QUEUE_W'(q)) begin
          resv_ptr[q]  <= resv_next[q];
          resv_next[q] <= ring_next(resv_next[q], cq_size[q]);
          if (resv_next[q] == '0) resv_phase[q] <= !resv_phase[q];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      d1_v <= 1'b0;
      d2_v <= 1'b0;
    end else begin
      d1_v <= d0_go;
      if (d1_v) d2_v <= 1'b1;
      else if (d2_fire || d2_ret) d2_v <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (d0_go) begin
      d1_slot <= free_slot;
      d1_q    <= gq;
      d1_ext  <= addr_ext[gq];
      d1_cq_idx <= resv_ptr[gq];
      d1_phase <= q_bit(8'(resv_phase), gq);
    end
  end

  // D1 always moves on: D2 was empty when D1 was granted.
  always_ff @(posedge clk) begin
    if (d1_v) begin
      d2_slot   <= d1_slot;
      d2_q      <= d1_q;
      d2_ext    <= d1_ext;
      d2_cq_idx <= d1_cq_idx;
      d2_phase  <= d1_phase;
    end
  end

  // The popped entry for D2. From register-file macros it is captured in D1, so that the
  // checks start from a flop next to them. A prefetch RAM of flip-flops (up to RAM_FLOP_BITS)
  // has its read register already and keeps the word until the next pop, which comes only
  // after D2 (D0 waits for D1 and D2): D2 reads it directly.
  if (PF_BITS > RAM_FLOP_BITS) begin : g_capture
    always_ff @(posedge clk) begin
      if (d1_v) d2_entry <= pop_entry;
    end
  end else begin : g_direct
    assign d2_entry = pop_entry;
  end

  // The entry's parity flags (the byte checks behind the RAM's read data) are registered in
  // D1 in both configurations, so that the checks start from a flop.
  always_ff @(posedge clk) begin
    if (d1_v) begin
      d2_perr      <= pop_perr;
      d2_perr_tag  <= pop_perr_tag;
      d2_perr_head <= pop_perr_head;
    end
  end

  // ---------------------------------------------------------------- D2: descriptor fields
  assign d2_desc = desc_unpack(d2_entry.desc);
  assign dsc_op = d2_desc[DESC_OPCODE_LSB+:4];
  assign dsc_copies = d2_desc[DESC_COPIES_LSB+:2];
  assign dsc_bmp = d2_desc[DESC_FLAG_BITMAP];
  assign dsc_irq = d2_desc[DESC_FLAG_IRQ];
  assign dsc_prof = d2_desc[DESC_PROF_LSB+:PROF_W];
  assign dsc_count = d2_desc[DESC_COUNT_LSB+:CW_IDX_W];
  assign dsc_nlist = d2_desc[DESC_NLIST_LSB+:DESC_NLIST_W];
  assign dsc_lodd = d2_desc[DESC_BMP_LSB];
  assign is_enc = (dsc_op == OP_ENCODE);
  assign is_cmb = (dsc_op == OP_COMBINE);
  assign is_rbd = (dsc_op == OP_REBUILD);

  // Profile of the descriptor; an index past N_PROFILES reads as invalid.
  always_comb begin
    p_state = PS_INVALID;
    p_nk = '0;
    p_cw_bytes = '0;
    p_msg_bytes = '0;
    p_bmp_bytes = '0;
    for (int p = 0; p < N_PROFILES; p++) begin
      if (dsc_prof == PROF_W'(p)) begin
        p_state = prof.state[p];
        p_nk = prof.nk[p];
        p_cw_bytes = prof.cw_bytes[p];
        p_msg_bytes = prof.msg_bytes[p];
        p_bmp_bytes = prof.bmp_bytes[p];
      end
    end
  end

  // Rebuild list length against the profile: e = n_list + p erasures must not exceed n-k. The
  // sum and compare are made for every profile in parallel with the profile select (all from
  // flops), so the check adds only the select after them to the D2 path.
  always_comb begin
    for (int p = 0; p < N_PROFILES; p++) begin
      long_p[p] = ({1'b0, dsc_nlist} + {1'b0, prof.cfg[p].punct}) > {1'b0, prof.nk[p]};
    end
  end

  always_comb begin
    list_long = 1'b0;
    for (int p = 0; p < N_PROFILES; p++) begin
      if (dsc_prof == PROF_W'(p)) list_long = long_p[p];
    end
  end

  // ---------------------------------------------------------------- D2: checks
  // A job of an aborting queue completes as aborted: the queue's abort flag covers an abort
  // that began before the grant (it cannot end while the job holds its CQ reservation), the
  // slot's flag one that began between the grant and this check.
  assign aborted = q_bit(8'(q_aborting), d2_q) || slot_aborted[d2_slot];
  assign op_ok = (dsc_op == OP_ENCODE) || (dsc_op == OP_DECODE) || (dsc_op == OP_COMBINE) ||
      (dsc_op == OP_REBUILD);
  assign copies_ok = !is_cmb || (dsc_copies == 2'd2) || (dsc_copies == 2'd3);
  assign prof_in = ({1'b0, dsc_prof} < (PROF_W + 1)'(N_PROFILES));
  assign prof_ok = prof_in && (p_state == PS_VALID) && (p_nk <= CNT_W'(2 * T_MAX));
  assign prof_busy = prof_in && (p_state == PS_COMPUTING);
  // A rebuild list is an array of 16-bit entries: its address is even.
  assign list_ok = !is_rbd || (!list_long && !dsc_lodd);

  // A failed fetch whose beats answered OKAY failed the reorder buffer's parity check.
  assign d2_rob_perr = d2_entry.bad && !d2_entry.resp[1];

  // The prefetch entry's own parity comes first: nothing read from it can be trusted.
  always_comb begin
    d2_status = CPL_OK;
    d2_wait   = 1'b0;
    if (d2_perr || d2_rob_perr) d2_status = CPL_PARITY;
    else if (d2_entry.bad) d2_status = CPL_READ_ERROR;
    else if (aborted) d2_status = CPL_ABORTED;
    else if (!op_ok) d2_status = CPL_BAD_OPCODE;
    else if (dsc_count == '0) d2_status = CPL_BAD_COUNT;
    else if (!copies_ok) d2_status = CPL_BAD_COPIES;
    else if (prof_busy) d2_wait = 1'b1;
    else if (!prof_ok) d2_status = CPL_BAD_PROFILE;
    else if (!list_ok) d2_status = CPL_BAD_LIST;
  end

  assign d2_fire = d2_v && !d2_wait;
  assign d2_ret = d2_v && d2_wait;
  assign unpop_valid = d2_ret;
  assign unpop_q = d2_q;
  assign cancel_valid = d2_ret;
  assign cancel_slot = d2_slot;

  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      pop_pend[q] = (d1_v && d1_q == QUEUE_W'(q)) || (d2_v && d2_q == QUEUE_W'(q));
    end
  end

  // ---------------------------------------------------------------- profile wait per queue
  // A returned job's queue stays out of arbitration while the profile computes (unless the
  // queue is aborted: an aborted job does not look at its profile). The wait ends the cycle
  // after the profile leaves PS_COMPUTING; a new commit in between only returns it again.
  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      pw_set[q]  = d2_ret && (d2_q == QUEUE_W'(q));
      pw_busy[q] = 1'b0;
      for (int p = 0; p < N_PROFILES; p++) begin
        if (pw_prof[q] == PROF_W'(p) && prof.state[p] == PS_COMPUTING) pw_busy[q] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pw_valid <= '0;
    end else begin
      pw_valid <= pw_set | (pw_valid & pw_busy);
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < N_QUEUES; q++) begin
      if (pw_set[q]) pw_prof[q] <= dsc_prof;
    end
  end
  assign d2_pass = d2_fire && (d2_status == CPL_OK);
  assign copies_eff = is_cmb ? dsc_copies : 2'd1;
  // The bitmap flag is ignored for encode and rebuild jobs; a rebuild job reads its position
  // list on the bitmap stream instead (none when the list is empty).
  assign bmp_eff = dsc_bmp && !is_enc && !is_rbd;
  assign list_rd = is_rbd && (dsc_nlist != '0);
  assign n_rd_all = RDP_W'(copies_eff) + RDP_W'(bmp_eff) + RDP_W'(list_rd);

  // The lock is raised in the cycle the profile is seen valid, so no commit can slip between.
  assign acq_valid = d2_pass;
  assign acq_prof = dsc_prof;

  assign info_valid = d2_fire;
  assign info_slot = d2_slot;

  // The tag is the descriptor's unless the fetch failed or a byte holding the tag or the
  // failed-fetch flag failed its parity check.
  always_comb begin
    info.tag = (d2_entry.bad || d2_perr_tag) ? '0 : d2_desc[DESC_TAG_LSB+:TAG_W];
    // An SQ head that failed its check is replaced by the queue's SQ head now, which is past
    // the descriptor (every descriptor before it is accepted): safe for software to reuse.
    info.sq_head = d2_perr_head ? sq_head[d2_q] : d2_entry.sq_head;
    info.irq = dsc_irq || d2_entry.bad || d2_perr;
    info.encode = is_enc;
    info.prof = dsc_prof;
    info.count = dsc_count;
    info.status = d2_status;
    info.resp = d2_entry.resp;
    info.ram = d2_perr ? PAR_PREFETCH : PAR_ROB;
    info.traffic = (d2_status == CPL_OK);
    info.n_rd = (d2_status == CPL_OK) ? n_rd_all : '0;
    info.n_wr = (d2_status == CPL_OK) ? (is_enc ? WRP_W'(1) : WRP_W'(2)) : '0;
    info.recs = (d2_status == CPL_OK) && !is_enc;
  end

  // ---------------------------------------------------------------- D2: parity report
  // Once per failing entry used: a failing entry is never returned (its status is set before
  // the profile wait), so each report is of a pop that D2 consumed. The address is held by
  // the fetch block until the next pop, which comes after D2.
  always_ff @(posedge clk) begin
    if (rst) begin
      pf_perr_valid <= 1'b0;
    end else begin
      pf_perr_valid <= d2_fire && d2_perr;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_fire && d2_perr) pf_perr_addr <= pop_addr;
  end

  assign hdr_valid = d2_pass;
  assign hdr_slot  = d2_slot;

  always_comb begin
    hdr.opcode = opcode_e'(dsc_op);
    hdr.copies = copies_eff;
    hdr.bitmap = bmp_eff;
    hdr.strict = is_cmb && d2_desc[DESC_FLAG_STRICT];
    hdr.n_list = is_rbd ? dsc_nlist : '0;
    hdr.prof = dsc_prof;
    hdr.count = dsc_count;
    hdr.ext = d2_ext;
    hdr.src0 = d2_desc[DESC_SRC0_LSB+:DESC_ADDR_W];
    hdr.src1 = d2_desc[DESC_SRC1_LSB+:DESC_ADDR_W];
    hdr.src2 = d2_desc[DESC_SRC2_LSB+:DESC_ADDR_W];
    hdr.bmp = d2_desc[DESC_BMP_LSB+:DESC_ADDR_W];
    hdr.dst = d2_desc[DESC_DST_LSB+:DESC_ADDR_W];
  end

  // ---------------------------------------------------------------- D3-D4: lengths
  // One multiplier for both products: count x codeword bytes from D2 (product in D4), count x
  // message or bitmap bytes from D3 (product in D5). D2 passes at most once every three
  // cycles (D0 grants only with D1 and D2 empty), so one job's two uses never meet another's.
  assign mul_en1 = d2_pass || d3_v;
  assign mul_a   = d3_v ? d3_count : dsc_count;
  assign mul_b   = d3_v ? d3_aux_b : p_cw_bytes;

  always_ff @(posedge clk) begin
    if (d2_pass) d3_aux_b <= is_enc ? p_msg_bytes : CWB_W'(p_bmp_bytes);
  end

  ers_qm_mul #(
      .A_W(CW_IDX_W),
      .B_W(CWB_W)
  ) u_mul (
      .clk(clk),
      .en1(mul_en1),
      .a  (mul_a),
      .b  (mul_b),
      .en2(d3_v || d4_v),
      .p  (p_prod)
  );

  assign p_cw  = p_prod;  // in D4
  assign p_aux = p_prod;  // in D5

  // ---------------------------------------------------------------- D3-D7 valid chain
  always_ff @(posedge clk) begin
    if (rst) begin
      d3_v <= 1'b0;
      d4_v <= 1'b0;
      d5_v <= 1'b0;
      d6_v <= 1'b0;
      d7_v <= 1'b0;
    end else begin
      d3_v <= d2_pass;
      d4_v <= d3_v;
      d5_v <= d4_v;
      d6_v <= d5_v;
      d7_v <= d6_v;
    end
  end

  // ---------------------------------------------------------------- D3-D7 datapath
  always_ff @(posedge clk) begin
    if (d2_pass) begin
      d3_slot  <= d2_slot;
      d3_count <= dsc_count;
      d3_dst   <= hdr.dst;
    end
    if (d3_v) begin
      d4_slot  <= d3_slot;
      d4_count <= d3_count;
      d4_dst   <= d3_dst;
    end
    if (d4_v) begin
      d5_slot  <= d4_slot;
      d5_count <= d4_count;
      d5_dst   <= d4_dst;
      d5_cw    <= p_cw;
      d5_ru    <= (XLEN_W - 4)'((p_cw + XLEN_W'(CPL_RU)) >> 4);
    end
    if (d5_v) begin
      d6_slot   <= d5_slot;
      d6_count  <= d5_count;
      d6_dst_hi <= d5_dst[DESC_ADDR_W-1:32];
      d6_lo     <= {1'b0, d5_dst[31:0]} + {{(33 - XLEN_W) {1'b0}}, d5_ru, 4'h0};
    end
    if (d6_v) begin
      d7_slot  <= d6_slot;
      d7_count <= d6_count;
      d7_lo    <= d6_lo[31:0];
      d7_hi    <= {1'b0, d6_dst_hi} + (DESC_ADDR_W - 31)'(d6_lo[32]);
    end
  end

  // The status record address is {ext, dst} + roundup16: its low DESC_ADDR_W bits and the
  // carry into the extension, which the issuer adds to the slot's extension.
  assign len_valid = d5_v;
  assign len_slot = d5_slot;
  assign len_cw = d5_cw;
  assign len_aux = p_aux;
  assign st_valid = d7_v;
  assign st_slot = d7_slot;
  assign st_count = d7_count;
  assign st_lo = {d7_hi[DESC_ADDR_W-33:0], d7_lo};
  assign st_c = d7_hi[DESC_ADDR_W-32];

endmodule
