// ers_cbuf_chk: checker bound into ers_cbuf.
// Protocol of the five interfaces (ers_chk_vr). Buffer hazards: a fill write into the slot being
// released, or an errata write into the area being released, is behind the release's read row;
// no write enters a slot or area whose codeword has not started its release; a fill beat stays
// inside its slot and sof marks row 0; errata rows arrive in row order; neither RAM is read and
// written at one address in one cycle. A release starts only for a filled codeword whose errata
// rows are all written, and the decision taken next belongs to that codeword. The output FIFO
// is never written without room. The output stream is framed (sof first, eof last, one codeword
// at a time) and a discarded codeword is one beat, no valid lane.
module ers_cbuf_chk
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int N_SLOTS = 4,
    parameter int E_SLOTS = 2,
    parameter int ROWS = 64,
    parameter int SLOT_W = 2,
    parameter int AREA_W = 1,
    parameter int RAM_AW = 8,
    parameter int ERAM_AW = 7,
    localparam int OCC_W = $clog2(N_SLOTS + 2),
    localparam int DONE_W = $clog2(E_SLOTS + 2)
) (
    input logic                            clk,
    input logic                            rst,
    // in
    input logic                            in_valid,
    input logic                            in_ready,
    input logic        [P*SYM_W+2*P+2-1:0] in_beat,
    input cw_ctx_t                         in_ctx,
    input logic                            in_sof,
    // errata
    input logic                            e_valid,
    input logic                            e_ready,
    input logic        [       BEAT_W-1:0] e_row,
    input logic        [    P*SYM_W+1-1:0] e_data,
    input cw_ctx_t                         e_ctx,
    // dec
    input logic                            d_valid,
    input logic                            d_ready,
    input logic        [  1+3+2*CNT_W-1:0] d_data,
    input cw_ctx_t                         d_ctx,
    // out
    input logic                            o_valid,
    input logic                            o_ready,
    input logic        [  P*SYM_W+2*P-1:0] o_data,
    input logic                            o_sof,
    input logic                            o_eof,
    input cw_ctx_t                         o_ctx,
    // rec
    input logic                            r_valid,
    input logic                            r_ready,
    input status_rec_t                     r_rec,
    input cw_ctx_t                         r_ctx,
    // internals
    input logic                            cw_wr_en,
    input logic        [        OCC_W-1:0] fill_occ,
    input logic        [       DONE_W-1:0] err_done,
    input logic        [       SLOT_W-1:0] fill_slot,
    input logic        [       BEAT_W-1:0] fill_row,
    input logic                            err_wr_en,
    input logic        [       AREA_W-1:0] err_area,
    input logic        [       BEAT_W-1:0] err_row,
    input logic                            rel_start,
    input logic                            rel_active,
    input logic        [       SLOT_W-1:0] rel_slot,
    input logic        [       AREA_W-1:0] rel_area,
    input logic        [       BEAT_W-1:0] rel_row,
    input logic                            filled,
    input logic                            e_avail,
    input logic                            dec_take,
    input cw_ctx_t                         rel_ctx,
    input logic                            cor_valid,
    input logic                            out_fifo_wr_ready,
    // RAM ports
    input logic                            cw_rd_en,
    input logic        [       RAM_AW-1:0] cw_rd_addr,
    input logic        [       RAM_AW-1:0] cw_wr_addr,
    input logic                            err_rd_en,
    input logic        [      ERAM_AW-1:0] err_rd_addr,
    input logic        [      ERAM_AW-1:0] err_wr_addr
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  ers_chk_vr #(
      .W   ($bits(in_beat) + $bits(cw_ctx_t) + 1),
      .NAME("ers_cbuf.in")
  ) u_vr_in (
      .clk    (clk),
      .rst    (rst),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_beat, in_ctx, in_sof})
  );
  ers_chk_vr #(
      .W   (BEAT_W + $bits(e_data) + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.errata")
  ) u_vr_err (
      .clk    (clk),
      .rst    (rst),
      .valid  (e_valid),
      .ready  (e_ready),
      .payload({e_row, e_data, e_ctx})
  );
  ers_chk_vr #(
      .W   ($bits(d_data) + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.dec")
  ) u_vr_dec (
      .clk    (clk),
      .rst    (rst),
      .valid  (d_valid),
      .ready  (d_ready),
      .payload({d_data, d_ctx})
  );
  ers_chk_vr #(
      .W   ($bits(o_data) + 2 + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.out")
  ) u_vr_out (
      .clk    (clk),
      .rst    (rst),
      .valid  (o_valid),
      .ready  (o_ready),
      .payload({o_data, o_sof, o_eof, o_ctx})
  );
  ers_chk_vr #(
      .W   ($bits(status_rec_t) + $bits(cw_ctx_t)),
      .NAME("ers_cbuf.rec")
  ) u_vr_rec (
      .clk    (clk),
      .rst    (rst),
      .valid  (r_valid),
      .ready  (r_ready),
      .payload({r_rec, r_ctx})
  );

  // The registered readies equal the occupancy rule on the current state: a slot (area) is free
  // when fewer than N_SLOTS (E_SLOTS) codewords hold one, or the release of the one being
  // refilled has read past the row written next.
  logic [ OCC_W-1:0] slots_held;
  logic [DONE_W-1:0] areas_held;

  assign slots_held = fill_occ + OCC_W'(rel_active);
  assign areas_held = err_done + DONE_W'(rel_active);

  a_in_ready_rule :
  assert property (@(posedge clk) disable iff (chk_off)
      in_ready == ((slots_held < OCC_W'(N_SLOTS)) ||
                   ((slots_held == OCC_W'(N_SLOTS)) && rel_active && (rel_row > fill_row))))
  else $error("ers_cbuf: in.ready differs from the slot occupancy rule");

  a_e_ready_rule :
  assert property (@(posedge clk) disable iff (chk_off)
      e_ready == ((areas_held < DONE_W'(E_SLOTS)) ||
                  ((areas_held == DONE_W'(E_SLOTS)) && rel_active && (rel_row > err_row))))
  else $error("ers_cbuf: errata.ready differs from the area occupancy rule");

  a_fill_behind_read :
  assert property (@(posedge clk) disable iff (chk_off)
      cw_wr_en && rel_active && (fill_slot == rel_slot) |-> fill_row < rel_row)
  else
    $error("ers_cbuf: fill write of row %0d not behind the release (row %0d)", fill_row, rel_row);

  // Slots and areas holding a complete codeword whose release has not started.
  logic [N_SLOTS-1:0] slot_held;
  logic [(2**AREA_W)-1:0] area_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_held <= '0;
      area_held <= '0;
    end else begin
      // A release may start in the cycle of its codeword's last errata row: the clear wins.
      if (cw_wr_en && in_beat[0]) slot_held[fill_slot] <= 1'b1;
      if (rel_start) slot_held[rel_slot] <= 1'b0;
      if (err_wr_en && e_data[0]) area_held[err_area] <= 1'b1;
      if (rel_start) area_held[rel_area] <= 1'b0;
    end
  end

  a_fill_free_slot :
  assert property (@(posedge clk) disable iff (chk_off) cw_wr_en |-> !slot_held[fill_slot])
  else $error("ers_cbuf: fill write into slot %0d before its codeword's release", fill_slot);

  a_errata_free_area :
  assert property (@(posedge clk) disable iff (chk_off) err_wr_en |-> !area_held[err_area])
  else $error("ers_cbuf: errata write into area %0d before its codeword's release", err_area);

  a_fill_in_slot :
  assert property (@(posedge clk) disable iff (chk_off) cw_wr_en |-> fill_row < BEAT_W'(ROWS))
  else $error("ers_cbuf: codeword longer than a slot");

  a_fill_sof_row0 :
  assert property (@(posedge clk) disable iff (chk_off) cw_wr_en |-> (in_sof == (fill_row == '0)))
  else $error("ers_cbuf: sof does not mark row 0 of the fill");

  a_errata_behind_read :
  assert property (@(posedge clk) disable iff (chk_off)
      err_wr_en && rel_active && (err_area == rel_area) |-> err_row < rel_row)
  else
    $error("ers_cbuf: errata write of row %0d not behind the release (row %0d)", err_row, rel_row);

  a_errata_row :
  assert property (@(posedge clk) disable iff (chk_off) e_valid && e_ready |-> e_row == err_row)
  else $error("ers_cbuf: errata row %0d, expected %0d", e_row, err_row);

  a_release_start :
  assert property (@(posedge clk) disable iff (chk_off) rel_start |-> filled && e_avail && !rel_active)
  else $error("ers_cbuf: release started without its data or errata");

  // The discard and last-codeword flags are not compared: they may rise within a codeword.
  logic unused_rel_flags;
  assign unused_rel_flags = rel_ctx.discard ^ rel_ctx.last_cw;

  a_release_decision :
  assert property (@(posedge clk) disable iff (chk_off)
      dec_take |-> (d_ctx.cw_idx == rel_ctx.cw_idx) && (d_ctx.slot == rel_ctx.slot) &&
                   (d_ctx.prof == rel_ctx.prof))
  else $error("ers_cbuf: decision taken for another codeword than the one released");

  // A read of the word written in the same cycle would return the old word: never wanted.
  a_cw_ram_collision :
  assert property (@(posedge clk) disable iff (chk_off)
      cw_rd_en && cw_wr_en |-> cw_rd_addr != cw_wr_addr)
  else $error("ers_cbuf: codeword RAM read and write of one row in one cycle");

  a_err_ram_collision :
  assert property (@(posedge clk) disable iff (chk_off)
      err_rd_en && err_wr_en |-> err_rd_addr != err_wr_addr)
  else $error("ers_cbuf: errata RAM read and write of one row in one cycle");

  a_out_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) cor_valid |-> out_fifo_wr_ready)
  else $error("ers_cbuf: output row written without FIFO room");

  // Output framing: inside a codeword until its eof.
  logic in_cw;

  always_ff @(posedge clk) begin
    if (rst) in_cw <= 1'b0;
    else if (o_valid && o_ready) in_cw <= !o_eof;
  end

  a_out_framing :
  assert property (@(posedge clk) disable iff (chk_off) o_valid |-> (o_sof == !in_cw))
  else $error("ers_cbuf: output beat breaks the sof/eof framing");

  a_out_discard :
  assert property (@(posedge clk) disable iff (chk_off)
      o_valid && o_ctx.discard |-> o_sof && o_eof && (o_data[2*P-1:P] == '0))
  else $error("ers_cbuf: discarded codeword not released as one empty beat");
endmodule
