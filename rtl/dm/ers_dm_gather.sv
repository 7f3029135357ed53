// ers_dm_gather: status-record gatherer of the status channel.
// Each record is written as 8 bytes (status_rec_t, little endian, reserved fields zero) on the
// status byte stream, unless it is dropped: a record with reason UNC_DISCARDED (or a discarded
// context), or whose job slot has failed (failed[ctx.slot]), is not written, since nothing is
// written for a failed job. The written records are gathered into full bus beats
// (DW/8 >= 8: several records per beat; DW/8 < 8: one record over several beats). The record
// of a job's last codeword ends the job's byte stream with last; the final beat holds the
// records gathered so far and is empty when the last record is dropped and none is held.
// Handshakes: rec.ready comes from registers (the output register is free and no record is
// being split). Latency: a record reaches the output register one cycle after its handshake.
// Throughput: one record per two cycles, far above one record per codeword.
module ers_dm_gather #(
    parameter int DW = 128  // AXI data width
) (
    input logic                                   clk,
    input logic                                   rst,
    // status records (codeword buffer)
          ers_rec_if.dst                          rec,
    // failed job slots (queue manager)
    input logic             [ers_pkg::N_JOBS-1:0] failed,
    // dense byte stream of the status channel
          ers_wrdata_if.src                       out
);
  import ers_pkg::*;

  localparam int BW = DW / 8;
  localparam int OB_W = $clog2(BW) + 1;

  if (DW < 32 || (DW & (DW - 1)) != 0) begin : g_bad_param0
    $fatal(1, "ers_dm_gather: DW must be a power of two of at least 32");
  end
  if (out.DW != DW) begin : g_bad_param1
    $fatal(1, "ers_dm_gather: byte stream must be DW wide");
  end

  logic [REC_W-1:0] rbytes;  // the record as stored: reserved fields cleared
  logic rec_fire;
  logic keep;  // the record is written

  assign rbytes = {
    24'd0,
    1'b0,
    rec.rec.unchecked,
    rec.rec.fallback,
    rec.rec.rebuilt,
    rec.rec.reason,
    rec.rec.uncorrectable,
    rec.rec.n_erasures,
    rec.rec.n_errors,
    rec.rec.cw_idx
  };
  assign rec_fire = rec.valid && rec.ready;
  assign keep = !rec.ctx.discard && (rec.rec.reason != UNC_DISCARDED) && !failed[rec.ctx.slot];

  if (BW >= REC_BYTES) begin : g_wide
    // RPB records per beat; cnt_q records held below the next one.
    localparam int RPB = BW / REC_BYTES;
    localparam int RC_W = (RPB > 1) ? $clog2(RPB) : 1;
    logic [RC_W-1:0] cnt_q;
    logic [DW-1:0] acc_q;
    logic [DW-1:0] merged;
    logic full;
    logic emit;

    assign rec.ready = !out.valid;
    assign full      = keep && (cnt_q == RC_W'(RPB - 1));
    assign emit      = rec_fire && (full || rec.ctx.last_cw);

    always_comb begin
      merged = acc_q;
      for (int i = 0; i < RPB; i++) begin
        if (RC_W'(i) == cnt_q) merged[REC_W*i+:REC_W] = rbytes;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        cnt_q     <= '0;
        out.valid <= 1'b0;
      end else begin
        if (emit) cnt_q <= '0;
        else if (rec_fire && keep) cnt_q <= cnt_q + RC_W'(1);
        if (emit) out.valid <= 1'b1;
        else if (out.ready) out.valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (rec_fire && keep) acc_q <= merged;
      if (emit) begin
        out.data   <= keep ? merged : acc_q;
        out.nbytes <= OB_W'((32'(cnt_q) + 32'(keep)) << $clog2(REC_BYTES));
        out.last   <= rec.ctx.last_cw;
      end
    end
  end else begin : g_narrow
    // BPR beats per record; part_q counts the beats of the held record still to send.
    localparam int BPR = REC_BYTES / BW;
    localparam int PC_W = $clog2(BPR + 1);
    logic [PC_W-1:0] part_q;
    logic [REC_W-1:0] hold_q;
    logic last_q;  // the held record ends the job
    logic out_free;
    logic next_part;

    assign out_free  = !out.valid || out.ready;
    assign rec.ready = !out.valid && (part_q == '0);
    assign next_part = out_free && (part_q != '0);

    always_ff @(posedge clk) begin
      if (rst) begin
        part_q    <= '0;
        out.valid <= 1'b0;
      end else begin
        if (rec_fire && keep) part_q <= PC_W'(BPR - 1);
        else if (next_part) part_q <= part_q - PC_W'(1);
        if (rec_fire && (keep || rec.ctx.last_cw)) out.valid <= 1'b1;
        else if (next_part) out.valid <= 1'b1;
        else if (out.ready) out.valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (rec_fire) begin
        hold_q     <= rbytes >> DW;
        last_q     <= rec.ctx.last_cw;
        out.data   <= rbytes[DW-1:0];
        out.nbytes <= keep ? OB_W'(BW) : '0;
        out.last   <= rec.ctx.last_cw && (!keep || BPR == 1);
      end else if (next_part) begin
        hold_q     <= hold_q >> DW;
        out.data   <= hold_q[DW-1:0];
        out.nbytes <= OB_W'(BW);
        out.last   <= last_q && (part_q == PC_W'(1));
      end
    end
  end
endmodule
