// ers_rc_ctrl: job intake, per-job setup and framing sequencer of the packer.
// Intake: one job is taken from `job` into the setup registers when they are free and the
// order register is empty; it is announced on `order` in the same step. Six setup cycles
// derive the job's framing constants from its profile (pad z, symbols per codeword T = n-p
// or k, lane masks of a codeword's first beat, data bits per beat, byte strides); the setup
// overlaps the previous job, which the sequencer ends before starting the prepared one.
// Sequencer: walks the beats of each codeword (lane l of beat b is transmitted symbol
// b*P+l-z: pad lanes, data lanes, punctured lanes), one beat per cycle when every stream the
// job uses holds the beat's data (ring avail) and the sink is free. A stream that has ended
// (closed) without the data is a cut read: the codeword is finished with dummy beats, marked
// discard and last_cw, and the job ends. Discard is sticky per job (failed slot, an error
// response, a cut); within a codeword discard and last_cw can only rise (valid at eof).
// The next-beat quantities are kept one beat ahead (u1, u2, nb1, db1) so that every update is
// one add or compare. Job end: last codeword out and every used stream closed (the streams
// still open are drained to their last beat); the prepared job starts in the same cycle (a
// rebuild job once its list is taken; its first beat waits for the list's last plist
// transfer), and its streams may already hold its first beats (ring state NEXT). Context:
// buf_slot counts dec_out codewords modulo N_SLOTS, rebuild marks rebuild jobs.
// Latency: a beat goes out in the cycle its data is available (to the sink registers).
// Handshakes: job and order valid/ready; job.ready and order.valid from registers.
module ers_rc_ctrl #(
    parameter int P = 16,
    parameter int N_PROFILES = 8,
    parameter int N_SLOTS = 4,
    parameter int AW = 12,
    localparam int LP = $clog2(P)
) (
    input  logic                                           clk,
    input  logic                                           rst,
    // jobs in, job order out
           ers_job_if.dst                                  job,
           ers_job_if.src                                  order,
           ers_prof_if.user                                prof,
    input  logic             [ers_pkg::N_JOBS-1:0]         failed,
    // position list of a rebuild job (ers_rc_list)
    input  logic                                           lst_done,
    input  logic                                           lst_err,
    input  logic                                           lst_hold,
    // rings: index 0..2 copies 0..2, 3 bitmap
    output logic                                           ring_start,
    output logic             [                3:0]         ring_use,
    output logic             [                3:0]         ring_pre,
    output logic             [                3:0][LP-1:0] ring_off,
    output logic             [             AW-1:0]         d_pad_bits,
    output logic             [             AW-1:0]         d_db0m1,
    output logic             [             AW-1:0]         d_step,
    output logic             [             AW-1:0]         d_stride,
    output logic             [             AW-1:0]         d_stride_pad,
    output logic             [             AW-1:0]         d_stride_db0m1,
    output logic             [             AW-1:0]         b_pad_bits,
    output logic             [             AW-1:0]         b_db0m1,
    output logic             [             AW-1:0]         b_step,
    output logic             [             AW-1:0]         b_stride,
    output logic             [             AW-1:0]         b_stride_pad,
    output logic             [             AW-1:0]         b_stride_db0m1,
    output logic                                           ring_adv,
    output logic                                           ring_adv_cw,
    output logic             [             AW-1:0]         d_dbits_next,
    output logic             [             AW-1:0]         b_dbits_next,
    output logic                                           ring_drain,
    input  logic             [                3:0]         ring_avail,
    input  logic             [                3:0]         ring_closed,
    input  logic             [                3:0]         ring_err,
    // sink
    input  logic                                           single_ok,
    input  logic                                           comb_ok,
    output logic                                           emit_s,
    output logic                                           emit_v,
    output logic             [              P-1:0]         bt_pad,
    output logic             [              P-1:0]         bt_dat,
    output logic             [              P-1:0]         bt_pun,
    output logic                                           bt_dummy,
    output logic                                           bt_sof,
    output logic                                           bt_eof,
    output logic                                           bt_enc,
    output logic                                           bt_three,
    output logic                                           bt_strict,
    output logic                                           bt_bmp,
    output ers_pkg::cw_ctx_t                               bt_ctx,
    output ers_pkg::field_e                                fld
);
  import ers_pkg::*;

  localparam int UW = N_W + 2;  // signed lane counts (z + T < 2^(N_W+1))
  localparam int NSTEP = 6;
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;

  if ((1 << LP) != P || P < 2 || P > 32) begin : g_bad_param0
    $fatal(1, "ers_rc_ctrl: P must be a power of two from 2 to 32");
  end
  if (N_SLOTS < 1 || N_SLOTS > (1 << BUF_SLOT_W)) begin : g_bad_param1
    $fatal(1, "ers_rc_ctrl: N_SLOTS must be 1 to 8");
  end

  // m*x for m = 8 or 10, by shift and add.
  function automatic logic [AW-1:0] mulm(input logic [AW-1:0] x, input field_e f);
    return (x << 3) + ((f == FIELD_GF10) ? (x << 1) : '0);
  endfunction

  // Data lanes of a beat whose data ends u lanes after its lane 0: clamp(u, 0, P).
  function automatic logic [LP:0] clamp_lanes(input logic signed [UW-1:0] u);
    if (u <= 0) return '0;
    if (u >= UW'(P)) return (LP + 1)'(P);
    return u[LP:0];
  endfunction

  // ================================================================= intake and setup
  logic pend_q;  // a job is in the setup registers (accepted, not yet started)
  logic [NSTEP-1:0] stp_q;  // one-hot setup step
  logic prep_q;  // setup done
  logic take;  // the sequencer starts the prepared job
  logic accept;
  // the job's fields that the packer uses
  logic [JOB_W-1:0] jb_slot_q;
  opcode_e jb_op_q;
  logic [1:0] jb_copies_q;
  logic jb_bitmap_q;
  logic jb_strict_q;
  logic [PROF_W-1:0] jb_prof_q;
  logic [CW_IDX_W-1:0] jb_count_q;
  logic [3:0][LP-1:0] jb_off_q;  // byte offsets of src0..2 and bmp in a bus beat
  logic ord_valid_q;
  job_t ord_job_q;
  logic [PI_W-1:0] pi;

  assign job.ready = !pend_q && !ord_valid_q;
  assign accept = job.valid && job.ready;
  assign order.valid = ord_valid_q;
  assign order.job = ord_job_q;
  assign pi = (int'(jb_prof_q) < N_PROFILES) ? PI_W'(jb_prof_q) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_q <= 1'b0;
      stp_q <= '0;
      prep_q <= 1'b0;
      ord_valid_q <= 1'b0;
    end else begin
      stp_q <= {stp_q[NSTEP-2:0], accept};
      if (accept) pend_q <= 1'b1;
      else if (take) pend_q <= 1'b0;
      if (stp_q[NSTEP-1]) prep_q <= 1'b1;
      else if (take) prep_q <= 1'b0;
      if (accept) ord_valid_q <= 1'b1;
      else if (order.ready) ord_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      jb_slot_q <= job.job.slot;
      jb_op_q <= job.job.opcode;
      jb_copies_q <= job.job.copies;
      jb_bitmap_q <= job.job.bitmap;
      jb_strict_q <= job.job.strict;
      jb_prof_q <= job.job.prof;
      jb_count_q <= job.job.count;
      jb_off_q[0] <= job.job.src0[LP-1:0];
      jb_off_q[1] <= job.job.src1[LP-1:0];
      jb_off_q[2] <= job.job.src2[LP-1:0];
      jb_off_q[3] <= job.job.bmp[LP-1:0];
      ord_job_q <= job.job;
    end
  end

  // Setup registers (s_*), filled step by step.
  logic s_enc;
  logic s_comb;
  logic s_three;
  logic s_strict;  // strict vote (combine only)
  logic s_bmp;
  logic s_rbd;
  field_e s_fld;
  logic [N_W-1:0] s_t;  // symbols of a codeword in memory
  logic [LP-1:0] s_z;  // front pad lanes
  logic [BEAT_W-1:0] s_bm1;  // beats per codeword - 1
  logic [CWB_W-1:0] s_cwb;
  logic [7:0] s_bmpb;
  logic [CW_IDX_W-1:0] s_cnt_m1;
  logic signed [UW-1:0] s_u0;
  logic signed [UW-1:0] s_u1;
  logic signed [UW-1:0] s_u2;
  logic [LP:0] s_nb0;
  logic [LP:0] s_nb1;
  logic [AW-1:0] s_db0;
  logic [AW-1:0] s_db1;
  logic [P-1:0] s_pad0;
  logic [P-1:0] s_dat0;
  logic [P-1:0] s_pun0;
  logic [AW-1:0] s_mz;
  logic [AW-1:0] s_mp;
  logic [AW-1:0] s_dstr;
  logic [AW-1:0] s_dstr_pad;
  logic [AW-1:0] s_ddb0m1;
  logic [AW-1:0] s_dstr_db0m1;
  logic [AW-1:0] s_bstr;
  logic [AW-1:0] s_bstr_pad;
  logic [AW-1:0] s_bdb0m1;
  logic [AW-1:0] s_bstr_db0m1;

  always_ff @(posedge clk) begin
    // step 0: job kind and profile lookup
    if (stp_q[0]) begin
      s_enc <= (jb_op_q == OP_ENCODE);
      s_comb <= (jb_op_q == OP_COMBINE);
      s_three <= (jb_op_q == OP_COMBINE) && (jb_copies_q == 2'd3);
      s_strict <= (jb_op_q == OP_COMBINE) && jb_strict_q;
      s_bmp <= jb_bitmap_q && (jb_op_q != OP_ENCODE) && (jb_op_q != OP_REBUILD);
      s_rbd <= (jb_op_q == OP_REBUILD);
      s_fld <= prof.cfg[pi].field;
      s_cnt_m1 <= jb_count_q - CW_IDX_W'(1);
      if (jb_op_q == OP_ENCODE) begin
        s_t   <= prof.cfg[pi].k;
        s_z   <= LP'(-prof.cfg[pi].k);
        s_bm1 <= prof.enc_beats[pi] - BEAT_W'(1);
        s_cwb <= prof.msg_bytes[pi];
      end else begin
        s_t   <= prof.cfg[pi].n - N_W'(prof.cfg[pi].punct);
        s_z   <= prof.pad[pi][LP-1:0];
        s_bm1 <= prof.beats[pi] - BEAT_W'(1);
        s_cwb <= prof.cw_bytes[pi];
      end
      s_bmpb <= prof.bmp_bytes[pi];
    end
    // step 1: lane count of the data end, pad bits, full-beat bits, strides
    if (stp_q[1]) begin
      s_u0   <= UW'(s_z) + UW'(s_t);
      s_mz   <= mulm(AW'(s_z), s_fld);
      s_mp   <= mulm(AW'(P), s_fld);
      s_dstr <= AW'({s_cwb, 3'b000});
      s_bstr <= AW'({s_bmpb, 3'b000});
    end
    // step 2: next beats' lane counts, first-beat data lanes and masks, strides less the pad
    if (stp_q[2]) begin
      s_u1 <= s_u0 - UW'(P);
      s_u2 <= s_u0 - UW'(2 * P);
      s_nb0 <= clamp_lanes(s_u0) - (LP + 1)'(s_z);
      s_dstr_pad <= s_dstr - s_mz;
      s_bstr_pad <= s_bstr - AW'(s_z);
      for (int l = 0; l < P; l++) begin
        s_pad0[l] <= (l < int'(s_z));
        s_dat0[l] <= (l >= int'(s_z)) && (s_u0 > UW'(l));
        s_pun0[l] <= !(s_u0 > UW'(l));
      end
    end
    // step 3: data bits of the first beat, lanes of the second
    if (stp_q[3]) begin
      s_db0 <= mulm(AW'(s_nb0), s_fld);
      s_nb1 <= clamp_lanes(s_u1);
      s_bdb0m1 <= AW'(s_nb0) - AW'(1);
    end
    // step 4
    if (stp_q[4]) begin
      s_db1 <= mulm(AW'(s_nb1), s_fld);
      s_ddb0m1 <= s_db0 - AW'(1);
      s_bstr_db0m1 <= s_bstr + s_bdb0m1;
    end
    // step 5
    if (stp_q[5]) s_dstr_db0m1 <= s_dstr + s_ddb0m1;
  end

  // ================================================================= sequencer
  logic run_q;  // a job is being framed
  logic gen_done_q;  // its last codeword has left
  logic dummy_q;  // cut read: the rest of the codeword is dummy beats
  logic bad_q;  // sticky discard of the job
  logic c_enc;
  logic c_comb;
  logic c_three;
  logic c_strict;
  logic c_bmp;
  logic c_rbd;
  field_e c_fld;
  logic [JOB_W-1:0] c_slot;
  logic [PROF_W-1:0] c_prof;
  logic [BEAT_W-1:0] c_bm1;
  logic signed [UW-1:0] c_u1;
  logic signed [UW-1:0] c_u2;
  logic [LP:0] c_nb1;
  logic [AW-1:0] c_db1;
  logic [P-1:0] c_pad0;
  logic [P-1:0] c_dat0;
  logic [P-1:0] c_pun0;
  logic [3:0] c_used;
  // beat and codeword state
  logic [BEAT_W-1:0] kleft_q;  // beats after the current one in its codeword
  logic sof_q;
  logic [P-1:0] m_pad_q;
  logic [P-1:0] m_dat_q;
  logic [P-1:0] m_pun_q;
  logic signed [UW-1:0] u1_q;  // data end, in lanes from lane 0 of the next beat
  logic signed [UW-1:0] u2_q;  // the same for the beat after it
  logic [LP:0] nb1_q;  // data lanes of the next beat
  logic [AW-1:0] db1_q;  // data bits of the next beat
  logic [CW_IDX_W-1:0] cw_idx_q;
  logic [CW_IDX_W-1:0] cw_left_q;  // codewords after the current one
  logic last_cw_q;
  logic [BUF_SLOT_W-1:0] buf_slot_q;  // decode codewords emitted, modulo N_SLOTS

  logic rdy_all;
  logic cut_any;
  logic sink_ok;
  logic go;
  logic dummy_eff;
  logic last_eff;
  logic eof;
  logic job_done;
  logic last_go;  // the job's last beat leaves
  logic [3:0] s_used;
  logic [LP:0] nb2;

  assign s_used = {s_bmp, s_three, s_comb, 1'b1};
  assign rdy_all = &(ring_avail | ~c_used);
  assign cut_any = |(c_used & ring_closed & ~ring_avail);
  assign sink_ok = c_comb ? comb_ok : single_ok;
  // A rebuild job's first beat waits for the last transfer of its position list (lst_hold).
  assign go = run_q && !gen_done_q && !lst_hold && sink_ok && (dummy_q || rdy_all || cut_any);
  assign dummy_eff = dummy_q || cut_any;
  assign eof = (kleft_q == '0);
  assign last_eff = last_cw_q || dummy_eff;
  assign last_go = go && eof && last_eff;
  assign job_done = run_q && (gen_done_q || last_go) && (&ring_closed);
  // A rebuild job starts once its list has been taken from the bitmap stream.
  assign take = prep_q && lst_done && (!run_q || job_done);
  assign nb2 = clamp_lanes(u2_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      run_q <= 1'b0;
      gen_done_q <= 1'b0;
      dummy_q <= 1'b0;
      bad_q <= 1'b0;
      c_used <= '0;
    end else begin
      if (take) begin
        run_q <= 1'b1;
        gen_done_q <= 1'b0;
        dummy_q <= 1'b0;
        bad_q <= lst_err;
        c_used <= s_used;
      end else begin
        if (job_done) run_q <= 1'b0;
        if (last_go) gen_done_q <= 1'b1;
        if (go && dummy_eff) dummy_q <= 1'b1;
        if (run_q && (failed[c_slot] || (|(ring_err & c_used)) || (go && dummy_eff))) begin
          bad_q <= 1'b1;
        end
      end
    end
  end

  // Job constants, copied from the setup registers at the start.
  always_ff @(posedge clk) begin
    if (take) begin
      c_enc <= s_enc;
      c_comb <= s_comb;
      c_three <= s_three;
      c_strict <= s_strict;
      c_bmp <= s_bmp;
      c_rbd <= s_rbd;
      c_fld <= s_fld;
      c_slot <= jb_slot_q;
      c_prof <= jb_prof_q;
      c_bm1 <= s_bm1;
      c_u1 <= s_u1;
      c_u2 <= s_u2;
      c_nb1 <= s_nb1;
      c_db1 <= s_db1;
      c_pad0 <= s_pad0;
      c_dat0 <= s_dat0;
      c_pun0 <= s_pun0;
      d_step <= s_mp;
      d_stride <= s_dstr;
      d_stride_pad <= s_dstr_pad;
      d_stride_db0m1 <= s_dstr_db0m1;
      b_step <= AW'(P);
      b_stride <= s_bstr;
      b_stride_pad <= s_bstr_pad;
      b_stride_db0m1 <= s_bstr_db0m1;
    end
  end

  // Beat state: first beat of a codeword from the job constants (or the setup registers at
  // the start), else one beat on.
  always_ff @(posedge clk) begin
    if (take) begin
      kleft_q <= s_bm1;
      sof_q <= 1'b1;
      m_pad_q <= s_pad0;
      m_dat_q <= s_dat0;
      m_pun_q <= s_pun0;
      u1_q <= s_u1;
      u2_q <= s_u2;
      nb1_q <= s_nb1;
      db1_q <= s_db1;
      cw_idx_q <= '0;
      cw_left_q <= s_cnt_m1;
      last_cw_q <= (s_cnt_m1 == '0);
    end else if (go && eof) begin
      kleft_q <= c_bm1;
      sof_q <= 1'b1;
      m_pad_q <= c_pad0;
      m_dat_q <= c_dat0;
      m_pun_q <= c_pun0;
      u1_q <= c_u1;
      u2_q <= c_u2;
      nb1_q <= c_nb1;
      db1_q <= c_db1;
      cw_idx_q <= cw_idx_q + CW_IDX_W'(1);
      cw_left_q <= cw_left_q - CW_IDX_W'(1);
      last_cw_q <= (cw_left_q == CW_IDX_W'(1));
    end else if (go) begin
      kleft_q <= kleft_q - BEAT_W'(1);
      sof_q   <= 1'b0;
      m_pad_q <= '0;
      for (int l = 0; l < P; l++) begin
        m_dat_q[l] <= (u1_q > UW'(l));
        m_pun_q[l] <= !(u1_q > UW'(l));
      end
      u1_q  <= u2_q;
      u2_q  <= u2_q - UW'(P);
      nb1_q <= nb2;
      db1_q <= mulm(AW'(nb2), c_fld);
    end
  end

  // Buffer slot: every codeword on dec_out takes the next slot of the codeword buffer, discarded
  // ones included; emission order is dec_out order.
  always_ff @(posedge clk) begin
    if (rst) buf_slot_q <= '0;
    else if (go && eof && !c_enc) begin
      buf_slot_q <= (buf_slot_q == BUF_SLOT_W'(N_SLOTS - 1)) ? '0 : buf_slot_q + BUF_SLOT_W'(1);
    end
  end

  // ================================================================= outputs
  assign ring_start = take;
  assign ring_use = s_used;
  assign ring_pre = prep_q ? s_used : '0;
  assign ring_off = jb_off_q;
  assign d_pad_bits = s_mz;
  assign d_db0m1 = s_ddb0m1;
  assign b_pad_bits = AW'(s_z);
  assign b_db0m1 = s_bdb0m1;
  assign ring_adv = go && !dummy_eff;
  assign ring_adv_cw = eof;
  assign d_dbits_next = db1_q;
  assign b_dbits_next = AW'(nb1_q);
  assign ring_drain = run_q && gen_done_q;

  assign emit_s = go && !c_comb;
  assign emit_v = go && c_comb;
  assign bt_pad = m_pad_q;
  assign bt_dat = m_dat_q;
  assign bt_pun = m_pun_q;
  assign bt_dummy = dummy_eff;
  assign bt_sof = sof_q;
  assign bt_eof = eof;
  assign bt_enc = c_enc;
  assign bt_three = c_three;
  assign bt_strict = c_strict;
  assign bt_bmp = c_bmp;
  assign bt_ctx.slot = c_slot;
  assign bt_ctx.cw_idx = cw_idx_q;
  assign bt_ctx.prof = c_prof;
  // The error of a beat taken in this cycle (or, for beats stored ahead of the job, reported in
  // its first cycle) is not in bad_q yet: a one-beat codeword leaving now must carry it.
  assign bt_ctx.discard = bad_q || failed[c_slot] || dummy_eff || (|(ring_err & c_used));
  assign bt_ctx.last_cw = last_eff;
  assign bt_ctx.rebuild = c_rbd;
  assign bt_ctx.buf_slot = buf_slot_q;
  assign fld = c_fld;
endmodule
