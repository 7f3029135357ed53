// ers_dbg_chk: checker bound into ers_dbg (debug and performance monitor).
// The monitor never stalls the datapath unless a halt is armed or in effect: the release gate
// then passes valid and ready unchanged. While halted, the halted codeword's first beat does not
// leave. The release gate keeps the decision and release counts within the codewords that the
// codeword buffer can hold. The injection stage changes nothing while injection is not armed
// and no codeword is selected; at its ports, every beat it takes leaves once, in order, after
// one cycle or more, with at most two inside, and unchanged except in the lanes, by the mask and
// with the erasure flags that its injection controls allow for that beat. The trace writes one
// holding register per cycle (one-hot) and never while stopped or disabled; its window read
// never collides with a write. Discarded codewords (context discard, or job slot failed in the
// decision handshake cycle or at the encoder's last beat): such a decision counts in
// CW_DISCARDED and in no other decision counter, never halts, and is traced as uncorrectable
// with reason UNC_DISCARDED and no counts;
// an encoder codeword counts in exactly one of CW_ENCODED and CW_DISCARDED. A rebuilt decision
// never halts and counts in CW_REBUILT. Parity: the
// injection broadcast loads exactly in the cycle after a PAR_INJ write with ARM, with the fields
// written; the trace reports only with a window read's answer that carries the PERR flag; each
// PAR_ERR counter increments once per report of its RAM.
module ers_dbg_chk
  import ers_pkg::*;
  import ers_reg_pkg::*;
#(
    parameter int N_SLOTS = 4,
    parameter int T_MAX = 16,
    parameter int N_INC = 49,  // increments of the 32-bit counter bank
    parameter int P = 16,
    parameter int N_PROFILES = 8,
    localparam int EV_W = 96,  // words 1..3 of a trace entry
    localparam int DEC_UNC_BIT = 64,  // decision entry: word 3 bit 0 uncorrectable
    localparam int DEC_NERR_LSB = 48  // word 2 bits 23:16 n_err, 31:24 n_era
) (
    input logic clk,
    input logic rst,
    // decision and encoder-output handshakes, job slot state
    input logic dec_valid,
    input logic dec_ready,
    input logic dec_ctx_discard,
    input logic [JOB_W-1:0] dec_ctx_slot,
    input logic dec_rbd,
    input logic dec_ctx_rebuild,
    input logic enc_valid,
    input logic enc_ready,
    input logic enc_eof,
    input logic enc_ctx_discard,
    input logic [JOB_W-1:0] enc_ctx_slot,
    input logic [N_JOBS-1:0] jobstat_failed,
    // tapped events and what the monitor does with them
    input logic tap_dec_v,
    input logic tap_dec_discard,
    input logic tap_dec_rbd,
    input logic tap_enc_done,
    input logic tap_enc_disc,
    input logic [N_INC-1:0][CNT_W-1:0] cnt_inc,
    input logic halt_trigger,
    input logic trc_dec_v,
    input logic [EV_W-1:0] trc_dec_data,
    // release gate
    input logic gate_arm,
    input logic halted,
    input logic rel_in_valid,
    input logic rel_in_ready,
    input logic rel_in_sof,
    input logic [BUF_SLOT_W-1:0] rel_in_buf_slot,
    input logic rel_out_valid,
    input logic rel_out_ready,
    input logic [N_SLOTS-1:0][DBG_SEQ_W-1:0] dec_seq,  // per buffer slot
    input logic [N_SLOTS-1:0][DBG_SEQ_W-1:0] rel_seq,
    input logic [DBG_SEQ_W-1:0] halt_seq,
    input logic [BUF_SLOT_W-1:0] halt_buf,
    // injection stage
    input logic inj_arm,  // the stage's armed shadow, which its selection uses
    input logic inj_sel,
    input logic inj_fired,
    input logic inj_changed,
    // injection stage ports: decode stream in (packer) and out (fork), profile table
    input logic inj_in_valid,
    input logic inj_in_ready,
    input logic [P-1:0][SYM_W-1:0] inj_in_sym,
    input logic [P-1:0] inj_in_era,
    input logic [P-1:0] inj_in_lvld,
    input logic inj_in_sof,
    input logic inj_in_eof,
    input cw_ctx_t inj_in_ctx,
    input logic inj_out_valid,
    input logic inj_out_ready,
    input logic [P-1:0][SYM_W-1:0] inj_out_sym,
    input logic [P-1:0] inj_out_era,
    input logic [P-1:0] inj_out_lvld,
    input logic inj_out_sof,
    input logic inj_out_eof,
    input cw_ctx_t inj_out_ctx,
    input prof_cfg_t [N_PROFILES-1:0] prof_cfg,
    // the stage's shadows of INJ_BEAT, INJ_LANES, INJ_SYM and INJ_CTRL.ERASE (software state)
    input logic [BEAT_W-1:0] inj_beat_s,
    input logic [P-1:0] inj_lanes_s,
    input logic [SYM_W-1:0] inj_sym_s,
    input logic inj_erase_s,
    // trace
    input logic [7:0] trc_wr_sel,
    input logic trc_enable,
    input logic trc_stopped,
    input logic trc_rd_go,
    // parity: PAR_INJ writes, the broadcast, the trace RAM's reports, the counters' input
    input logic pinj_wr_arm,  // write of PAR_INJ with ARM = 1
    input logic [31:0] pinj_wval,  // its value
    input par_inj_t par_inj,
    input logic trc_rd_ack,
    input logic trc_rd_perr,  // word 1 bit 15 of the answered entry
    input logic perr_trace_v,
    input logic [N_PAR_RAMS-1:0] perr_v,  // every RAM's reports
    input logic [N_PAR_RAMS-1:0] par_cnt_inc  // the PAR_ERR counters' increments
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;
  // Decisions seen and first beats released, over all buffer slots, counted here from the
  // handshakes; and the gate's counts of the slot whose first beat is presented.
  logic [DBG_SEQ_W-1:0] all_dec;
  logic [DBG_SEQ_W-1:0] all_rel;
  logic [DBG_SEQ_W-1:0] seq_diff;
  logic [DBG_SEQ_W-1:0] rel_slot_seq;

  always_ff @(posedge clk) begin
    if (rst) begin
      all_dec <= '0;
      all_rel <= '0;
    end else begin
      if (tap_dec_v) all_dec <= all_dec + DBG_SEQ_W'(1);
      if (rel_in_valid && rel_in_ready && rel_in_sof) all_rel <= all_rel + DBG_SEQ_W'(1);
    end
  end

  assign seq_diff = all_dec - all_rel;

  always_comb begin
    rel_slot_seq = '0;
    for (int b = 0; b < N_SLOTS; b++) begin
      if (rel_in_buf_slot == BUF_SLOT_W'(b)) rel_slot_seq = rel_seq[b];
    end
  end

  // ---------------------------------------------------------------- discarded codewords
  logic dec_fire;
  logic dec_disc_now;  // the decision in its handshake cycle is discarded
  logic enc_last;
  logic enc_disc_now;
  logic disc_counted;  // a decision counter other than CW_DISCARDED moves

  assign dec_fire = dec_valid && dec_ready;
  assign dec_disc_now = dec_ctx_discard || jobstat_failed[dec_ctx_slot];
  assign enc_last = enc_valid && enc_ready && enc_eof;
  assign enc_disc_now = enc_ctx_discard || jobstat_failed[enc_ctx_slot];

  // Bank index = counter index - 1 for counters 1..31, then HIST[0..T_MAX] and HIST_UNC.
  always_comb begin
    disc_counted = (cnt_inc[CNT_CW_DECODED-1] != '0) || (cnt_inc[CNT_SYM_CORRECTED-1] != '0) ||
        (cnt_inc[CNT_ERASURES-1] != '0) || (cnt_inc[CNT_UNC_ERASURE_OVF-1] != '0) ||
        (cnt_inc[CNT_UNC_DEGREE_FAIL-1] != '0) || (cnt_inc[CNT_UNC_ROOT_COUNT-1] != '0);
    for (int b = 0; b <= T_MAX + 1; b++) begin
      if (cnt_inc[CNT_HIST-1+b] != '0) disc_counted = 1'b1;
    end
  end

  a_dec_disc_tap :
  assert property (@(posedge clk) disable iff (chk_off) dec_fire |=>
      (tap_dec_v && (tap_dec_discard == $past(
      dec_disc_now
  ))))
  else $error("ers_dbg: decision tap lost a decision or its discard verdict");

  a_dec_disc_counts :
  assert property (@(posedge clk) disable iff (chk_off) (tap_dec_v && tap_dec_discard) |->
      (!disc_counted && (cnt_inc[CNT_CW_DISCARDED-1] != '0)))
  else $error("ers_dbg: discarded decision counted as decoded or not as discarded");

  a_dec_disc_no_halt :
  assert property (@(posedge clk) disable iff (chk_off)
      (tap_dec_v && tap_dec_discard) |-> !halt_trigger)
  else $error("ers_dbg: halt triggered by a discarded decision");

  a_dec_disc_trace :
  assert property (@(posedge clk) disable iff (chk_off) (tap_dec_v && tap_dec_discard) |->
      (trc_dec_v && (trc_dec_data[DEC_UNC_BIT+:4] == {UNC_DISCARDED, 1'b1}) &&
      (trc_dec_data[DEC_NERR_LSB+:16] == '0)))
  else $error("ers_dbg: discarded decision traced without reason DISCARDED or with counts");

  a_enc_tap :
  assert property (@(posedge clk) disable iff (chk_off) enc_last |=>
      ((tap_enc_done != tap_enc_disc) && (tap_enc_disc == $past(
      enc_disc_now
  ))))
  else $error("ers_dbg: encoder codeword not counted once by its discard verdict");

  a_enc_tap_quiet :
  assert property (@(posedge clk) disable iff (chk_off) !enc_last |=>
      (!tap_enc_done && !tap_enc_disc))
  else $error("ers_dbg: encoder codeword counted without its last beat");

  a_gate_transparent :
  assert property (@(posedge clk) disable iff (chk_off) (!gate_arm && !halted) |->
      (rel_out_valid == rel_in_valid) && (rel_in_ready == rel_out_ready))
  else $error("ers_dbg: release gate stalls while no halt is armed");

  a_halted_held :
  assert property (@(posedge clk) disable iff (chk_off)
      (halted && rel_in_sof && rel_in_buf_slot == halt_buf && rel_slot_seq == halt_seq)
      |-> !rel_out_valid)
  else $error("ers_dbg: the halted codeword left while halted");

  a_seq_bounded :
  assert property (@(posedge clk) disable iff (chk_off) ($signed(
      seq_diff
  ) >= -3) && ($signed(
      seq_diff
  ) <= N_SLOTS + 3))
  else $error("ers_dbg: decision and release counts apart by %0d", $signed(seq_diff));

  for (genvar b = 0; b < N_SLOTS; b++) begin : g_slot_seq
    logic [DBG_SEQ_W-1:0] slot_diff;
    assign slot_diff = dec_seq[b] - rel_seq[b];
    a_slot_seq_bounded :
    assert property (@(posedge clk) disable iff (chk_off) ($signed(
        slot_diff
    ) >= -3) && ($signed(
        slot_diff
    ) <= N_SLOTS + 3))
    else
      $error("ers_dbg: slot %0d decision and release counts apart by %0d", b, $signed(slot_diff));
  end

  // ---------------------------------------------------------------- rebuilt decisions
  logic dec_rbd_q;
  logic dec_fallback_q;
  always_ff @(posedge clk) begin
    dec_rbd_q <= dec_rbd;
    dec_fallback_q <= dec_ctx_rebuild && !dec_rbd;
  end

  a_rbd_tap :
  assert property (@(posedge clk) disable iff (chk_off) dec_fire |=> (tap_dec_rbd == dec_rbd_q))
  else $error("ers_dbg: decision tap lost the rebuild flag");

  a_rbd_no_halt :
  assert property (@(posedge clk) disable iff (chk_off) (tap_dec_v && tap_dec_rbd) |->
      !halt_trigger)
  else $error("ers_dbg: halt triggered by a rebuilt decision");

  a_rbd_counts :
  assert property (@(posedge clk) disable iff (chk_off) tap_dec_v |->
      ((cnt_inc[CNT_CW_REBUILT-1] != '0) == (tap_dec_rbd && !tap_dec_discard)) &&
      ((cnt_inc[CNT_CW_FALLBACK-1] != '0) == (dec_fallback_q && !tap_dec_discard)))
  else $error("ers_dbg: rebuilt or fallback decision counted wrongly");

  a_rbd_quiet :
  assert property (@(posedge clk) disable iff (chk_off) !tap_dec_v |->
      ((cnt_inc[CNT_CW_REBUILT-1] == '0) && (cnt_inc[CNT_CW_FALLBACK-1] == '0) &&
      (cnt_inc[CNT_CW_UNCHECKED-1] == '0)))
  else $error("ers_dbg: rebuild counter moved without a decision");

  a_inj_quiet :
  assert property (@(posedge clk) disable iff (chk_off) (!inj_sel) |-> !inj_changed)
  else $error("ers_dbg: a beat changed by the injection stage without a selected codeword");

  a_inj_fire_armed :
  assert property (@(posedge clk) disable iff (chk_off) inj_fired |-> inj_arm)
  else $error("ers_dbg: injection fired while not armed");

  // ---------------------------------------------------------------- injection stage beats
  // Checked from the stage's ports alone. The checker records every beat taken at the input
  // (in.valid && in.ready) in a FIFO and pops it when a beat leaves at the output (out.valid &&
  // out.ready); a beat taken in a cycle leaves in a later one, so a pop in the cycle of a push
  // takes an older beat. With each beat the record keeps what its injection may do, from the
  // controls in its handshake cycle (the shadows keep the values of the cycle in which it was
  // first offered): the lanes INJ_LANES & lane_vld if its codeword was armed at its first beat
  // (armed shadow set, not discarded) and the beat is number INJ_BEAT of the codeword (counted
  // here from sof), else none; INJ_SYM in the profile's field (bits 9:8 cleared for GF(2^8));
  // ERASE. The stage's selection by tag and index is not modelled: a codeword armed but not
  // selected may leave unchanged, so an injection lost is the tests' to find.
  localparam int INJ_DEPTH = 3;  // one over the stage's two entries: a third beat is seen
  localparam int INJ_CNT_W = 2;

  typedef struct packed {
    logic [P-1:0][SYM_W-1:0] sym;
    logic [P-1:0] era;
    logic [P-1:0] lane_vld;
    logic sof;
    logic eof;
    cw_ctx_t ctx;
    logic [P-1:0] may;  // lanes the injection may change
    logic [SYM_W-1:0] mask;  // INJ_SYM in the profile's field
    logic erase;  // the injection may set erasure flags
  } inj_rec_t;

  inj_rec_t inj_rec[INJ_DEPTH];
  inj_rec_t inj_new;
  inj_rec_t inj_head;
  logic [INJ_CNT_W-1:0] inj_wp;
  logic [INJ_CNT_W-1:0] inj_rp;
  logic [INJ_CNT_W-1:0] inj_cnt;  // beats inside the stage
  logic inj_push;
  logic inj_pop;
  logic inj_in_fire;
  logic inj_out_fire;
  logic inj_armed_q;  // the codeword in progress at the input was armed at its first beat
  logic inj_armed_now;
  logic [BEAT_W-1:0] inj_bnum_q;  // beat number of the next input beat within its codeword
  logic [BEAT_W-1:0] inj_bnum_now;
  logic inj_gf10;
  logic [P-1:0] inj_sym_chg;  // lanes whose symbol left changed
  logic [P-1:0] inj_era_chg;  // lanes whose erasure flag left changed
  logic [P-1:0] inj_sym_bad;  // changed by other than the mask
  logic [P-1:0] inj_era_bad;  // flag cleared, or set without ERASE
  logic inj_frame_eq;  // lane_vld, sof, eof and ctx left as they entered

  assign inj_in_fire = inj_in_valid && inj_in_ready;
  assign inj_out_fire = inj_out_valid && inj_out_ready;
  assign inj_pop = inj_out_fire && (inj_cnt != '0);
  assign inj_push = inj_in_fire && ((inj_cnt != INJ_CNT_W'(INJ_DEPTH)) || inj_pop);

  assign inj_armed_now = inj_in_sof ? (inj_arm && !inj_in_ctx.discard) : inj_armed_q;
  assign inj_bnum_now = inj_in_sof ? '0 : inj_bnum_q;

  always_comb begin
    inj_gf10 = 1'b0;
    for (int p = 0; p < N_PROFILES; p++) begin
      if (inj_in_ctx.prof == PROF_W'(p)) inj_gf10 = prof_cfg[p].field == FIELD_GF10;
    end
  end

  always_comb begin
    inj_new.sym = inj_in_sym;
    inj_new.era = inj_in_era;
    inj_new.lane_vld = inj_in_lvld;
    inj_new.sof = inj_in_sof;
    inj_new.eof = inj_in_eof;
    inj_new.ctx = inj_in_ctx;
    inj_new.may = (inj_armed_now && (inj_bnum_now == inj_beat_s)) ?
        (inj_lanes_s & inj_in_lvld) : '0;
    inj_new.mask = inj_gf10 ? inj_sym_s : {2'b00, inj_sym_s[GF8_M-1:0]};
    inj_new.erase = inj_erase_s;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      inj_wp <= '0;
      inj_rp <= '0;
      inj_cnt <= '0;
      inj_armed_q <= 1'b0;
      inj_bnum_q <= '0;
    end else begin
      if (inj_push) begin
        inj_wp <= (inj_wp == INJ_CNT_W'(INJ_DEPTH - 1)) ? '0 : inj_wp + INJ_CNT_W'(1);
      end
      if (inj_pop) begin
        inj_rp <= (inj_rp == INJ_CNT_W'(INJ_DEPTH - 1)) ? '0 : inj_rp + INJ_CNT_W'(1);
      end
      inj_cnt <= inj_cnt + INJ_CNT_W'(inj_push) - INJ_CNT_W'(inj_pop);
      if (inj_in_fire) begin
        inj_armed_q <= inj_armed_now;
        inj_bnum_q  <= inj_bnum_now + BEAT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inj_push) inj_rec[inj_wp] <= inj_new;
  end

  assign inj_head = inj_rec[inj_rp];

  always_comb begin
    for (int l = 0; l < P; l++) begin
      inj_sym_chg[l] = inj_out_sym[l] != inj_head.sym[l];
      inj_era_chg[l] = inj_out_era[l] != inj_head.era[l];
      inj_sym_bad[l] = inj_sym_chg[l] && (inj_out_sym[l] != (inj_head.sym[l] ^ inj_head.mask));
      inj_era_bad[l] = inj_era_chg[l] && (inj_head.era[l] || !inj_head.erase);
    end
  end

  assign inj_frame_eq = (inj_out_lvld == inj_head.lane_vld) &&
      (inj_out_sof == inj_head.sof) && (inj_out_eof == inj_head.eof) &&
      (inj_out_ctx == inj_head.ctx);

  // No beat leaves that was not taken: no duplicate, none made up.
  a_inj_beat_taken :
  assert property (@(posedge clk) disable iff (chk_off) inj_out_fire |-> (inj_cnt != '0))
  else $error("ers_dbg: injection stage output beat that its input never took (duplicate)");

  // At most two beats inside the stage (its output register and skid entry).
  a_inj_occupancy :
  assert property (@(posedge clk) disable iff (chk_off) inj_cnt <= INJ_CNT_W'(2))
  else $error("ers_dbg: injection stage holds %0d beats", inj_cnt);

  // One register stage: a beat inside is offered at the output (a beat lost leaves one inside
  // with the output idle), and none is offered while the stage is empty.
  a_inj_out_valid :
  assert property (@(posedge clk) disable iff (chk_off) inj_out_valid == (inj_cnt != '0))
  else $error("ers_dbg: injection stage out.valid %0b, %0d inside", inj_out_valid, inj_cnt);

  // Full rate: the input takes a beat whenever fewer than two are inside.
  a_inj_in_ready :
  assert property (@(posedge clk) disable iff (chk_off) inj_in_ready == (inj_cnt < INJ_CNT_W'(2)))
  else $error("ers_dbg: injection stage in.ready %0b, %0d inside", inj_in_ready, inj_cnt);

  // In order, framing and context untouched: the beat leaving is the oldest taken.
  a_inj_frame :
  assert property (@(posedge clk) disable iff (chk_off) inj_pop |-> inj_frame_eq)
  else $error("ers_dbg: injection stage beat out of order or lane_vld, sof, eof, ctx changed");

  // Only the lanes the injection may change for this beat differ, symbol or erasure flag.
  a_inj_lanes :
  assert property (@(posedge clk) disable iff (chk_off) inj_pop |->
      (((inj_sym_chg | inj_era_chg) & ~inj_head.may) == '0))
  else
    $error(
        "ers_dbg: injection stage changed lanes %h, allowed %h",
        inj_sym_chg | inj_era_chg,
        inj_head.may
    );

  // A changed symbol differs by exactly the mask in the profile's field.
  a_inj_sym :
  assert property (@(posedge clk) disable iff (chk_off) inj_pop |-> (inj_sym_bad == '0))
  else
    $error(
        "ers_dbg: injection stage lanes %h changed by other than %h", inj_sym_bad, inj_head.mask
    );

  // An erasure flag changes only from 0 to 1, and only with ERASE.
  a_inj_era :
  assert property (@(posedge clk) disable iff (chk_off) inj_pop |-> (inj_era_bad == '0))
  else
    $error(
        "ers_dbg: injection stage erasure flags of lanes %h changed (erase %0b)",
        inj_era_bad,
        inj_head.erase
    );

  // A beat injected is injected in every lane it may change: each symbol XORed (when the mask
  // has a bit in the field) and each erasure flag set (with ERASE); none is half done.
  a_inj_whole :
  assert property (@(posedge clk) disable iff (chk_off)
      (inj_pop && ((inj_sym_chg | inj_era_chg) != '0)) |->
      ((inj_head.mask == '0) || (inj_sym_chg == inj_head.may)) &&
      (!inj_head.erase || ((inj_out_era & inj_head.may) == inj_head.may)))
  else
    $error(
        "ers_dbg: injection stage injected lanes %h of %h", inj_sym_chg | inj_era_chg, inj_head.may
    );

  a_trc_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(trc_wr_sel))
  else $error("ers_dbg: two trace holding registers written in one cycle");

  a_trc_no_write_stopped :
  assert property (@(posedge clk) disable iff (chk_off)
      (trc_wr_sel != '0) |-> (trc_enable && !trc_stopped))
  else $error("ers_dbg: trace write while disabled or stopped");

  a_trc_read_no_write :
  assert property (@(posedge clk) disable iff (chk_off) trc_rd_go |-> (trc_wr_sel == '0))
  else $error("ers_dbg: trace window read in a write cycle");

  // ---------------------------------------------------------------- parity
  logic pinj_wr_q;
  logic [31:0] pinj_wval_q;
  logic [N_PAR_RAMS-1:0] perr_v_q;
  always_ff @(posedge clk) begin
    pinj_wr_q   <= pinj_wr_arm;
    pinj_wval_q <= pinj_wval;
    perr_v_q    <= perr_v;
  end

  a_pinj_load :
  assert property (@(posedge clk) disable iff (chk_off) par_inj.load == pinj_wr_q)
  else $error("ers_dbg: parity injection load without a PAR_INJ write with ARM, or missing");

  a_pinj_fields :
  assert property (@(posedge clk) disable iff (chk_off) par_inj.load |->
      (par_inj.ram == par_ram_e'(pinj_wval_q[PINJ_RAM_LSB+:PAR_RAM_W])) &&
      (par_inj.count == pinj_wval_q[PINJ_COUNT_LSB+:PAR_CNT_W]) &&
      (par_inj.all == pinj_wval_q[PINJ_ALL_BIT]))
  else $error("ers_dbg: parity injection broadcast with fields other than those written");

  a_trc_perr_once :
  assert property (@(posedge clk) disable iff (chk_off)
      perr_trace_v |-> (trc_rd_ack && trc_rd_perr))
  else $error("ers_dbg: trace parity report without a window read answered with PERR");

  a_par_cnt_inc :
  assert property (@(posedge clk) disable iff (chk_off) par_cnt_inc == perr_v_q)
  else $error("ers_dbg: a PAR_ERR counter's increment differs from its RAM's reports");
endmodule
