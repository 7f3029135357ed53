// ers_rc: read combiner and symbol packer. Takes jobs in dispatch order, announces each on
// `order`, and turns its read streams into codewords: per-stream byte realignment (any source
// byte address), byte-to-symbol gearbox (GF(2^8) one byte a symbol, GF(2^10) dense LSB first),
// decode framing on dec_out (z = (-n) mod P pad lanes, n-p symbols, p punctured erasures),
// erasure bitmap merge, encode framing on enc_out ((-k) mod P pad lanes, k symbols), and for
// combine-and-decode the per-symbol vote of two or three copies (majority, or strict by the
// job's flag: every symbol on which the copies do not all agree is an erasure); rebuild jobs:
// the position list from the bitmap stream to `plist` and its positions flagged as erasures.
// Structure: one ring per stream (ers_rc_ring: four bus beats per copy, two for the bitmap)
// with its address tracker, a sequencer (ers_rc_ctrl), a symbol read-out per copy
// (ers_rc_unpack), the bitmap read-out (ers_rc_bmsel), the list intake (ers_rc_list) and the
// output stage (ers_rc_out). ctx.buf_slot: dec_out codeword count modulo N_SLOTS.
// Latency: a read beat taken in cycle t is readable in t (forwarded) and in its ring from t+1;
// a beat whose last data arrived in t is valid on dec_out or enc_out in t+1 (single copy), t+2
// (combine: vote stage).
// Throughput: P symbols a cycle when the streams deliver a beat a cycle (GF(2^8): one beat in,
// one beat out; a codeword costs its (n+z)/P output beats). Between jobs: the next job's beats
// are taken behind the previous job's last beat; it starts with that job's last output beat.
// Handshakes: valid/ready everywhere; every ready and valid output is a register (bmp_rd:
// the OR of the ring's and the list intake's, never high together).
module ers_rc #(
    parameter int P = 16,
    parameter int AXI_DW = 128,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8,
    parameter int N_SLOTS = 4
) (
    input logic              clk,
    input logic              rst,
    // jobs from the queue manager, job order to the output merge
          ers_job_if.dst     job,
          ers_job_if.src     order,
    // read streams
          ers_rddata_if.dst  copy0_rd,
          ers_rddata_if.dst  copy1_rd,
          ers_rddata_if.dst  copy2_rd,
          ers_rddata_if.dst  bmp_rd,
    // profile table, job state
          ers_prof_if.user   prof,
          ers_jobstat_if.mon jobstat,
    // symbol streams to the decoder and the encoder
          ers_sym_if.src     dec_out,
          ers_sym_if.src     enc_out,
    // position lists of rebuild jobs to the rebuild unit
          ers_plist_if.src   plist
);
  import ers_pkg::*;

  localparam int LP = $clog2(P);
  localparam int AW = LP + 8;  // stream bit addresses: 8 times the four-beat ring
  localparam int NR_SYM = 4;
  localparam int NR_BMP = 2;
  localparam int RBW_SYM = LP + 3 + $clog2(NR_SYM);
  localparam int RBW_BMP = LP + 3 + $clog2(NR_BMP);

  if (AXI_DW != 8 * P) begin : g_bad_param0
    $fatal(1, "ers_rc: AXI_DW must be 8*P (one bus beat per P GF(2^8) symbols)");
  end
  if ((1 << LP) != P || P < 4 || P > 32) begin : g_bad_param1
    $fatal(1, "ers_rc: P must be a power of two from 4 to 32");
  end
  if (T_MAX < 1 || 2 * T_MAX >= (1 << CNT_W)) begin : g_bad_param2
    $fatal(1, "ers_rc: T_MAX out of range");
  end
  if (N_SLOTS < 1 || N_SLOTS > (1 << BUF_SLOT_W)) begin : g_bad_param3
    $fatal(1, "ers_rc: N_SLOTS must be 1 to 8");
  end
  // The interfaces must carry the unit's sizes: a unit elaborated on its own takes its
  // interface ports at their default parameters, which would silently cut lanes or profiles.
  if (dec_out.P != P || enc_out.P != P || prof.P != P || prof.T_MAX != T_MAX ||
      prof.N_PROFILES != N_PROFILES) begin : g_bad_param4
    $fatal(1, "ers_rc: dec_out, enc_out and prof must have the unit's P, T_MAX, N_PROFILES");
  end
  if (copy0_rd.DW != AXI_DW || copy1_rd.DW != AXI_DW || copy2_rd.DW != AXI_DW ||
      bmp_rd.DW != AXI_DW) begin : g_bad_param5
    $fatal(1, "ers_rc: the read streams must be AXI_DW bits wide");
  end

  // ---------------------------------------------------------------- control
  logic ring_start;
  logic [3:0] ring_use;
  logic [3:0] ring_pre;
  logic [3:0][LP-1:0] ring_off;
  logic [AW-1:0] d_pad_bits;
  logic [AW-1:0] d_db0m1;
  logic [AW-1:0] d_step;
  logic [AW-1:0] d_stride;
  logic [AW-1:0] d_stride_pad;
  logic [AW-1:0] d_stride_db0m1;
  logic [AW-1:0] b_pad_bits;
  logic [AW-1:0] b_db0m1;
  logic [AW-1:0] b_step;
  logic [AW-1:0] b_stride;
  logic [AW-1:0] b_stride_pad;
  logic [AW-1:0] b_stride_db0m1;
  logic ring_adv;
  logic ring_adv_cw;
  logic [AW-1:0] d_dbits_next;
  logic [AW-1:0] b_dbits_next;
  logic ring_drain;
  logic [3:0] ring_avail;
  logic [3:0] ring_closed;
  logic [3:0] ring_err;
  logic single_ok;
  logic comb_ok;
  logic emit_s;
  logic emit_v;
  logic [P-1:0] bt_pad;
  logic [P-1:0] bt_dat;
  logic [P-1:0] bt_pun;
  logic bt_dummy;
  logic bt_sof;
  logic bt_eof;
  logic bt_enc;
  logic bt_three;
  logic bt_strict;
  logic bt_bmp;
  cw_ctx_t bt_ctx;
  field_e fld;
  logic lst_done;
  logic lst_err;
  logic lst_hold;
  logic [P-1:0] lst_era;

  ers_rc_ctrl #(
      .P(P),
      .N_PROFILES(N_PROFILES),
      .N_SLOTS(N_SLOTS),
      .AW(AW)
  ) u_ctrl (
      .clk(clk),
      .rst(rst),
      .job(job),
      .order(order),
      .prof(prof),
      .failed(jobstat.failed),
      .lst_done(lst_done),
      .lst_err(lst_err),
      .lst_hold(lst_hold),
      .ring_start(ring_start),
      .ring_use(ring_use),
      .ring_pre(ring_pre),
      .ring_off(ring_off),
      .d_pad_bits(d_pad_bits),
      .d_db0m1(d_db0m1),
      .d_step(d_step),
      .d_stride(d_stride),
      .d_stride_pad(d_stride_pad),
      .d_stride_db0m1(d_stride_db0m1),
      .b_pad_bits(b_pad_bits),
      .b_db0m1(b_db0m1),
      .b_step(b_step),
      .b_stride(b_stride),
      .b_stride_pad(b_stride_pad),
      .b_stride_db0m1(b_stride_db0m1),
      .ring_adv(ring_adv),
      .ring_adv_cw(ring_adv_cw),
      .d_dbits_next(d_dbits_next),
      .b_dbits_next(b_dbits_next),
      .ring_drain(ring_drain),
      .ring_avail(ring_avail),
      .ring_closed(ring_closed),
      .ring_err(ring_err),
      .single_ok(single_ok),
      .comb_ok(comb_ok),
      .emit_s(emit_s),
      .emit_v(emit_v),
      .bt_pad(bt_pad),
      .bt_dat(bt_dat),
      .bt_pun(bt_pun),
      .bt_dummy(bt_dummy),
      .bt_sof(bt_sof),
      .bt_eof(bt_eof),
      .bt_enc(bt_enc),
      .bt_three(bt_three),
      .bt_strict(bt_strict),
      .bt_bmp(bt_bmp),
      .bt_ctx(bt_ctx),
      .fld(fld)
  );

  // ---------------------------------------------------------------- stream rings
  logic [2:0] c_valid;
  logic [2:0] c_ready;
  logic [2:0][AXI_DW-1:0] c_data;
  logic [2:0][1:0] c_resp;
  logic [2:0] c_last;
  logic [2:0][NR_SYM-1:0][8*P-1:0] c_mem;
  logic [2:0][RBW_SYM-1:1] c_base;  // symbol bit addresses are even
  logic [NR_BMP-1:0][8*P-1:0] b_mem;
  logic [RBW_BMP-1:0] b_base;
  logic [2:0][P-1:0][SYM_W-1:0] c_sym;
  logic [P-1:0] bm;

  assign c_valid = {copy2_rd.valid, copy1_rd.valid, copy0_rd.valid};
  assign c_data = {copy2_rd.data, copy1_rd.data, copy0_rd.data};
  assign c_resp = {copy2_rd.resp, copy1_rd.resp, copy0_rd.resp};
  assign c_last = {copy2_rd.last, copy1_rd.last, copy0_rd.last};
  assign copy0_rd.ready = c_ready[0];
  assign copy1_rd.ready = c_ready[1];
  assign copy2_rd.ready = c_ready[2];

  for (genvar c = 0; c < 3; c++) begin : g_copy
    ers_rc_ring #(
        .P(P),
        .NR(NR_SYM),
        .AW(AW),
        .BASE_LSB(1)
    ) u_ring (
        .clk(clk),
        .rst(rst),
        .rd_valid(c_valid[c]),
        .rd_ready(c_ready[c]),
        .rd_data(c_data[c]),
        .rd_resp(c_resp[c]),
        .rd_last(c_last[c]),
        .start(ring_start),
        .use_job(ring_use[c]),
        .pre_open(ring_pre[c]),
        .offset(ring_off[c]),
        .pad_bits(d_pad_bits),
        .db0m1(d_db0m1),
        .step(d_step),
        .stride(d_stride),
        .stride_pad(d_stride_pad),
        .stride_db0m1(d_stride_db0m1),
        .adv(ring_adv),
        .adv_cw(ring_adv_cw),
        .dbits_next(d_dbits_next),
        .drain(ring_drain),
        .avail(ring_avail[c]),
        .closed(ring_closed[c]),
        .err(ring_err[c]),
        .mem(c_mem[c]),
        .base(c_base[c])
    );

    ers_rc_unpack #(
        .P (P),
        .NR(NR_SYM)
    ) u_unpack (
        .mem (c_mem[c]),
        .base(c_base[c]),
        .fld (fld),
        .sym (c_sym[c])
    );
  end

  // The bitmap stream is taken by the bitmap ring or, for the list of a rebuild job, by the list
  // intake; the two readies are never high together.
  logic bmp_ring_ready;
  logic lst_rd_ready;

  assign bmp_rd.ready = bmp_ring_ready || lst_rd_ready;

  ers_rc_ring #(
      .P (P),
      .NR(NR_BMP),
      .AW(AW)
  ) u_bmp_ring (
      .clk(clk),
      .rst(rst),
      .rd_valid(bmp_rd.valid),
      .rd_ready(bmp_ring_ready),
      .rd_data(bmp_rd.data),
      .rd_resp(bmp_rd.resp),
      .rd_last(bmp_rd.last),
      .start(ring_start),
      .use_job(ring_use[3]),
      .pre_open(ring_pre[3]),
      .offset(ring_off[3]),
      .pad_bits(b_pad_bits),
      .db0m1(b_db0m1),
      .step(b_step),
      .stride(b_stride),
      .stride_pad(b_stride_pad),
      .stride_db0m1(b_stride_db0m1),
      .adv(ring_adv),
      .adv_cw(ring_adv_cw),
      .dbits_next(b_dbits_next),
      .drain(ring_drain),
      .avail(ring_avail[3]),
      .closed(ring_closed[3]),
      .err(ring_err[3]),
      .mem(b_mem),
      .base(b_base)
  );

  ers_rc_bmsel #(
      .P (P),
      .NR(NR_BMP)
  ) u_bmsel (
      .mem (b_mem),
      .base(b_base),
      .bits(bm)
  );

  // ---------------------------------------------------------------- position list
  ers_rc_list #(
      .P(P),
      .T_MAX(T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_list (
      .clk(clk),
      .rst(rst),
      .rd_valid(bmp_rd.valid),
      .rd_ready(lst_rd_ready),
      .rd_data(bmp_rd.data),
      .rd_resp(bmp_rd.resp),
      .rd_perr(bmp_rd.perr),
      .rd_last(bmp_rd.last),
      .ring_free(ring_closed[3]),
      .accept(job.valid && job.ready),
      .acc_op(job.job.opcode),
      .acc_nlist(job.job.n_list),
      .acc_e0(job.job.bmp[LP-1:1]),
      .acc_slot(job.job.slot),
      .acc_prof(job.job.prof),
      .prof_cfg(prof.cfg),
      .prof_pad(prof.pad),
      .start(ring_start),
      .go(emit_s || emit_v),
      .eof(ring_adv_cw),
      .done(lst_done),
      .err(lst_err),
      .hold(lst_hold),
      .era(lst_era),
      .plist(plist)
  );

  // ---------------------------------------------------------------- output stage
  ers_rc_out #(
      .P(P)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .emit_s(emit_s),
      .emit_v(emit_v),
      .bt_pad(bt_pad),
      .bt_dat(bt_dat),
      .bt_pun(bt_pun),
      .bt_dummy(bt_dummy),
      .bt_sof(bt_sof),
      .bt_eof(bt_eof),
      .bt_enc(bt_enc),
      .bt_three(bt_three),
      .bt_strict(bt_strict),
      .bt_bmp(bt_bmp),
      .bt_ctx(bt_ctx),
      .bt_lst(lst_era),
      .x0(c_sym[0]),
      .x1(c_sym[1]),
      .x2(c_sym[2]),
      .bm(bm),
      .single_ok(single_ok),
      .comb_ok(comb_ok),
      .dec_out(dec_out),
      .enc_out(enc_out)
  );

  // Parity of the reorder buffer: the read engine's report fails the job; beats are not yet
  // acted on here.
  logic unused_rd_perr;
  assign unused_rd_perr = ^{copy0_rd.perr, copy1_rd.perr, copy2_rd.perr};
endmodule
