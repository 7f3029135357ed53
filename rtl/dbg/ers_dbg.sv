// ers_dbg: debug and performance monitor. Answers the monitor range and the debug window
// (ers_dbg_regs); registers the observed events (ers_dbg_tap) and counts them with an atomic
// snapshot-and-clear (ers_dbg_cnt, ers_dbg_occ); records per-job events in the trace buffer
// (ers_dbg_trace); injects errors into the decode stream between the packer and the decode fork
// (ers_dbg_inj); halts the release of a failing codeword and holds its decoder state
// (ers_dbg_halt). Keeps the queue and tag of each job slot from the dispatch events.
// A decision is discarded when its context carries discard or its job slot has failed
// (jobstat) in its handshake cycle: it counts in CW_DISCARDED only, is traced with reason
// UNC_DISCARDED, and never halts or triggers the trace; an encoder codeword likewise at its
// last beat (CW_ENCODED or CW_DISCARDED). Decisions and errata rows are those into the codeword
// buffer, the Chien search's and the rebuild unit's merged (dec.rbd marks the latter).
// No back-pressure starts here except at the release gate, which holds only while a halt is
// armed or in effect; the injection stage is a register stage (skid buffer) whose pk_dec.ready
// is a register, low only while its skid entry holds a beat that dec_out's back-pressure left.
// Latency: injection stage one cycle, release gate none; events counted one cycle after the
// handshake. Handshakes: valid/ready on pk_dec/dec_out and rel_in/rel_out; the rest observed.
module ers_dbg
  import ers_pkg::*;
  import ers_reg_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_QUEUES = 8,
    parameter int N_SLOTS = 4,
    parameter int N_PROFILES = 8,
    parameter int TRACE_DEPTH = 1024
) (
    input  logic              clk,
    input  logic              rst,
    output ers_pkg::par_inj_t par_inj,     // parity injection to every RAM
           ers_perr_if.src    perr_trace,  // 0 trace RAM
           ers_perr_if.mon    perr,        // every RAM (ers_pkg::par_ram_e): counters
    // register bus (monitor range and debug window)
           ers_regbus_if.unit bus,
    // decode stream: packer to injection stage to decode fork
           ers_sym_if.dst     pk_dec,
           ers_sym_if.src     dec_out,
    // release gate: codeword buffer output to the output merge
           ers_sym_if.dst     rel_in,
           ers_sym_if.src     rel_out,
    // observed unit boundaries
           ers_sym_if.mon     pk_enc,
           ers_sym_if.mon     enc_out,
           ers_synd_if.mon    syn,
           ers_kes_if.mon     era,
           ers_loc_if.mon     kes,
           ers_errata_if.mon  errata,
           ers_dec_if.mon     dec,
           ers_rdcmd_if.mon   rdcmd,
           ers_rddone_if.dst  rddone,
           ers_wrdone_if.dst  wrdone,
           ers_qmmon_if.mon   qm,
           ers_jobstat_if.mon jobstat,
           ers_prof_if.user   prof,
    // AXI4 manager handshakes
    input  logic              axi_rvalid,
    input  logic              axi_rready,
    input  logic              axi_rerr,    // RRESP[1]
    input  logic              axi_wvalid,
    input  logic              axi_wready,
    input  logic              axi_bvalid,
    input  logic              axi_bready,
    input  logic              axi_berr,    // BRESP[1]
    // status and events to the register block
    output logic              halted,
    output logic              halt_event,
    output logic              trace_drop
);
  localparam int NS = 2 * T_MAX;
  localparam int TA_W = $clog2(TRACE_DEPTH);
  localparam int N_LOW = 31;  // counters 1..31 (index 0 is the cycle count)
  localparam int N_HIST = T_MAX + 2;  // bins 0..T_MAX and uncorrectable
  localparam int N_B32 = N_LOW + N_HIST;  // increment vector, in counter-index order
  localparam int B_HIST = N_LOW;  // histogram bins in the increment vector
  // The 32-bit counters are built in two banks: one-event increments (histogram bins after the
  // listed counters) and multi-event increments; unlisted indices have no counter.
  localparam int N_EV1 = 22;
  localparam int EV1_IDX[N_EV1] = '{
      CNT_CW_DECODED,
      CNT_CW_ENCODED,
      CNT_UNC_ERASURE_OVF,
      CNT_UNC_DEGREE_FAIL,
      CNT_UNC_ROOT_COUNT,
      CNT_CW_INJECTED,
      CNT_RD_BEATS,
      CNT_WR_BEATS,
      CNT_RD_ERR,
      CNT_WR_ERR,
      CNT_STALL_PACK,
      CNT_STALL_SYN,
      CNT_STALL_ERA,
      CNT_STALL_KES,
      CNT_STALL_CSEE,
      CNT_STALL_CBUF,
      CNT_STALL_WRITE,
      CNT_STALL_ENC,
      CNT_HALT_CYCLES,
      CNT_CW_REBUILT,
      CNT_CW_FALLBACK,
      CNT_CW_UNCHECKED
  };
  localparam int N_ONE = N_EV1 + N_HIST;  // one-event bank
  localparam int N_MULTI = 4;  // multi-event bank
  localparam int MULTI_IDX[N_MULTI] = '{
      CNT_CW_DISCARDED,
      CNT_SYM_CORRECTED,
      CNT_ERASURES,
      CNT_TRACE_DROPS
  };
  localparam logic [8:0] CNT_ADDR_BASE = 9'h080;  // address bits 11:3 of counter 0

  if (P < 1 || T_MAX < 1 || T_MAX > 16 || N_QUEUES < 1 || N_QUEUES > 8) begin : g_bad_param0
    $fatal(1, "ers_dbg: P, T_MAX (1..16) or N_QUEUES (1..8) out of range");
  end
  if (CNT_PAR + N_PAR_RAMS > N_CNT_SLOTS || CNT_OCC + CNT_OCC_STRIDE * N_QUEUES > CNT_PAR)
  begin : g_bad_param2
    $fatal(1, "ers_dbg: the counter indices overlap or pass N_CNT_SLOTS");
  end
  if (TRACE_DEPTH < 2 || TRACE_DEPTH > 1024 || (TRACE_DEPTH & (TRACE_DEPTH - 1)) != 0)
  begin : g_bad_param1
    $fatal(1, "ers_dbg: TRACE_DEPTH must be a power of two, 2..1024");
  end

  // ---------------------------------------------------------------- register block
  logic                                         snap;
  logic        [N_CNT_SLOTS-1:0][DBG_SUM_W-1:0] cnt_snap;
  logic        [N_CNT_SLOTS-1:0]                cnt_sel;  // counter at the bus address
  logic        [           31:0]                cnt_rdata;
  logic                                         trc_enable;
  logic                                         trc_stop_full;
  logic                                         trc_trig_unc;
  logic        [            7:0]                trc_mask;
  logic        [           15:0]                trc_post;
  logic                                         trc_clear;
  logic        [       TA_W-1:0]                trc_wr_ptr;
  logic                                         trc_wrapped;
  logic                                         trc_stopped;
  logic                                         trc_triggered;
  logic        [            3:0]                trc_drop_n;
  logic        [   DBG_TS_W-1:0]                timestamp;
  logic                                         trc_rd_req;
  logic        [       TA_W-1:0]                trc_rd_idx;
  logic                                         trc_rd_ack;
  logic        [  DBG_TRC_W-1:0]                trc_rd_data;
  logic                                         inj_arm;
  logic                                         inj_every;
  logic                                         inj_by_tag;
  logic                                         inj_by_index;
  logic                                         inj_erase;
  logic        [      TAG_W-1:0]                inj_tag;
  logic        [   CW_IDX_W-1:0]                inj_index;
  logic        [     BEAT_W-1:0]                inj_beat;
  logic        [          P-1:0]                inj_lanes;
  logic        [      SYM_W-1:0]                inj_sym;
  logic                                         inj_fired;
  logic                                         inj_done;
  logic                                         halt_arm;
  logic                                         halt_any;
  logic                                         halt_resume;
  logic                                         halt_trigger;
  logic                                         snap_valid;
  logic                                         snap_match;
  logic        [         NS-1:0][    SYM_W-1:0] s_synd;
  logic        [         NS-1:0][    SYM_W-1:0] s_tsyn;
  logic        [           NS:0][    SYM_W-1:0] s_gamma;
  logic        [        T_MAX:0][    SYM_W-1:0] s_sigma;
  logic        [         NS-1:0][    SYM_W-1:0] s_omega;
  logic        [      JOB_W-1:0]                s_slot;
  logic        [   CW_IDX_W-1:0]                s_cw_idx;
  logic        [     PROF_W-1:0]                s_prof;
  logic                                         s_ok;
  unc_reason_e                                  s_reason;
  logic        [      CNT_W-1:0]                s_nerr;
  logic        [      CNT_W-1:0]                s_nera;
  logic        [      CNT_W-1:0]                s_sig_deg;
  logic                                         s_fail;
  logic                                         s_overflow;
  logic        [      CNT_W-1:0]                s_era_n;
  logic                                         s_era_ovf;
  logic        [    QUEUE_W-1:0]                s_queue;
  logic        [      TAG_W-1:0]                s_tag;
  logic        [           31:0]                s_ctx_word;
  logic        [           31:0]                s_tag_word;
  logic        [           31:0]                s_dec_word;
  logic        [           31:0]                s_era_word;
  logic                                         pc_hit;
  logic        [           31:0]                pc_rdata;

  // ---------------------------------------------------------------- tapped events
  logic        [            7:0]                stall;
  logic                                         dec_v;
  logic                                         dec_ok;
  unc_reason_e                                  dec_reason;
  logic        [      CNT_W-1:0]                dec_nerr;
  logic        [      CNT_W-1:0]                dec_nera;
  logic                                         dec_rbd;  // decided by the rebuild unit
  logic                                         dec_unchecked;
  cw_ctx_t                                      dec_ctx;  // discard: discarded decision
  logic                                         enc_done;
  logic                                         enc_disc;
  logic                                         rd_beat;
  logic                                         rd_err;
  logic                                         wr_beat;
  logic                                         wr_err;
  logic                                         first_rd_v;
  logic        [      JOB_W-1:0]                first_rd_slot;
  logic                                         rderr_v;
  logic        [      JOB_W-1:0]                rderr_slot;
  logic        [            2:0]                rderr_stream;
  logic        [            1:0]                rderr_resp;
  logic                                         wrerr_v;
  logic        [      JOB_W-1:0]                wrerr_slot;
  logic        [            2:0]                wrerr_chan;
  logic        [            1:0]                wrerr_resp;
  logic                                         alloc_v;
  logic        [      JOB_W-1:0]                alloc_slot;
  logic        [    QUEUE_W-1:0]                alloc_queue;
  logic                                         info_v;
  logic        [      JOB_W-1:0]                info_slot;
  logic        [      TAG_W-1:0]                info_tag;
  logic        [   CW_IDX_W-1:0]                info_count;
  logic                                         info_encode;
  logic        [     PROF_W-1:0]                info_prof;
  logic        [            7:0]                info_status;
  logic                                         cpl_v;
  logic        [      JOB_W-1:0]                cpl_slot;
  logic        [      TAG_W-1:0]                cpl_tag;
  logic        [            7:0]                cpl_status;
  logic        [    QUEUE_W-1:0]                cpl_queue;
  logic        [           15:0]                cpl_ncw;
  logic        [           31:0]                cpl_nsym;
  logic        [   N_QUEUES-1:0]                abort_v;
  logic        [   N_QUEUES-1:0]                accept_v;
  logic        [   N_QUEUES-1:0][         15:0] accept_head;

  // ---------------------------------------------------------------- job slot tables
  logic        [     N_JOBS-1:0][  QUEUE_W-1:0] slot_queue;
  logic        [     N_JOBS-1:0][    TAG_W-1:0] slot_tag;
  logic        [     N_JOBS-1:0]                slot_tag_match;

  ers_dbg_regs #(
      .P          (P),
      .T_MAX      (T_MAX),
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_regs (
      .clk          (clk),
      .rst          (rst),
      .bus          (bus),
      .snap         (snap),
      .cnt_rdata    (cnt_rdata),
      .trc_enable   (trc_enable),
      .trc_stop_full(trc_stop_full),
      .trc_trig_unc (trc_trig_unc),
      .trc_mask     (trc_mask),
      .trc_post     (trc_post),
      .trc_clear    (trc_clear),
      .trc_wr_ptr   (trc_wr_ptr),
      .trc_wrapped  (trc_wrapped),
      .trc_stopped  (trc_stopped),
      .trc_triggered(trc_triggered),
      .trc_drop_n   (trc_drop_n),
      .timestamp    (timestamp),
      .trc_rd_req   (trc_rd_req),
      .trc_rd_idx   (trc_rd_idx),
      .trc_rd_ack   (trc_rd_ack),
      .trc_rd_data  (trc_rd_data),
      .inj_arm      (inj_arm),
      .inj_every    (inj_every),
      .inj_by_tag   (inj_by_tag),
      .inj_by_index (inj_by_index),
      .inj_erase    (inj_erase),
      .inj_tag      (inj_tag),
      .inj_index    (inj_index),
      .inj_beat     (inj_beat),
      .inj_lanes    (inj_lanes),
      .inj_sym      (inj_sym),
      .inj_fired    (inj_fired),
      .par_inj      (par_inj),
      .halt_arm     (halt_arm),
      .halt_any     (halt_any),
      .halt_resume  (halt_resume),
      .halt_trigger (halt_trigger),
      .halted       (halted),
      .snap_valid   (snap_valid),
      .snap_match   (snap_match),
      .s_synd       (s_synd),
      .s_tsyn       (s_tsyn),
      .s_gamma      (s_gamma),
      .s_sigma      (s_sigma),
      .s_omega      (s_omega),
      .s_ctx_word   (s_ctx_word),
      .s_tag_word   (s_tag_word),
      .s_dec_word   (s_dec_word),
      .s_era_word   (s_era_word),
      .pc_hit       (pc_hit),
      .pc_rdata     (pc_rdata)
  );

  // ---------------------------------------------------------------- profile constants
  ers_dbg_pconst #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_pconst (
      .clk  (clk),
      .prof (prof),
      .addr (bus.addr[15:2]),
      .en   (bus.req),
      .hit  (pc_hit),
      .rdata(pc_rdata)
  );

  // ---------------------------------------------------------------- taps
  ers_dbg_tap #(
      .N_QUEUES(N_QUEUES)
  ) u_tap (
      .clk          (clk),
      .rst          (rst),
      .pk_dec_stall (pk_dec.valid && !pk_dec.ready),
      .pk_enc       (pk_enc),
      .enc_out      (enc_out),
      .syn          (syn),
      .era          (era),
      .kes          (kes),
      .errata       (errata),
      .dec          (dec),
      .cbuf_stall   (rel_in.valid && !rel_in.ready),
      .rdcmd        (rdcmd),
      .rddone       (rddone),
      .wrdone       (wrdone),
      .qm           (qm),
      .jobstat      (jobstat),
      .axi_rvalid   (axi_rvalid),
      .axi_rready   (axi_rready),
      .axi_rerr     (axi_rerr),
      .axi_wvalid   (axi_wvalid),
      .axi_wready   (axi_wready),
      .axi_bvalid   (axi_bvalid),
      .axi_bready   (axi_bready),
      .axi_berr     (axi_berr),
      .stall        (stall),
      .dec_v        (dec_v),
      .dec_ok       (dec_ok),
      .dec_reason   (dec_reason),
      .dec_nerr     (dec_nerr),
      .dec_nera     (dec_nera),
      .dec_rbd      (dec_rbd),
      .dec_unchecked(dec_unchecked),
      .dec_ctx      (dec_ctx),
      .enc_done     (enc_done),
      .enc_disc     (enc_disc),
      .rd_beat      (rd_beat),
      .rd_err       (rd_err),
      .wr_beat      (wr_beat),
      .wr_err       (wr_err),
      .first_rd_v   (first_rd_v),
      .first_rd_slot(first_rd_slot),
      .rderr_v      (rderr_v),
      .rderr_slot   (rderr_slot),
      .rderr_stream (rderr_stream),
      .rderr_resp   (rderr_resp),
      .wrerr_v      (wrerr_v),
      .wrerr_slot   (wrerr_slot),
      .wrerr_chan   (wrerr_chan),
      .wrerr_resp   (wrerr_resp),
      .alloc_v      (alloc_v),
      .alloc_slot   (alloc_slot),
      .alloc_queue  (alloc_queue),
      .info_v       (info_v),
      .info_slot    (info_slot),
      .info_tag     (info_tag),
      .info_count   (info_count),
      .info_encode  (info_encode),
      .info_prof    (info_prof),
      .info_status  (info_status),
      .cpl_v        (cpl_v),
      .cpl_slot     (cpl_slot),
      .cpl_tag      (cpl_tag),
      .cpl_status   (cpl_status),
      .cpl_queue    (cpl_queue),
      .cpl_ncw      (cpl_ncw),
      .cpl_nsym     (cpl_nsym),
      .abort_v      (abort_v),
      .accept_v     (accept_v),
      .accept_head  (accept_head)
  );

  // Queue (at the slot's allocation) and tag (at its checks) of the job in each slot.
  always_ff @(posedge clk) begin
    for (int s = 0; s < N_JOBS; s++) begin
      if (alloc_v && alloc_slot == JOB_W'(s)) slot_queue[s] <= alloc_queue;
      if (info_v && info_slot == JOB_W'(s)) slot_tag[s] <= info_tag;
      slot_tag_match[s] <= (slot_tag[s] == inj_tag);
    end
  end

  // ---------------------------------------------------------------- counters
  logic [N_B32-1:0][CNT_W-1:0] inc32;  // every index; those without a counter stay zero
  logic unused_inc32;  // the unlisted indices and the one-event increments' upper bits
  logic [N_ONE-1:0][0:0] inc_one;
  logic [N_ONE-1:0][DBG_CNT_W-1:0] snap_one;
  logic [N_MULTI-1:0][CNT_W-1:0] inc_multi;
  logic [N_MULTI-1:0][DBG_CNT_W-1:0] snap_multi;
  logic [31:0][N_CNT_SLOTS-1:0] rd_lo_bits;  // bit b of each selected snapshot, low word
  logic [DBG_SUM_W-33:0][N_CNT_SLOTS-1:0] rd_hi_bits;  // bits 47:32
  logic [31:0] rd_lo;
  logic [DBG_SUM_W-33:0] rd_hi;
  logic [0:0][DBG_SUM_W-1:0] snap_cycles;
  logic [N_QUEUES-1:0][DBG_SUM_W-1:0] sq_sum;
  logic [N_QUEUES-1:0][DBG_MAX_W-1:0] sq_max;
  logic [N_QUEUES-1:0][DBG_SUM_W-1:0] cq_sum;
  logic [N_QUEUES-1:0][DBG_MAX_W-1:0] cq_max;
  logic [N_PAR_RAMS-1:0] perr_v;  // parity error reports, registered like the taps
  logic [N_PAR_RAMS-1:0][DBG_CNT_W-1:0] snap_par;
  logic cw_v;  // decision of a codeword not discarded
  logic cw_ok;
  logic cw_unc;
  logic unused_last_cw;  // the decision's last-codeword flag: no counter or trace field

  assign unused_last_cw = dec_ctx.last_cw;
  assign cw_v = dec_v && !dec_ctx.discard;
  assign cw_ok = cw_v && dec_ok;
  assign cw_unc = cw_v && !dec_ok;

  // Bank index = counter index - 1 for counters 1..31; histogram bins after them.
  always_comb begin
    inc32 = '0;
    inc32[CNT_CW_DECODED-1] = CNT_W'(cw_v);
    inc32[CNT_CW_ENCODED-1] = CNT_W'(enc_done);
    inc32[CNT_CW_DISCARDED-1] = CNT_W'(dec_v && dec_ctx.discard) + CNT_W'(enc_disc);
    inc32[CNT_SYM_CORRECTED-1] = cw_ok ? dec_nerr : '0;
    inc32[CNT_ERASURES-1] = cw_ok ? dec_nera : '0;
    inc32[CNT_UNC_ERASURE_OVF-1] = CNT_W'(cw_unc && dec_reason == UNC_ERASURE_OVF);
    inc32[CNT_UNC_DEGREE_FAIL-1] = CNT_W'(cw_unc && dec_reason == UNC_DEGREE_FAIL);
    inc32[CNT_UNC_ROOT_COUNT-1] = CNT_W'(cw_unc && dec_reason == UNC_ROOT_COUNT);
    inc32[CNT_CW_INJECTED-1] = CNT_W'(inj_done);
    inc32[CNT_RD_BEATS-1] = CNT_W'(rd_beat);
    inc32[CNT_WR_BEATS-1] = CNT_W'(wr_beat);
    inc32[CNT_RD_ERR-1] = CNT_W'(rd_err);
    inc32[CNT_WR_ERR-1] = CNT_W'(wr_err);
    inc32[CNT_TRACE_DROPS-1] = CNT_W'(trc_drop_n);
    for (int i = 0; i < 8; i++) begin
      inc32[CNT_STALL_PACK-1+i] = CNT_W'(stall[i]);
    end
    inc32[CNT_HALT_CYCLES-1]  = CNT_W'(halted);
    inc32[CNT_CW_REBUILT-1]   = CNT_W'(cw_v && dec_rbd);
    inc32[CNT_CW_FALLBACK-1]  = CNT_W'(cw_v && dec_ctx.rebuild && !dec_rbd);
    inc32[CNT_CW_UNCHECKED-1] = CNT_W'(cw_v && dec_unchecked);
    for (int b = 0; b <= T_MAX; b++) begin
      inc32[B_HIST+b] = CNT_W'(cw_ok && dec_nerr == CNT_W'(b));
    end
    inc32[B_HIST+T_MAX+1] = CNT_W'(cw_unc);
  end

  always_comb begin
    for (int i = 0; i < N_EV1; i++) begin
      inc_one[i] = inc32[EV1_IDX[i]-1][0];
    end
    for (int b = 0; b < N_HIST; b++) begin
      inc_one[N_EV1+b] = inc32[B_HIST+b][0];
    end
    for (int i = 0; i < N_MULTI; i++) begin
      inc_multi[i] = inc32[MULTI_IDX[i]-1];
    end
  end

  assign unused_inc32 = ^inc32;

  ers_dbg_cnt #(
      .N    (N_ONE),
      .LO_W (DBG_CNT_W / 2),
      .HI_W (DBG_CNT_W / 2),
      .INC_W(1)
  ) u_cnt_one (
      .clk     (clk),
      .rst     (rst),
      .inc     (inc_one),
      .snap    (snap),
      .snap_val(snap_one)
  );

  ers_dbg_cnt #(
      .N    (N_MULTI),
      .LO_W (DBG_CNT_W / 2),
      .HI_W (DBG_CNT_W / 2),
      .INC_W(CNT_W)
  ) u_cnt_multi (
      .clk     (clk),
      .rst     (rst),
      .inc     (inc_multi),
      .snap    (snap),
      .snap_val(snap_multi)
  );

  // Parity error counters PAR_ERR[r]: one report of RAM r is one increment.
  always_ff @(posedge clk) begin
    if (rst) begin
      perr_v <= '0;
    end else begin
      perr_v <= perr.valid;
    end
  end

  ers_dbg_cnt #(
      .N    (N_PAR_RAMS),
      .LO_W (DBG_CNT_W / 2),
      .HI_W (DBG_CNT_W / 2),
      .INC_W(1)
  ) u_cnt_par (
      .clk     (clk),
      .rst     (rst),
      .inc     (perr_v),
      .snap    (snap),
      .snap_val(snap_par)
  );

  ers_dbg_cnt #(
      .N    (1),
      .LO_W (DBG_SUM_W / 2),
      .HI_W (DBG_SUM_W / 2),
      .INC_W(1)
  ) u_cycles (
      .clk     (clk),
      .rst     (rst),
      .inc     (1'b1),
      .snap    (snap),
      .snap_val(snap_cycles)
  );

  ers_dbg_occ #(
      .N_QUEUES(N_QUEUES)
  ) u_occ (
      .clk   (clk),
      .rst   (rst),
      .qm    (qm),
      .snap  (snap),
      .sq_sum(sq_sum),
      .sq_max(sq_max),
      .cq_sum(cq_sum),
      .cq_max(cq_max)
  );

  // Snapshot registers in the order of the counter indices; unused indices read zero.
  always_comb begin
    cnt_snap = '0;
    cnt_snap[CNT_CYCLES] = snap_cycles[0];
    for (int i = 0; i < N_EV1; i++) begin
      cnt_snap[EV1_IDX[i]] = DBG_SUM_W'(snap_one[i]);
    end
    for (int b = 0; b < N_HIST; b++) begin
      cnt_snap[CNT_HIST+b] = DBG_SUM_W'(snap_one[N_EV1+b]);
    end
    for (int i = 0; i < N_MULTI; i++) begin
      cnt_snap[MULTI_IDX[i]] = DBG_SUM_W'(snap_multi[i]);
    end
    for (int q = 0; q < N_QUEUES; q++) begin
      cnt_snap[CNT_OCC+CNT_OCC_STRIDE*q]   = sq_sum[q];
      cnt_snap[CNT_OCC+CNT_OCC_STRIDE*q+1] = DBG_SUM_W'(sq_max[q]);
      cnt_snap[CNT_OCC+CNT_OCC_STRIDE*q+2] = cq_sum[q];
      cnt_snap[CNT_OCC+CNT_OCC_STRIDE*q+3] = DBG_SUM_W'(cq_max[q]);
    end
    for (int r = 0; r < N_PAR_RAMS; r++) begin
      cnt_snap[CNT_PAR+r] = DBG_SUM_W'(snap_par[r]);
    end
  end

  // Window read of the snapshots: the word at the bus address (counter i at address bits 11:3 =
  // 0x80 + i, bit 2 the upper word), an AND-OR select over the counters that exist (the zero
  // indices drop out); the register answer registers it in the request's first cycle.
  always_comb begin
    for (int i = 0; i < N_CNT_SLOTS; i++) begin
      cnt_sel[i] = bus.addr[11:3] == CNT_ADDR_BASE + 9'(i);
    end
  end

  always_comb begin
    for (int b = 0; b < 32; b++) begin
      for (int i = 0; i < N_CNT_SLOTS; i++) begin
        rd_lo_bits[b][i] = cnt_sel[i] && cnt_snap[i][b];
      end
    end
    for (int b = 0; b < DBG_SUM_W - 32; b++) begin
      for (int i = 0; i < N_CNT_SLOTS; i++) begin
        rd_hi_bits[b][i] = cnt_sel[i] && cnt_snap[i][32+b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 32; b++) begin
      rd_lo[b] = |rd_lo_bits[b];
    end
    for (int b = 0; b < DBG_SUM_W - 32; b++) begin
      rd_hi[b] = |rd_hi_bits[b];
    end
  end

  assign cnt_rdata = bus.addr[2] ? 32'(rd_hi) : rd_lo;

  // ---------------------------------------------------------------- trace
  ers_dbg_trace #(
      .N_QUEUES   (N_QUEUES),
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_trace (
      .clk          (clk),
      .rst          (rst),
      .par_inj      (par_inj),
      .enable       (trc_enable),
      .stop_full    (trc_stop_full),
      .trig_unc     (trc_trig_unc),
      .event_mask   (trc_mask),
      .post         (trc_post),
      .clear        (trc_clear),
      .wr_ptr       (trc_wr_ptr),
      .wrapped      (trc_wrapped),
      .stopped      (trc_stopped),
      .triggered    (trc_triggered),
      .timestamp    (timestamp),
      .drop_n       (trc_drop_n),
      .slot_queue   (slot_queue),
      .slot_tag     (slot_tag),
      .accept_v     (accept_v),
      .accept_head  (accept_head),
      .info_v       (info_v),
      .info_slot    (info_slot),
      .info_tag     (info_tag),
      .info_count   (info_count),
      .info_encode  (info_encode),
      .info_prof    (info_prof),
      .info_status  (info_status),
      .first_rd_v   (first_rd_v),
      .first_rd_slot(first_rd_slot),
      .dec_v        (dec_v),
      .dec_ok       (dec_ok),
      .dec_reason   (dec_reason),
      .dec_nerr     (dec_nerr),
      .dec_nera     (dec_nera),
      .dec_discard  (dec_ctx.discard),
      .dec_rbd      (dec_rbd),
      .dec_rebuild  (dec_ctx.rebuild),
      .dec_unchecked(dec_unchecked),
      .dec_slot     (dec_ctx.slot),
      .dec_cw_idx   (dec_ctx.cw_idx),
      .cpl_v        (cpl_v),
      .cpl_slot     (cpl_slot),
      .cpl_tag      (cpl_tag),
      .cpl_status   (cpl_status),
      .cpl_queue    (cpl_queue),
      .cpl_ncw      (cpl_ncw),
      .cpl_nsym     (cpl_nsym),
      .rderr_v      (rderr_v),
      .rderr_slot   (rderr_slot),
      .rderr_stream (rderr_stream),
      .rderr_resp   (rderr_resp),
      .wrerr_v      (wrerr_v),
      .wrerr_slot   (wrerr_slot),
      .wrerr_chan   (wrerr_chan),
      .wrerr_resp   (wrerr_resp),
      .alloc_v      (alloc_v),
      .alloc_slot   (alloc_slot),
      .abort_v      (abort_v),
      .rd_req       (trc_rd_req),
      .rd_idx       (trc_rd_idx),
      .rd_ack       (trc_rd_ack),
      .rd_data      (trc_rd_data),
      .perr         (perr_trace)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      trace_drop <= 1'b0;
    end else begin
      trace_drop <= trc_drop_n != '0;
    end
  end

  // ---------------------------------------------------------------- error injection
  ers_dbg_inj #(
      .P         (P),
      .N_PROFILES(N_PROFILES)
  ) u_inj (
      .clk           (clk),
      .rst           (rst),
      .in            (pk_dec),
      .out           (dec_out),
      .prof          (prof),
      .arm           (inj_arm),
      .every         (inj_every),
      .by_tag        (inj_by_tag),
      .by_index      (inj_by_index),
      .erase         (inj_erase),
      .slot_tag_match(slot_tag_match),
      .inj_index     (inj_index),
      .inj_beat      (inj_beat),
      .inj_lanes     (inj_lanes),
      .inj_sym       (inj_sym),
      .fired         (inj_fired),
      .injected      (inj_done)
  );

  // ---------------------------------------------------------------- halt
  ers_dbg_halt #(
      .T_MAX  (T_MAX),
      .N_SLOTS(N_SLOTS)
  ) u_halt (
      .clk         (clk),
      .rst         (rst),
      .syn         (syn),
      .era         (era),
      .kes         (kes),
      .dec_v       (dec_v),
      .dec_ok      (dec_ok),
      .dec_reason  (dec_reason),
      .dec_nerr    (dec_nerr),
      .dec_nera    (dec_nera),
      .dec_discard (dec_ctx.discard),
      .dec_slot    (dec_ctx.slot),
      .dec_cw_idx  (dec_ctx.cw_idx),
      .dec_prof    (dec_ctx.prof),
      .dec_buf_slot(dec_ctx.buf_slot),
      .dec_rbd     (dec_rbd),
      .rel_in      (rel_in),
      .rel_out     (rel_out),
      .arm         (halt_arm),
      .any         (halt_any),
      .resume      (halt_resume),
      .trigger     (halt_trigger),
      .halted      (halted),
      .snap_valid  (snap_valid),
      .snap_match  (snap_match),
      .s_synd      (s_synd),
      .s_tsyn      (s_tsyn),
      .s_gamma     (s_gamma),
      .s_sigma     (s_sigma),
      .s_omega     (s_omega),
      .s_slot      (s_slot),
      .s_cw_idx    (s_cw_idx),
      .s_prof      (s_prof),
      .s_ok        (s_ok),
      .s_reason    (s_reason),
      .s_nerr      (s_nerr),
      .s_nera      (s_nera),
      .s_sig_deg   (s_sig_deg),
      .s_fail      (s_fail),
      .s_overflow  (s_overflow),
      .s_era_n     (s_era_n),
      .s_era_ovf   (s_era_ovf)
  );

  assign halt_event = halt_trigger;

  // Queue and tag of the halted codeword's job, sampled with the snapshot.
  always_ff @(posedge clk) begin
    if (halt_trigger) begin
      s_queue <= slot_queue[dec_ctx.slot];
      s_tag   <= slot_tag[dec_ctx.slot];
    end
  end

  // The snapshot reads zero until the first halt.
  assign s_ctx_word = !snap_valid ? '0 : {5'd0, s_queue, 1'b0, s_prof, 2'd0, s_slot, s_cw_idx};
  assign s_tag_word = !snap_valid ? '0 : {16'd0, s_tag};
  assign s_dec_word = !snap_valid ? '0 : {
    2'd0, s_sig_deg, 2'd0, s_nera, 2'd0, s_nerr, 2'd0, s_overflow, s_fail, s_reason, s_ok
  };
  assign s_era_word = !snap_valid ? '0 : {23'd0, s_era_ovf, 2'd0, s_era_n};

  // ---------------------------------------------------------------- parity error reports
  // The trace RAM reports through the trace block (perr_trace); every RAM's reports are counted.
  logic unused_perr;  // the monitor counts the reports; address and job are not its
  assign unused_perr = ^{perr.addr, perr.job, perr.slot};
endmodule
