// ers_rc_chk: checker bound into ers_rc.
// Every valid/ready interface of the unit through ers_chk_vr (job, order, the four read
// streams, dec_out, enc_out). Read streams: `first` only on the beat after a `last`; a beat's
// slot is the one of the job it is taken for (the running job, or the prepared one while the
// ring holds beats ahead). Order: the announced job is the one last taken. Output streams:
// never both valid; codeword framing (sof after eof, eof after exactly the profile's beats:
// (n+z)/P decode, ceil(k/P) encode); context constant within a codeword except discard and
// last_cw, which may only rise; pad lanes only on a codeword's first beat, zero symbols and no
// erasure on lanes that are not valid. The profile of a running job is valid. Decode
// codewords: buf_slot counts them modulo N_SLOTS from 0. Position lists: the bitmap ring and
// the list intake never take the stream together; a rebuild job's first codeword follows
// exactly one final plist transfer of its slot (handshakes of plist: ers_chk_vr in the
// interface bind).
module ers_rc_chk #(
    parameter int P = 16,
    parameter int AXI_DW = 128,
    parameter int N_PROFILES = 8,
    parameter int N_SLOTS = 4
) (
    input logic clk,
    input logic rst,
    // jobs and order
    input logic job_valid,
    input logic job_ready,
    input ers_pkg::job_t job,
    input logic order_valid,
    input logic order_ready,
    input ers_pkg::job_t order_job,
    // read streams: copy 0..2, bitmap
    input logic [3:0] rd_valid,
    input logic [3:0] rd_ready,
    input logic [3:0][AXI_DW+ers_pkg::JOB_W+3:0] rd_payload,  // data, resp, first, last, slot
    input logic [3:0] rd_first,
    input logic [3:0] rd_last,
    input logic [3:0][ers_pkg::JOB_W-1:0] rd_slot,
    input logic [3:0] rd_ahead,  // ring holds beats of the prepared job, or list intake
    input logic bmp_ring_ready,
    input logic lst_ready,
    input logic [ers_pkg::JOB_W-1:0] cur_slot,  // slot of the running job
    input logic [ers_pkg::JOB_W-1:0] next_slot,  // slot of the prepared job
    // output streams
    input logic dec_valid,
    input logic dec_ready,
    input logic [P*(ers_pkg::SYM_W+2)+1:0] dec_beat,  // sym, era, lane_vld, sof, eof
    input ers_pkg::cw_ctx_t dec_ctx,
    input logic enc_valid,
    input logic enc_ready,
    input logic [P*(ers_pkg::SYM_W+2)+1:0] enc_beat,
    input ers_pkg::cw_ctx_t enc_ctx,
    // position lists
    input logic plist_valid,
    input logic plist_ready,
    input logic plist_last,
    input logic [ers_pkg::JOB_W-1:0] plist_slot,
    // profile table and sequencer state
    input ers_pkg::prof_state_e [N_PROFILES-1:0] prof_state,
    input logic [N_PROFILES-1:0][ers_pkg::BEAT_W-1:0] prof_beats,
    input logic [N_PROFILES-1:0][ers_pkg::BEAT_W-1:0] prof_enc_beats,
    input logic run,
    input logic [ers_pkg::PROF_W-1:0] run_prof
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  import ers_pkg::*;

  localparam int BW = P * (SYM_W + 2) + 2;

  ers_chk_vr #(
      .W($bits(job_t)),
      .NAME("rc.job")
  ) u_vr_job (
      .clk(clk),
      .rst(rst),
      .valid(job_valid),
      .ready(job_ready),
      .payload(job)
  );

  ers_chk_vr #(
      .W($bits(job_t)),
      .NAME("rc.order")
  ) u_vr_order (
      .clk(clk),
      .rst(rst),
      .valid(order_valid),
      .ready(order_ready),
      .payload(order_job)
  );

  for (genvar i = 0; i < 4; i++) begin : g_rd
    logic after_last_q;  // the next beat begins a command
    ers_chk_vr #(
        .W(AXI_DW + JOB_W + 4),
        .NAME("rc.rd")
    ) u_vr_rd (
        .clk(clk),
        .rst(rst),
        .valid(rd_valid[i]),
        .ready(rd_ready[i]),
        .payload(rd_payload[i])
    );

    always_ff @(posedge clk) begin
      if (rst) after_last_q <= 1'b1;
      else if (rd_valid[i] && rd_ready[i]) after_last_q <= rd_last[i];
    end

    a_first_after_last :
    assert property (@(posedge clk) disable iff (chk_off)
        rd_valid[i] && rd_ready[i] |-> rd_first[i] == after_last_q)
    else $error("rc: read stream %0d: first does not follow a last beat", i);

    a_slot :
    assert property (@(posedge clk) disable iff (chk_off)
        rd_valid[i] && rd_ready[i] |-> rd_slot[i] == (rd_ahead[i] ? next_slot : cur_slot))
    else $error("rc: read stream %0d: beat of another job slot", i);
  end

  // Order announces the job taken last.
  job_t taken_q;
  always_ff @(posedge clk) begin
    if (job_valid && job_ready) taken_q <= job;
  end

  a_order_job :
  assert property (@(posedge clk) disable iff (chk_off) order_valid |-> order_job == taken_q)
  else $error("rc: order announces another job than the one taken");

  a_bmp_one_taker :
  assert property (@(posedge clk) disable iff (chk_off) !(bmp_ring_ready && lst_ready))
  else $error("rc: bitmap ring and list intake both ready on the bitmap stream");

  // ---------------------------------------------------------------- buffer slots
  logic [BUF_SLOT_W-1:0] bs_exp_q;  // slot of the next decode codeword
  always_ff @(posedge clk) begin
    if (rst) bs_exp_q <= '0;
    else if (dec_valid && dec_ready && dec_beat[0]) begin
      bs_exp_q <= (bs_exp_q == BUF_SLOT_W'(N_SLOTS - 1)) ? '0 : bs_exp_q + BUF_SLOT_W'(1);
    end
  end

  a_buf_slot :
  assert property (@(posedge clk) disable iff (chk_off) dec_valid |-> dec_ctx.buf_slot == bs_exp_q)
  else $error("rc: buf_slot is not the decode codeword count modulo N_SLOTS");

  // ---------------------------------------------------------------- position lists
  logic [N_JOBS-1:0] lsent_q;  // slot's list sent, its job's last codeword not yet out
  logic pl_last_hs;
  logic dec_last_hs;
  assign pl_last_hs  = plist_valid && plist_ready && plist_last;
  assign dec_last_hs = dec_valid && dec_ready && dec_beat[0] && dec_ctx.last_cw && dec_ctx.rebuild;
  always_ff @(posedge clk) begin
    if (rst) lsent_q <= '0;
    else begin
      for (int j = 0; j < N_JOBS; j++) begin
        if (pl_last_hs && int'(plist_slot) == j) lsent_q[j] <= 1'b1;
        else if (dec_last_hs && int'(dec_ctx.slot) == j) lsent_q[j] <= 1'b0;
      end
    end
  end

  a_list_once :
  assert property (@(posedge clk) disable iff (chk_off) pl_last_hs |-> !lsent_q[plist_slot])
  else $error("rc: second position list for a job slot before its job's last codeword");

  a_list_first :
  assert property (@(posedge clk) disable iff (chk_off)
      dec_valid && dec_ctx.rebuild |-> lsent_q[dec_ctx.slot])
  else $error("rc: rebuild codeword before its job's position list");

  a_one_output :
  assert property (@(posedge clk) disable iff (chk_off) !(dec_valid && enc_valid))
  else $error("rc: dec_out and enc_out valid together");

  a_prof_valid :
  assert property (@(posedge clk) disable iff (chk_off)
      run |-> (int'(run_prof) < N_PROFILES) && prof_state[run_prof] == PS_VALID)
  else $error("rc: profile of the running job is not valid");

  // ---------------------------------------------------------------- output stream framing
  for (genvar s = 0; s < 2; s++) begin : g_out
    logic valid;
    logic ready;
    logic [BW-1:0] beat;
    cw_ctx_t ctx;
    logic [P-1:0][SYM_W-1:0] sym;
    logic [P-1:0] era;
    logic [P-1:0] vld;
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] cnt_q;  // beats of the codeword so far
    logic in_cw_q;
    cw_ctx_t ctx_q;
    logic [BEAT_W-1:0] nbeats;

    assign valid = (s == 0) ? dec_valid : enc_valid;
    assign ready = (s == 0) ? dec_ready : enc_ready;
    assign beat = (s == 0) ? dec_beat : enc_beat;
    assign ctx = (s == 0) ? dec_ctx : enc_ctx;
    assign {sym, era, vld, sof, eof} = beat;
    assign nbeats = (int'(ctx.prof) >= N_PROFILES) ? '0 :
        ((s == 0) ? prof_beats[ctx.prof] : prof_enc_beats[ctx.prof]);

    ers_chk_vr #(
        .W(BW + $bits(cw_ctx_t)),
        .NAME("rc.out")
    ) u_vr_out (
        .clk(clk),
        .rst(rst),
        .valid(valid),
        .ready(ready),
        .payload({beat, ctx})
    );

    always_ff @(posedge clk) begin
      if (rst) begin
        cnt_q   <= '0;
        in_cw_q <= 1'b0;
      end else if (valid && ready) begin
        cnt_q   <= eof ? '0 : cnt_q + BEAT_W'(1);
        in_cw_q <= !eof;
        ctx_q   <= ctx;
      end
    end

    a_sof :
    assert property (@(posedge clk) disable iff (chk_off) valid |-> sof == !in_cw_q)
    else $error("rc: output %0d: sof does not follow eof", s);

    a_eof :
    assert property (@(posedge clk) disable iff (chk_off)
        valid |-> eof == (cnt_q == nbeats - BEAT_W'(1)))
    else $error("rc: output %0d: codeword length differs from the profile's beats", s);

    a_ctx_const :
    assert property (@(posedge clk) disable iff (chk_off)
        valid && in_cw_q |-> ctx.slot == ctx_q.slot && ctx.cw_idx == ctx_q.cw_idx &&
        ctx.prof == ctx_q.prof && ctx.rebuild == ctx_q.rebuild &&
        ctx.buf_slot == ctx_q.buf_slot && (ctx.discard || !ctx_q.discard) &&
        (ctx.last_cw || !ctx_q.last_cw))
    else $error("rc: output %0d: context changed within a codeword", s);

    a_pad_first :
    assert property (@(posedge clk) disable iff (chk_off) valid && !sof |-> &vld)
    else $error("rc: output %0d: pad lanes after the first beat", s);

    for (genvar l = 0; l < P; l++) begin : g_lane
      a_pad_zero :
      assert property (@(posedge clk) disable iff (chk_off)
          valid && !vld[l] |-> sym[l] == '0 && !era[l])
      else $error("rc: output %0d lane %0d: pad lane not zero", s, l);
    end
  end
endmodule
