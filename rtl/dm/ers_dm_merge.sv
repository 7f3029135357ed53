// ers_dm_merge: in-order output merge of the encoder and decoder streams.
// order lists every job in dispatch order (from the packer); an encode job's codewords are
// taken from enc_in, a decode or combine job's from dec_in, until the beat that ends the job's
// last codeword (eof with ctx.last_cw). The selected source's beat is presented on out (what
// the byte packer needs: symbols, lane valid flags, first and last beat, profile, discard and
// last-codeword flags); out_done pulses for the job's slot one cycle after its last beat moves.
// Handshakes: out is combinational from the selected source's registers and from a register
// select; out_ready must come from a register (the packer's first stage), so enc_in.ready and
// dec_in.ready come from registers too, never from the inputs' valid.
// Latency: none (the packer registers the beat); one beat per cycle, and the next job starts in
// the cycle after the previous one ends.
module ers_dm_merge #(
    parameter int P = 16  // symbol lanes
) (
    input  logic                                                    clk,
    input  logic                                                    rst,
    // job order (packer), one job_t per job in dispatch order
           ers_job_if.dst                                           order,
    // codeword streams
           ers_sym_if.dst                                           enc_in,
           ers_sym_if.dst                                           dec_in,
    // selected stream, to the byte packer
    output logic                                                    out_valid,
    input  logic                                                    out_ready,
    output logic          [              P-1:0][ers_pkg::SYM_W-1:0] out_sym,
    output logic          [              P-1:0]                     out_lane_vld,
    output logic                                                    out_sof,
    output logic                                                    out_eof,
    output logic          [ers_pkg::PROF_W-1:0]                     out_prof,
    output logic                                                    out_discard,
    output logic                                                    out_last_cw,
    // last codeword of a job has passed
           ers_evt_if.src                                           out_done
);
  import ers_pkg::*;

  if (enc_in.P != P || dec_in.P != P) begin : g_bad_param0
    $fatal(1, "ers_dm_merge: symbol interfaces must have P lanes");
  end

  logic [$clog2(N_JOBS+1)-1:0] order_count_unused;
  logic                        ofifo_valid;
  logic                        ofifo_pop;
  logic                        ofifo_enc;  // head job is an encode job
  logic                        active_q;  // a job is being merged
  logic                        enc_q;  // it is an encode job
  logic                        sel_fire;
  logic                        job_end;
  logic [           JOB_W-1:0] sel_slot;

  ers_fifo #(
      .W    (1),
      .DEPTH(N_JOBS)
  ) u_order (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(order.valid),
      .wr_ready(order.ready),
      .wr_data (order.job.opcode == OP_ENCODE),
      .rd_valid(ofifo_valid),
      .rd_ready(ofifo_pop),
      .rd_data (ofifo_enc),
      .count   (order_count_unused)
  );

  assign enc_in.ready = active_q && enc_q && out_ready;
  assign dec_in.ready = active_q && !enc_q && out_ready;
  assign out_valid    = active_q && (enc_q ? enc_in.valid : dec_in.valid);
  assign out_sym      = enc_q ? enc_in.sym : dec_in.sym;
  assign out_lane_vld = enc_q ? enc_in.lane_vld : dec_in.lane_vld;
  assign out_sof      = enc_q ? enc_in.sof : dec_in.sof;
  assign out_eof      = enc_q ? enc_in.eof : dec_in.eof;
  assign out_prof     = enc_q ? enc_in.ctx.prof : dec_in.ctx.prof;
  assign out_discard  = enc_q ? enc_in.ctx.discard : dec_in.ctx.discard;
  assign out_last_cw  = enc_q ? enc_in.ctx.last_cw : dec_in.ctx.last_cw;
  assign sel_slot     = enc_q ? enc_in.ctx.slot : dec_in.ctx.slot;
  assign sel_fire     = out_valid && out_ready;
  assign job_end      = sel_fire && out_eof && out_last_cw;
  assign ofifo_pop    = ofifo_valid && (!active_q || job_end);

  always_ff @(posedge clk) begin
    if (rst) begin
      active_q <= 1'b0;
    end else if (ofifo_pop) begin
      active_q <= 1'b1;
    end else if (job_end) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) enc_q <= 1'b0;
    else if (ofifo_pop) enc_q <= ofifo_enc;
  end

  always_ff @(posedge clk) begin
    if (rst) out_done.valid <= 1'b0;
    else out_done.valid <= job_end;
  end

  always_ff @(posedge clk) begin
    if (job_end) out_done.slot <= sel_slot;
  end
endmodule
