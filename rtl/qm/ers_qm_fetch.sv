// ers_qm_fetch: descriptor prefetch of the queue manager.
// Keeps PF_DEPTH descriptors per queue in one 1R1W RAM. A queue with FETCH_MIN free entries
// and unfetched descriptors is refilled by one read command (stream RS_DESC) of up to PF_DEPTH
// descriptors that never crosses the ring wrap or a 4 KB boundary; entries are reserved when
// the command is taken, so the data are always accepted (desc_rd.ready stays high, except while
// a command cut short is closed). Descriptor beats are assembled and written to the RAM at the
// descriptor's last beat; the SQ head advances then (the descriptor is accepted).
// Command generation: select (round robin) -> ring arithmetic -> limits -> burst length ->
// offer, one command every five cycles, with up to FQ_DEPTH commands outstanding.
// Pop: the dispatcher pops a queue's oldest entry; it is on pop_entry in the next cycle and
// stays there until the next pop. Until the dispatcher has used it (pop_pend) the entry is
// still counted as held for the refill, so an unpop (a job returned for a computing profile)
// puts it back at the head of its queue intact.
// Parity: a beat flagged perr by the read engine fails its descriptor's fetch (PF_RESP_PARITY
// unless a beat answered an error); pop_perr, pop_perr_tag (a byte holding the tag or the
// failed-fetch flag) and pop_perr_head (a byte holding the SQ head) come with pop_entry from
// the RAM's byte checks (combinational), for the dispatcher to register in D1.
module ers_qm_fetch
  import ers_pkg::*;
  import ers_qm_pkg::*;
#(
    parameter int N_QUEUES = 8,
    parameter int AXI_DW   = 128
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
    // ring configuration
    input logic [N_QUEUES-1:0][ADDR_W-1:0] sq_base,
    input logic [N_QUEUES-1:0][RING_W-1:0] sq_size,
    input logic [N_QUEUES-1:0][RING_W-1:0] sq_tail,
    input logic [N_QUEUES-1:0] sq_reset,
    input logic [N_QUEUES-1:0] fetch_en,  // queue may fetch now
    // descriptor read command, taken by the read command issuer
    output logic fcmd_valid,
    input logic fcmd_take,
    output logic [ADDR_W-1:0] fcmd_addr,
    output logic [LEN_W-1:0] fcmd_len,
    // descriptor data from the read engine
    ers_rddata_if.dst desc_rd,
    // prefetch state
    output logic [N_QUEUES-1:0][RING_W-1:0] sq_head,
    output logic [N_QUEUES-1:0][PF_CNT_W-1:0] pf_count,  // entries held
    output logic [N_QUEUES-1:0][PF_CNT_W-1:0] pf_inflight,  // entries being fetched
    output logic fetch_busy,
    // pop by the dispatcher
    input logic pop_valid,
    input logic [QUEUE_W-1:0] pop_q,
    output pf_entry_t pop_entry,
    input logic [N_QUEUES-1:0] pop_pend,
    input logic unpop_valid,
    input logic [QUEUE_W-1:0] unpop_q,
    // parity check of the popped entry (RAM PAR_PREFETCH), with pop_entry
    output logic pop_perr,  // a byte of the entry failed
    output logic pop_perr_tag,  // a byte holding the tag or the failed-fetch flag failed
    output logic pop_perr_head,  // a byte holding the SQ head failed
    output logic [PAR_ADDR_W-1:0] pop_addr  // RAM word address of the popped entry
);
  localparam int DESC_BEATS = DESC_W / AXI_DW;
  localparam int BT_W = (DESC_BEATS > 1) ? $clog2(DESC_BEATS) : 1;
  localparam int PF_RAM_DEPTH = N_QUEUES * PF_DEPTH;
  localparam int PF_AW = $clog2(PF_RAM_DEPTH);
  localparam int PF_ENTRY_W = $bits(pf_entry_t);
  localparam int PF_BITS = PF_RAM_DEPTH * PF_ENTRY_W;
  localparam int DESC_PER_4K = AXI_4K / DESC_BYTES;
  localparam int FQ_W = QUEUE_W + PF_CNT_W;
  // Bits of the tag in the stored forms: in the entry (descriptor without its reserved
  // fields) and in the descriptor as the beats hold it.
  localparam int TAG_ENT_LO = pfd_bit(DESC_TAG_LSB);
  localparam int TAG_ENT_HI = pfd_bit(DESC_TAG_LSB + TAG_W - 1);
  localparam int TAG_DSC_LO = DESC_TAG_LSB;
  localparam int TAG_DSC_HI = DESC_TAG_LSB + TAG_W - 1;

  if (AXI_DW != 32 && AXI_DW != 64 && AXI_DW != 128 && AXI_DW != 256) begin : g_bad_param0
    $fatal(1, "ers_qm_fetch: AXI_DW must be 32, 64, 128 or 256");
  end
  if (N_QUEUES < 1 || N_QUEUES > 8) begin : g_bad_param1
    $fatal(1, "ers_qm_fetch: N_QUEUES must be 1..8");
  end
  if ((1 << PF_PTR_W) != PF_DEPTH || FETCH_MIN > PF_DEPTH) begin : g_bad_param2
    $fatal(1, "ers_qm_fetch: PF_DEPTH must be 2^PF_PTR_W and at least FETCH_MIN");
  end

  // The named bit positions of the stored entry (for the parity byte maps) match the
  // structures.
  localparam pf_entry_t ENT_BAD = '{sq_head: '0, resp: '0, bad: 1'b1, desc: '0};
  localparam pf_entry_t ENT_HEAD = '{sq_head: RING_W'(1), resp: '0, bad: 1'b0, desc: '0};
  localparam pf_meta_t META_BAD = '{sq_head: '0, resp: '0, bad: 1'b1};
  localparam pf_meta_t META_HEAD = '{sq_head: RING_W'(1), resp: '0, bad: 1'b0};
  if (ENT_BAD != pf_entry_t'(1) << PF_BAD_BIT || ENT_HEAD != pf_entry_t'(1) << PF_HEAD_LSB ||
      META_BAD != pf_meta_t'(1) << PF_META_BAD_BIT ||
      META_HEAD != pf_meta_t'(1) << PF_META_HEAD_LSB) begin : g_bad_layout
    $fatal(1, "ers_qm_fetch: PF_*_BIT and PF_*_LSB do not match pf_entry_t, pf_meta_t");
  end

  typedef enum logic [2:0] {
    FS_IDLE,  // choose a queue that needs a refill
    FS_CALC,  // ring distance, distance to the wrap, low address sum, free entries
    FS_SAT,   // descriptors available, each limit saturated at PF_DEPTH, high address
    FS_MIN,   // burst length: the smallest limit
    FS_OFFER  // command offered to the read command issuer
  } fetch_state_e;

  // ---------------------------------------------------------------- per-queue state
  logic [N_QUEUES-1:0][RING_W-1:0] fptr;  // next descriptor to fetch
  logic [N_QUEUES-1:0][PF_PTR_W-1:0] pf_wr;
  logic [N_QUEUES-1:0][PF_PTR_W-1:0] pf_rd;
  logic [N_QUEUES-1:0] fetch_req;
  logic [N_QUEUES-1:0] q_got;  // an entry of the queue is written
  logic [N_QUEUES-1:0] q_popped;  // the dispatcher pops the queue
  logic [N_QUEUES-1:0] q_unpop;  // the dispatcher returns the queue's popped entry
  logic [N_QUEUES-1:0] q_sent;  // a command of the queue is taken

  // ---------------------------------------------------------------- command generation
  fetch_state_e fs;
  logic [QUEUE_W-1:0] f_q;
  logic [RING_W:0] f_diff;  // tail - fptr, bit RING_W: negative
  logic [RING_W-1:0] f_wrap;  // size - fptr
  logic [32:0] f_alo;  // base[31:0] + fptr*32, with carry
  logic [PF_CNT_W-1:0] f_space;
  logic [PF_CNT_W-1:0] f_avail_s;
  logic [PF_CNT_W-1:0] f_wrap_s;
  logic [PF_CNT_W-1:0] f_4k_s;
  logic [31:0] f_ahi;
  logic [PF_CNT_W-1:0] f_n;
  logic [RING_W-1:0] f_fptr_nx;  // fetch pointer after the offered command
  logic [N_QUEUES-1:0] arb_req;
  logic [N_QUEUES-1:0] arb_grant;
  logic arb_take;
  logic [QUEUE_W-1:0] arb_q;
  logic take;
  logic [PF_CNT_W-1:0] n_min;

  // ---------------------------------------------------------------- command FIFO, arrival
  logic fq_wr_ready;
  logic [$clog2(FQ_DEPTH+1)-1:0] unused_fq_count;  // fullness is wr_ready
  logic fq_rd_valid;
  logic [FQ_W-1:0] fq_rd_data;
  logic [QUEUE_W-1:0] a_q;  // queue of the oldest outstanding command
  logic [PF_CNT_W-1:0] a_n;  // its descriptors
  logic [PF_CNT_W-1:0] a_done;  // descriptors of it written so far
  logic [BT_W-1:0] a_beat;  // beat inside the descriptor
  logic a_flush;  // closing a command cut short
  logic [1:0] a_resp;  // worst response of the descriptor so far
  logic a_perr;  // a beat of the descriptor so far failed the reorder buffer's parity
  logic beat_perr;
  logic beat;
  logic unused_desc;
  logic final_beat;
  logic last_desc;
  logic ent_wr;  // a prefetch entry is written this cycle
  logic cmd_end;  // the oldest command is complete
  logic [1:0] beat_resp;
  pf_meta_t ent_meta;
  logic [PF_AW-1:0] ram_waddr;
  logic [PF_AW-1:0] ram_raddr;

  function automatic logic [PF_CNT_W-1:0] sat_pf(input logic [RING_W-1:0] v);
    return (v >= RING_W'(PF_DEPTH)) ? PF_CNT_W'(PF_DEPTH) : v[PF_CNT_W-1:0];
  endfunction

  function automatic logic [PF_CNT_W-1:0] min_pf(input logic [PF_CNT_W-1:0] a,
                                                 input logic [PF_CNT_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Byte g of a stored word holds one of the bits lo..hi.
  function automatic logic byte_hit(input int g, input int lo, input int hi);
    return (g * PAR_GRAIN <= hi) && (g * PAR_GRAIN + PAR_GRAIN - 1 >= lo);
  endfunction

  function automatic logic [RING_W-1:0] ring_next(input logic [RING_W-1:0] v,
                                                  input logic [RING_W-1:0] size);
    return (v + RING_W'(1) == size) ? '0 : v + RING_W'(1);
  endfunction

  // ---------------------------------------------------------------- refill requests
  // Registered; a request seen one cycle late is harmless because FS_CALC recomputes
  // everything from the current pointers.
  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_req <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        fetch_req[q] <= fetch_en[q] && (fptr[q] != sq_tail[q]) &&
            ({1'b0, pf_count[q]} + {1'b0, pf_inflight[q]} + (PF_CNT_W + 1)'(pop_pend[q]) <=
             (PF_CNT_W + 1)'(PF_DEPTH - FETCH_MIN));
      end
    end
  end

  assign arb_req  = (fs == FS_IDLE && fq_wr_ready) ? fetch_req : '0;
  assign arb_take = (arb_grant != '0);

  ers_rr_arb #(
      .N(N_QUEUES)
  ) u_arb (
      .clk   (clk),
      .rst   (rst),
      .req   (arb_req),
      .accept(arb_take),
      .grant (arb_grant)
  );

  always_comb begin
    arb_q = '0;
    for (int q = 0; q < N_QUEUES; q++) begin
      if (arb_grant[q]) arb_q = QUEUE_W'(q);
    end
  end

  // ---------------------------------------------------------------- command sequence
  always_comb begin
    n_min = min_pf(min_pf(f_avail_s, f_wrap_s), min_pf(f_4k_s, f_space));
  end

  assign fcmd_valid = (fs == FS_OFFER) && q_bit(8'(fetch_en), f_q);
  assign take = fcmd_valid && fcmd_take;
  assign fcmd_addr = {f_ahi, f_alo[31:0]};
  assign fcmd_len = LEN_W'(f_n) << DESC_SHIFT;

  always_ff @(posedge clk) begin
    if (rst) begin
      fs <= FS_IDLE;
    end else if (fs != FS_IDLE && q_bit(8'(sq_reset), f_q)) begin
      fs <= FS_IDLE;  // the ring was reconfigured under a computed command
    end else begin
      case (fs)
        FS_IDLE:  if (arb_take) fs <= FS_CALC;
        FS_CALC:  fs <= FS_SAT;
        FS_SAT:   fs <= FS_MIN;
        FS_MIN:   fs <= (n_min == '0) ? FS_IDLE : FS_OFFER;
        FS_OFFER: if (take || !q_bit(8'(fetch_en), f_q)) fs <= FS_IDLE;
        default:  fs <= FS_IDLE;
      endcase
    end
  end

  // Ring arithmetic of the selected queue, one adder level per stage.
  always_ff @(posedge clk) begin
    if (fs == FS_IDLE && arb_take) f_q <= arb_q;
    if (fs == FS_CALC) begin
      f_diff <= {1'b0, sq_tail[f_q]} - {1'b0, fptr[f_q]};
      f_wrap <= sq_size[f_q] - fptr[f_q];
      f_alo <= {1'b0, sq_base[f_q][31:0]} + {{(33 - RING_W - DESC_SHIFT) {1'b0}}, fptr[f_q],
                                            {DESC_SHIFT{1'b0}}};
      f_space <= PF_CNT_W'(PF_DEPTH) - pf_count[f_q] - pf_inflight[f_q] - PF_CNT_W'(q_bit(
          8'(pop_pend), f_q
      ));
    end
    if (fs == FS_SAT) begin
      f_avail_s <= sat_pf(f_diff[RING_W-1:0] + (f_diff[RING_W] ? sq_size[f_q] : '0));
      f_wrap_s <= sat_pf(f_wrap);
      f_4k_s <= sat_pf(RING_W'(DESC_PER_4K) - RING_W'(f_alo[11:DESC_SHIFT]));
      f_ahi <= sq_base[f_q][63:32] + {31'h0, f_alo[32]};
    end
    if (fs == FS_MIN) f_n <= n_min;
  end

  // The offered command ends at the ring wrap when it is as long as the distance to the wrap
  // (it never crosses it); one adder for all queues, on the selected queue's pointer.
  assign f_fptr_nx = (RING_W'(f_n) == f_wrap) ? '0 : fptr[f_q] + RING_W'(f_n);

  // ---------------------------------------------------------------- outstanding commands
  ers_fifo #(
      .W    (FQ_W),
      .DEPTH(FQ_DEPTH)
  ) u_fq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(take),
      .wr_ready(fq_wr_ready),
      .wr_data ({f_q, f_n}),
      .rd_valid(fq_rd_valid),
      .rd_ready(cmd_end),
      .rd_data (fq_rd_data),
      .count   (unused_fq_count)
  );

  assign a_q = fq_rd_data[FQ_W-1-:QUEUE_W];
  assign a_n = fq_rd_data[PF_CNT_W-1:0];

  // ---------------------------------------------------------------- arrival
  // Beats of the oldest command. A command that ends early (last before its final beat, as
  // after a read error on a failed slot) is closed by writing its remaining descriptors as
  // failed fetches, one per cycle, with ready low.
  assign desc_rd.ready = !a_flush;
  // first and slot carry nothing here: the command order gives the first beat, and
  // descriptor commands belong to no job slot.
  assign unused_desc = desc_rd.first ^ (^desc_rd.slot);
  assign beat = desc_rd.valid && desc_rd.ready;
  assign final_beat = (a_beat == BT_W'(DESC_BEATS - 1));
  assign last_desc = (a_done + PF_CNT_W'(1) == a_n);
  assign ent_wr = a_flush || (beat && (final_beat || desc_rd.last));
  assign cmd_end = ent_wr && last_desc;
  assign beat_resp = (desc_rd.resp > a_resp) ? desc_rd.resp : a_resp;
  assign beat_perr = desc_rd.perr || a_perr;

  always_ff @(posedge clk) begin
    if (rst) begin
      a_done  <= '0;
      a_beat  <= '0;
      a_flush <= 1'b0;
      a_resp  <= AXI_RESP_OKAY;
      a_perr  <= 1'b0;
    end else begin
      if (beat) begin
        a_beat <= (final_beat || desc_rd.last) ? '0 : a_beat + BT_W'(1);
        a_resp <= (final_beat || desc_rd.last) ? AXI_RESP_OKAY : beat_resp;
        a_perr <= (final_beat || desc_rd.last) ? 1'b0 : beat_perr;
      end
      if (ent_wr) a_done <= last_desc ? '0 : a_done + PF_CNT_W'(1);
      if (beat && desc_rd.last && !last_desc) a_flush <= 1'b1;
      if (a_flush && last_desc) a_flush <= 1'b0;
    end
  end

  // The entry's state, written with its last beat (or as a failed fetch). An error response
  // names the failure before a parity error of the same descriptor (read error first).
  always_comb begin
    ent_meta.sq_head = ring_next(sq_head[a_q], sq_size[a_q]);
    ent_meta.bad = a_flush || !final_beat || beat_resp[1] || beat_perr;
    ent_meta.resp = a_flush ? AXI_RESP_SLVERR : beat_resp;
    if (!a_flush && !final_beat && !beat_resp[1]) ent_meta.resp = AXI_RESP_SLVERR;
    if (!a_flush && final_beat && !beat_resp[1] && beat_perr) ent_meta.resp = PF_RESP_PARITY;
  end

  // ---------------------------------------------------------------- prefetch RAM
  // Entries are reserved when their command is taken, so an entry being written is never one
  // that can be popped. Descriptors are kept without their reserved fields.
  assign ram_waddr = PF_AW'({a_q, pf_wr[a_q]});
  assign ram_raddr = PF_AW'({pop_q, pf_rd[pop_q]});

  // The popped entry's address, held with it (for the parity report).
  always_ff @(posedge clk) begin
    if (pop_valid) pop_addr <= PAR_ADDR_W'(ram_raddr);
  end

  if (PF_BITS > RAM_FLOP_BITS) begin : g_whole
    // Register-file macros: the beats are assembled and the whole entry is written with the
    // descriptor's last beat. At AXI_DW = 256 a descriptor is one beat (the SQ base is 32-byte
    // aligned), written as it arrives with no assembly register.
    logic      [DESC_W-1:0] d_full;
    pf_entry_t              ent;
    logic                   unused_rsv;

    if (DESC_BEATS > 1) begin : g_asm
      logic [DESC_W-AXI_DW-1:0] a_asm;  // earlier beats of the descriptor

      always_ff @(posedge clk) begin
        for (int b = 0; b < DESC_BEATS - 1; b++) begin
          if (beat && a_beat == BT_W'(b)) a_asm[b*AXI_DW+:AXI_DW] <= desc_rd.data;
        end
      end

      assign d_full = {desc_rd.data, a_asm};
    end else begin : g_one
      assign d_full = desc_rd.data;
    end
    assign unused_rsv = ^{d_full[RSV1_LSB+:RSV1_W], d_full[RSV0_LSB+:RSV0_W]};

    always_comb begin
      ent.sq_head = ent_meta.sq_head;
      ent.resp = ent_meta.resp;
      ent.bad = ent_meta.bad;
      ent.desc = {
        d_full[DESC_W-1:RSV1_LSB+RSV1_W], d_full[RSV1_LSB-1:RSV0_LSB+RSV0_W], d_full[RSV0_LSB-1:0]
      };
    end

    // Failing bytes of the word read; the tag's bytes and the failed-fetch flag's byte.
    localparam int NG = (PF_ENTRY_W + PAR_GRAIN - 1) / PAR_GRAIN;
    logic [NG-1:0] perr_ram;
    logic [NG-1:0] tag_bytes;
    logic [NG-1:0] head_bytes;

    always_comb begin
      for (int g = 0; g < NG; g++) begin
        tag_bytes[g]  = byte_hit(g, TAG_ENT_LO, TAG_ENT_HI) || byte_hit(g, PF_BAD_BIT, PF_BAD_BIT);
        head_bytes[g] = byte_hit(g, PF_HEAD_LSB, PF_HEAD_LSB + RING_W - 1);
      end
    end

    assign pop_perr = (perr_ram != '0);
    assign pop_perr_tag = ((perr_ram & tag_bytes) != '0);
    assign pop_perr_head = ((perr_ram & head_bytes) != '0);

    ers_ram_1r1w #(
        .W     (PF_ENTRY_W),
        .DEPTH (PF_RAM_DEPTH),
        .PAR_ID(PAR_PREFETCH)
    ) u_ram (
        .clk    (clk),
        .rst    (rst),
        .inj    (par_inj),
        .wr_en  (ent_wr),
        .wr_addr(ram_waddr),
        .wr_data(ent),
        .rd_en  (pop_valid),
        .rd_addr(ram_raddr),
        .rd_data(pop_entry),
        .rd_perr(perr_ram)
    );
  end else begin : g_beats
    // Flip-flops: one array per beat position, each beat written into its reserved entry as it
    // arrives (no assembly register), and one for the entry's state; all read together.
    logic     [DESC_BEATS-1:0][AXI_DW-1:0] rd_beat;
    logic     [    DESC_W-1:0]             rd_desc;
    pf_meta_t                              rd_meta;
    logic                                  unused_rsv;

    localparam int NGB = AXI_DW / PAR_GRAIN;  // bytes of a beat
    localparam int NGM = ($bits(pf_meta_t) + PAR_GRAIN - 1) / PAR_GRAIN;  // of the state
    logic [DESC_BEATS-1:0] beat_perr_any;
    logic [DESC_BEATS-1:0] beat_perr_tag;
    logic [NGM-1:0] perr_meta;  // failing bytes of the state read
    logic [NGM-1:0] bad_bytes;
    logic [NGM-1:0] head_bytes;

    for (genvar b = 0; b < DESC_BEATS; b++) begin : g_beat
      // Failing bytes of the beat read; the bytes holding tag bits (descriptor bits
      // b*AXI_DW + 8g ...).
      logic [NGB-1:0] perr_ram_b;
      logic [NGB-1:0] tag_bytes;

      always_comb begin
        for (int g = 0; g < NGB; g++) begin
          tag_bytes[g] = byte_hit(g, TAG_DSC_LO - b * AXI_DW, TAG_DSC_HI - b * AXI_DW);
        end
      end

      assign beat_perr_any[b] = (perr_ram_b != '0);
      assign beat_perr_tag[b] = ((perr_ram_b & tag_bytes) != '0);

      ers_ram_1r1w #(
          .W     (AXI_DW),
          .DEPTH (PF_RAM_DEPTH),
          .PAR_ID(PAR_PREFETCH)
      ) u_ram (
          .clk    (clk),
          .rst    (rst),
          .inj    (par_inj),
          .wr_en  (beat && a_beat == BT_W'(b)),
          .wr_addr(ram_waddr),
          .wr_data(desc_rd.data),
          .rd_en  (pop_valid),
          .rd_addr(ram_raddr),
          .rd_data(rd_beat[b]),
          .rd_perr(perr_ram_b)
      );
    end

    always_comb begin
      for (int g = 0; g < NGM; g++) begin
        bad_bytes[g]  = byte_hit(g, PF_META_BAD_BIT, PF_META_BAD_BIT);
        head_bytes[g] = byte_hit(g, PF_META_HEAD_LSB, PF_META_HEAD_LSB + RING_W - 1);
      end
    end

    // A failed fetch's beats are not used (a command cut short leaves them unwritten): only
    // the state word's check counts for such an entry.
    assign pop_perr = ((beat_perr_any != '0) && !rd_meta.bad) || (perr_meta != '0);
    assign pop_perr_tag = (beat_perr_tag != '0) || ((perr_meta & bad_bytes) != '0);
    assign pop_perr_head = ((perr_meta & head_bytes) != '0);

    ers_ram_1r1w #(
        .W     ($bits(pf_meta_t)),
        .DEPTH (PF_RAM_DEPTH),
        .PAR_ID(PAR_PREFETCH)
    ) u_meta (
        .clk    (clk),
        .rst    (rst),
        .inj    (par_inj),
        .wr_en  (ent_wr),
        .wr_addr(ram_waddr),
        .wr_data(ent_meta),
        .rd_en  (pop_valid),
        .rd_addr(ram_raddr),
        .rd_data(rd_meta),
        .rd_perr(perr_meta)
    );

    assign rd_desc = rd_beat;
    assign unused_rsv = ^{rd_desc[RSV1_LSB+:RSV1_W], rd_desc[RSV0_LSB+:RSV0_W]};

    always_comb begin
      pop_entry.sq_head = rd_meta.sq_head;
      pop_entry.resp = rd_meta.resp;
      pop_entry.bad = rd_meta.bad;
      pop_entry.desc = {
        rd_desc[DESC_W-1:RSV1_LSB+RSV1_W],
        rd_desc[RSV1_LSB-1:RSV0_LSB+RSV0_W],
        rd_desc[RSV0_LSB-1:0]
      };
    end
  end

  // ---------------------------------------------------------------- pointers and counts
  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      q_got[q] = ent_wr && (a_q == QUEUE_W'(q));
      q_popped[q] = pop_valid && (pop_q == QUEUE_W'(q));
      q_unpop[q] = unpop_valid && (unpop_q == QUEUE_W'(q));
      q_sent[q] = take && (f_q == QUEUE_W'(q));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fptr <= '0;
      sq_head <= '0;
      pf_wr <= '0;
      pf_rd <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        if (sq_reset[q]) begin
          fptr[q] <= '0;
          sq_head[q] <= '0;
          pf_wr[q] <= '0;
          pf_rd[q] <= '0;
        end else begin
          if (q_sent[q]) fptr[q] <= f_fptr_nx;
          if (q_got[q]) begin
            sq_head[q] <= ent_meta.sq_head;
            pf_wr[q]   <= pf_wr[q] + PF_PTR_W'(1);
          end
          if (q_popped[q]) pf_rd[q] <= pf_rd[q] + PF_PTR_W'(1);
          else if (q_unpop[q]) pf_rd[q] <= pf_rd[q] - PF_PTR_W'(1);
        end
      end
    end
  end

  // Entries held move by arrivals and pops; entries being fetched by reservations (a whole
  // command when it is taken) and arrivals.
  always_ff @(posedge clk) begin
    if (rst) begin
      pf_count <= '0;
      pf_inflight <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        pf_count[q] <= pf_count[q] + PF_CNT_W'(q_got[q]) + PF_CNT_W'(q_unpop[q]) -
            PF_CNT_W'(q_popped[q]);
        pf_inflight[q] <= pf_inflight[q] + (q_sent[q] ? f_n : '0) - PF_CNT_W'(q_got[q]);
      end
    end
  end

  assign fetch_busy = (fs != FS_IDLE) || fq_rd_valid;
endmodule
