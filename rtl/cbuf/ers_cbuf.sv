// ers_cbuf: codeword buffer and corrector: delay RAM of N_SLOTS codeword slots, errata store of
// one area per slot, decision store, correction and in-order release with one record each.
// Fill: the decode stream (an eager-fork branch shared with the syndrome and erasure units)
// writes beat b of a codeword to row b of its slot (slot ring: the fill counter is the slot
// authority); a slot is refilled behind its own release. Errata and decisions come from two
// sources merged in front (ers_cbuf_arb), slot-addressed (ctx.buf_slot): row r of a codeword to
// row r of its slot's area, rows sparse (a row not sent reads as zero), last marks the final one;
// one decision entry per slot. Ordering: a codeword's errata and decision follow its syndromes,
// so its fill is behind its slot's previous release; the next occupant's rows land in rows that
// release has read, its decision in the slot's second entry (ers_cbuf_ewr, ers_cbuf_rel).
// Release, in slot order: the first row once the slot is filled and errata row 0 is in (or the
// errata complete), corrected when the decision (waited for in the correction stage if not yet
// taken) says ok; each later row once its errata row is in; pad and punctured lanes not valid; a
// codeword discarded at its decision or whose job slot has failed at its start leaves as one
// empty beat. Latency: decision handshake d with errata row 0 in: out valid in d+1; a decision
// stored earlier and errata row 0 written in cycle w: out valid in w+3 (w+4 with more than four
// slots, whose errata RAM write is registered); rows one per cycle with
// no bubble between codewords. Handshakes: in.ready, errata.ready, dec.ready are registers; out
// and rec from FIFOs. RAMs (1R1W): codeword buffer and errata store, each N_SLOTS*ceil(1023/P) x
// P*10; a used row failing its parity check is reported on perr (entry 0 or 1).
module ers_cbuf
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int N_SLOTS = 4,
    parameter int N_PROFILES = 8
) (
    input logic              clk,
    input logic              rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
          ers_perr_if.src    perr,     // 0 codeword buffer, 1 errata store
          ers_sym_if.dst     in,       // decode stream (fill)
          ers_errata_if.dst  errata,   // errata rows of the Chien search
          ers_dec_if.dst     dec,      // codeword decisions
          ers_prof_if.user   prof,     // profile constants
          ers_jobstat_if.mon jobstat,  // per-job-slot failed flags
          ers_sym_if.src     out,      // corrected codewords, in order
          ers_rec_if.src     rec       // status records, in release order
);
  localparam int ROWS = (1023 + P - 1) / P;  // rows of one slot: the longest codeword
  localparam int SLOT_W = (N_SLOTS > 1) ? $clog2(N_SLOTS) : 1;
  localparam int RAM_AW = $clog2(N_SLOTS * ROWS);
  localparam int ERAM_AW = RAM_AW;  // errata store: one area per slot
  localparam int ID_W = JOB_W + CW_IDX_W;  // codeword identity: job slot and index
  localparam int ROW_W = P * SYM_W;
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  localparam int REC_DEPTH = 2;
  localparam int RFIFO_W = $bits(status_rec_t) + $bits(cw_ctx_t);
  localparam int NG = (ROW_W + PAR_GRAIN - 1) / PAR_GRAIN;  // parity bytes of a row
  // With more than four slots (wide configuration) the slot-indexed mask select of the release
  // start lies in front of the errata write enable: the errata RAM write is registered.
  localparam bit ERR_WR_STAGE = (N_SLOTS > 4);

  if (P < 1 || P > 32) begin : g_bad_param0
    $fatal(1, "ers_cbuf: P must be in 1..32");
  end
  if (N_SLOTS < 2) begin : g_bad_param1
    $fatal(1, "ers_cbuf: N_SLOTS must be at least 2");
  end
  if (N_PROFILES < 1 || N_PROFILES > 2 ** PROF_W) begin : g_bad_param2
    $fatal(1, "ers_cbuf: N_PROFILES must be in 1..8");
  end
  if (ROWS >= 2 ** BEAT_W) begin : g_bad_param3
    $fatal(1, "ers_cbuf: rows of a slot exceed the beat count width");
  end
  if (RAM_AW > PAR_ADDR_W) begin : g_bad_param4
    $fatal(1, "ers_cbuf: RAM word addresses exceed the parity report's address width");
  end
  if (SLOT_W > BUF_SLOT_W) begin : g_bad_param5
    $fatal(1, "ers_cbuf: N_SLOTS exceeds the context's buffer slot field");
  end

  // fill side
  logic                                cw_wr_en;
  logic        [ RAM_AW-1:0]           cw_wr_addr;
  logic                                filled;
  cw_ctx_t                             tbl_ctx;
  logic        [ BEAT_W-1:0]           tbl_last_row;
  // errata store write side
  logic                                err_wr_en;
  logic        [ERAM_AW-1:0]           err_wr_addr;
  logic                                row_avail;
  logic                                row_written;
  logic                                may_start;
  logic        [N_SLOTS-1:0]           held;
  logic        [N_SLOTS-1:0][ID_W-1:0] held_id;
  logic                                rel_active;
  logic        [   ID_W-1:0]           rel_id;
  sym_t        [      P-1:0]           err_wr_data;
  // release
  logic        [ SLOT_W-1:0]           rel_slot;
  logic                                rel_start;
  logic                                rel_done;
  logic                                rel_active_nx;
  logic        [ BEAT_W-1:0]           rel_row_nx;
  logic        [ BEAT_W-1:0]           cur_row;
  logic                                owed_take;
  logic                                take_ok;
  logic                                owed_disc;
  logic                                cor_hold;
  logic                                iss_known;
  logic                                cw_rd_en;
  logic        [ RAM_AW-1:0]           cw_rd_addr;
  logic                                err_rd_en;
  logic        [ERAM_AW-1:0]           err_rd_addr;
  logic                                issue;
  logic                                iss_sof;
  logic                                iss_eof;
  logic        [      P-1:0]           iss_lane_vld;
  logic                                iss_ok;
  cw_ctx_t                             iss_ctx;
  logic                                out_credit;
  logic                                rec_wr;
  logic                                rec_room;
  status_rec_t                         rec_data;
  cw_ctx_t                             rec_ctx;
  logic        [   PI_W-1:0]           tbl_pidx;
  // RAM read data
  logic        [  ROW_W-1:0]           cw_rd_data;
  logic        [  ROW_W-1:0]           err_rd_data;
  logic        [RFIFO_W-1:0]           rfifo_rd_data;
  logic        [        1:0]           rfifo_count;
  logic                                unused_rfifo_count;
  logic        [  JOB_W-1:0]           perr_slot;

  assign tbl_pidx = tbl_ctx.prof[PI_W-1:0];

  ers_cbuf_fill #(
      .N_SLOTS(N_SLOTS),
      .ROWS   (ROWS)
  ) u_fill (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (in.valid),
      .in_ready     (in.ready),
      .in_eof       (in.eof),
      .in_ctx       (in.ctx),
      .rel_start    (rel_start),
      .rel_active_nx(rel_active_nx),
      .rel_row_nx   (rel_row_nx),
      .wr_en        (cw_wr_en),
      .wr_addr      (cw_wr_addr),
      .filled       (filled),
      .tbl_slot     (rel_slot),
      .tbl_ctx      (tbl_ctx),
      .tbl_last_row (tbl_last_row),
      .held         (held),
      .held_id      (held_id)
  );

  // failing bytes of the word read, and whether any failed (the check's XOR tree behind it)
  logic [NG-1:0] perr_cw_ram;
  logic          cw_rd_perr;
  assign cw_rd_perr = |perr_cw_ram;
  ers_ram_1r1w #(
      .W     (ROW_W),
      .DEPTH (N_SLOTS * ROWS),
      .PAR_ID(PAR_CBUF)
  ) u_cw_ram (
      .clk    (clk),
      .rst    (rst),
      .inj    (par_inj),
      .wr_en  (cw_wr_en),
      .wr_addr(cw_wr_addr),
      .wr_data(in.sym),
      .rd_en  (cw_rd_en),
      .rd_addr(cw_rd_addr),
      .rd_data(cw_rd_data),
      .rd_perr(perr_cw_ram)
  );

  ers_cbuf_ewr #(
      .P       (P),
      .N_SLOTS (N_SLOTS),
      .ROWS    (ROWS),
      .WR_STAGE(ERR_WR_STAGE)
  ) u_ewr (
      .clk        (clk),
      .rst        (rst),
      .e_valid    (errata.valid),
      .e_ready    (errata.ready),
      .e_row      (errata.row),
      .e_val      (errata.val),
      .e_last     (errata.last),
      .e_slot     (errata.ctx.buf_slot[SLOT_W-1:0]),
      .e_id       ({errata.ctx.slot, errata.ctx.cw_idx}),
      .held       (held),
      .held_id    (held_id),
      .rel_slot   (rel_slot),
      .rel_start  (rel_start),
      .rel_active (rel_active),
      .rel_done   (rel_done),
      .rel_id     (rel_id),
      .wr_en      (err_wr_en),
      .wr_addr    (err_wr_addr),
      .wr_data    (err_wr_data),
      .rd_row     (cur_row),
      .row_written(row_written),
      .row_avail  (row_avail),
      .may_start  (may_start)
  );

  logic [NG-1:0] perr_err_ram;
  logic          err_rd_perr;
  assign err_rd_perr = |perr_err_ram;
  ers_ram_1r1w #(
      .W     (ROW_W),
      .DEPTH (N_SLOTS * ROWS),
      .PAR_ID(PAR_ERRATA)
  ) u_err_ram (
      .clk    (clk),
      .rst    (rst),
      .inj    (par_inj),
      .wr_en  (err_wr_en),
      .wr_addr(err_wr_addr),
      .wr_data(err_wr_data),
      .rd_en  (err_rd_en),
      .rd_addr(err_rd_addr),
      .rd_data(err_rd_data),
      .rd_perr(perr_err_ram)
  );

  ers_cbuf_rel #(
      .P      (P),
      .N_SLOTS(N_SLOTS),
      .ROWS   (ROWS)
  ) u_rel (
      .clk          (clk),
      .rst          (rst),
      .dec_valid    (dec.valid),
      .dec_ready    (dec.ready),
      .dec_ok       (dec.ok),
      .dec_reason   (dec.reason),
      .dec_n_err    (dec.n_err),
      .dec_n_era    (dec.n_era),
      .dec_rbd      (dec.rbd),
      .dec_unchecked(dec.unchecked),
      .dec_job      (dec.ctx.slot),
      .dec_discard  (dec.ctx.discard),
      .dec_slot     (dec.ctx.buf_slot[SLOT_W-1:0]),
      .dec_id       ({dec.ctx.slot, dec.ctx.cw_idx}),
      .failed       (jobstat.failed),
      .owed_take    (owed_take),
      .take_ok      (take_ok),
      .owed_disc    (owed_disc),
      .filled       (filled),
      .held         (held),
      .held_id      (held_id),
      .row_written  (row_written),
      .row_avail    (row_avail),
      .may_start    (may_start),
      .out_credit   (out_credit),
      .cor_hold     (cor_hold),
      .rec_room     (rec_room),
      .rel_slot     (rel_slot),
      .slot_ctx     (tbl_ctx),
      .slot_last_row(tbl_last_row),
      .cw_n         (prof.cfg[tbl_pidx].n),
      .cw_pad       (prof.pad[tbl_pidx]),
      .cw_punct     (prof.cfg[tbl_pidx].punct),
      .rel_start    (rel_start),
      .rel_done     (rel_done),
      .rel_active   (rel_active),
      .rel_id       (rel_id),
      .rel_active_nx(rel_active_nx),
      .rel_row_nx   (rel_row_nx),
      .cur_row      (cur_row),
      .rd_en        (cw_rd_en),
      .rd_addr      (cw_rd_addr),
      .erd_en       (err_rd_en),
      .erd_addr     (err_rd_addr),
      .issue        (issue),
      .iss_sof      (iss_sof),
      .iss_eof      (iss_eof),
      .iss_lane_vld (iss_lane_vld),
      .iss_known    (iss_known),
      .iss_ok       (iss_ok),
      .iss_ctx      (iss_ctx),
      .rec_wr       (rec_wr),
      .rec_data     (rec_data),
      .rec_ctx      (rec_ctx)
  );

  ers_cbuf_out #(
      .P(P)
  ) u_out (
      .clk         (clk),
      .rst         (rst),
      .issue       (issue),
      .iss_sof     (iss_sof),
      .iss_eof     (iss_eof),
      .iss_lane_vld(iss_lane_vld),
      .iss_known   (iss_known),
      .iss_ok      (iss_ok),
      .iss_ctx     (iss_ctx),
      .iss_rd      (cw_rd_en),
      .iss_erd     (err_rd_en),
      .iss_addr    (PAR_ADDR_W'(cw_rd_addr)),
      .iss_eaddr   (PAR_ADDR_W'(err_rd_addr)),
      .out_credit  (out_credit),
      .cor_hold    (cor_hold),
      .owed_take   (owed_take),
      .take_ok     (take_ok),
      .owed_disc   (owed_disc),
      .cw_rd_data  (cw_rd_data),
      .err_rd_data (err_rd_data),
      .cw_rd_perr  (cw_rd_perr),
      .err_rd_perr (err_rd_perr),
      .perr_valid  (perr.valid),
      .perr_addr   (perr.addr),
      .perr_slot   (perr_slot),
      .out_valid   (out.valid),
      .out_ready   (out.ready),
      .out_sym     (out.sym),
      .out_era     (out.era),
      .out_lane_vld(out.lane_vld),
      .out_sof     (out.sof),
      .out_eof     (out.eof),
      .out_ctx     (out.ctx)
  );

  // Status records, in release order.
  ers_fifo #(
      .W    (RFIFO_W),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(rec_wr),
      .wr_ready(rec_room),
      .wr_data ({rec_data, rec_ctx}),
      .rd_valid(rec.valid),
      .rd_ready(rec.ready),
      .rd_data (rfifo_rd_data),
      .count   (rfifo_count)
  );

  assign {rec.rec, rec.ctx} = rfifo_rd_data;
  // The release start checks wr_ready (rec_room); the count is not needed.
  assign unused_rfifo_count = ^rfifo_count;

  // ---------------------------------------------------------------- parity error reports
  // Both entries report a word of the codeword being released: its job fails (ers_cbuf_out).
  assign perr.job = '1;
  assign perr.slot = {2{perr_slot}};
endmodule
