// ers_dbg_tap: event taps of the debug and performance monitor.
// Registers, in the cycle after it happens, every event the counters and the trace use: stalled
// cycles per unit boundary, codeword decisions with their fields (the merged decision stream
// into the codeword buffer: Chien search and rebuild unit), encoder codewords, AXI beats
// and error responses, the first data read command of a job, read and write commands that ended
// with an error, and the queue manager's dispatch, completion, abort and SQ head events.
// A decision or an encoder codeword is discarded when its context carries discard or its job
// slot has failed (jobstat) in the handshake cycle (a decision) or at the last beat (an encoder
// codeword); dec_ctx.discard holds that verdict.
// Everything behind the taps works on these registered one-cycle pulses, so no combinational
// path runs from a unit into the counters.
// Latency: one cycle. No handshake: the taps observe and never drive a ready.
module ers_dbg_tap
  import ers_pkg::*;
#(
    parameter int N_QUEUES = 8
) (
    input  logic                                   clk,
    input  logic                                   rst,
    // observed unit boundaries
    input  logic                                   pk_dec_stall,   // packer, decode stream
           ers_sym_if.mon                          pk_enc,         // packer, encode stream
           ers_sym_if.mon                          enc_out,        // encoder output
           ers_synd_if.mon                         syn,            // syndrome output
           ers_kes_if.mon                          era,            // erasure unit output
           ers_loc_if.mon                          kes,            // solver bank output
           ers_errata_if.mon                       errata,         // errata rows to buffer
           ers_dec_if.mon                          dec,            // decisions to buffer
    input  logic                                   cbuf_stall,     // buffer output held
           ers_rdcmd_if.mon                        rdcmd,          // read commands
           ers_rddone_if.dst                       rddone,         // read completions
           ers_wrdone_if.dst                       wrdone,         // write completions
           ers_qmmon_if.mon                        qm,             // queue manager
           ers_jobstat_if.mon                      jobstat,        // per-slot failed flags
    // AXI4 manager handshakes
    input  logic                                   axi_rvalid,
    input  logic                                   axi_rready,
    input  logic                                   axi_rerr,       // RRESP[1]
    input  logic                                   axi_wvalid,
    input  logic                                   axi_wready,
    input  logic                                   axi_bvalid,
    input  logic                                   axi_bready,
    input  logic                                   axi_berr,       // BRESP[1]
    // registered events
    output logic              [         7:0]       stall,          // CNT_STALL_* order
    output logic                                   dec_v,
    output logic                                   dec_ok,
    output unc_reason_e                            dec_reason,
    output logic              [   CNT_W-1:0]       dec_nerr,
    output logic              [   CNT_W-1:0]       dec_nera,
    output logic                                   dec_rbd,        // rebuild unit's decision
    output logic                                   dec_unchecked,  // rebuilt with e = n-k
    output cw_ctx_t                                dec_ctx,        // discard: see above
    output logic                                   enc_done,       // not discarded
    output logic                                   enc_disc,       // discarded
    output logic                                   rd_beat,
    output logic                                   rd_err,
    output logic                                   wr_beat,
    output logic                                   wr_err,
    output logic                                   first_rd_v,
    output logic              [   JOB_W-1:0]       first_rd_slot,
    output logic                                   rderr_v,
    output logic              [   JOB_W-1:0]       rderr_slot,
    output logic              [         2:0]       rderr_stream,
    output logic              [         1:0]       rderr_resp,
    output logic                                   wrerr_v,
    output logic              [   JOB_W-1:0]       wrerr_slot,
    output logic              [         2:0]       wrerr_chan,
    output logic              [         1:0]       wrerr_resp,
    output logic                                   alloc_v,
    output logic              [   JOB_W-1:0]       alloc_slot,
    output logic              [ QUEUE_W-1:0]       alloc_queue,
    output logic                                   info_v,
    output logic              [   JOB_W-1:0]       info_slot,
    output logic              [   TAG_W-1:0]       info_tag,
    output logic              [CW_IDX_W-1:0]       info_count,
    output logic                                   info_encode,
    output logic              [  PROF_W-1:0]       info_prof,
    output logic              [         7:0]       info_status,
    output logic                                   cpl_v,
    output logic              [   JOB_W-1:0]       cpl_slot,
    output logic              [   TAG_W-1:0]       cpl_tag,
    output logic              [         7:0]       cpl_status,
    output logic              [ QUEUE_W-1:0]       cpl_queue,
    output logic              [        15:0]       cpl_ncw,
    output logic              [        31:0]       cpl_nsym,
    output logic              [N_QUEUES-1:0]       abort_v,
    output logic              [N_QUEUES-1:0]       accept_v,       // SQ head advanced
    output logic              [N_QUEUES-1:0][15:0] accept_head
);
  localparam int N_STALL = 8;
  localparam int ST_PACK = 0;
  localparam int ST_SYN = 1;
  localparam int ST_ERA = 2;
  localparam int ST_KES = 3;
  localparam int ST_CSEE = 4;
  localparam int ST_CBUF = 5;
  localparam int ST_WRITE = 6;
  localparam int ST_ENC = 7;

  logic [N_STALL-1:0] stall_d;
  logic [N_QUEUES-1:0][15:0] sq_head_q;
  logic dec_fire;
  logic dec_failed;  // the deciding codeword's slot has failed
  cw_ctx_t dec_ctx_d;  // the decision's context, discard including a failed slot
  logic enc_last;  // last beat of an encoder codeword
  logic enc_failed;  // the encoder codeword's slot has failed

  assign dec_fire   = dec.valid && dec.ready;
  assign dec_failed = jobstat.failed[dec.ctx.slot];
  always_comb begin
    dec_ctx_d = dec.ctx;
    dec_ctx_d.discard = dec.ctx.discard || dec_failed;
  end

  assign enc_last   = enc_out.valid && enc_out.ready && enc_out.eof;
  assign enc_failed = jobstat.failed[enc_out.ctx.slot];

  // ---------------------------------------------------------------- stalled cycles
  always_comb begin
    stall_d = '0;
    stall_d[ST_PACK] = pk_dec_stall || (pk_enc.valid && !pk_enc.ready);
    stall_d[ST_SYN] = syn.valid && !syn.ready;
    stall_d[ST_ERA] = era.valid && !era.ready;
    stall_d[ST_KES] = kes.valid && !kes.ready;
    stall_d[ST_CSEE] = (errata.valid && !errata.ready) || (dec.valid && !dec.ready);
    stall_d[ST_CBUF] = cbuf_stall;
    stall_d[ST_WRITE] = axi_wvalid && !axi_wready;
    stall_d[ST_ENC] = enc_out.valid && !enc_out.ready;
  end

  // ---------------------------------------------------------------- event pulses
  always_ff @(posedge clk) begin
    if (rst) begin
      stall <= '0;
      dec_v <= 1'b0;
      enc_done <= 1'b0;
      enc_disc <= 1'b0;
      rd_beat <= 1'b0;
      rd_err <= 1'b0;
      wr_beat <= 1'b0;
      wr_err <= 1'b0;
      first_rd_v <= 1'b0;
      rderr_v <= 1'b0;
      wrerr_v <= 1'b0;
      alloc_v <= 1'b0;
      info_v <= 1'b0;
      cpl_v <= 1'b0;
      abort_v <= '0;
    end else begin
      stall <= stall_d;
      dec_v <= dec_fire;
      enc_done <= enc_last && !enc_out.ctx.discard && !enc_failed;
      enc_disc <= enc_last && (enc_out.ctx.discard || enc_failed);
      rd_beat <= axi_rvalid && axi_rready;
      rd_err <= axi_rvalid && axi_rready && axi_rerr;
      wr_beat <= axi_wvalid && axi_wready;
      wr_err <= axi_bvalid && axi_bready && axi_berr;
      first_rd_v <= rdcmd.valid && rdcmd.ready && (rdcmd.stream == RS_COPY0);
      rderr_v <= rddone.valid && rddone.resp[1];
      wrerr_v <= wrdone.valid && wrdone.resp[1];
      alloc_v <= qm.alloc_valid;
      info_v <= qm.info_valid;
      cpl_v <= qm.cpl_valid;
      abort_v <= qm.abort_start;
    end
  end

  // ---------------------------------------------------------------- event payloads
  always_ff @(posedge clk) begin
    if (dec_fire) begin
      dec_ok <= dec.ok;
      dec_reason <= dec.reason;
      dec_nerr <= dec.n_err;
      dec_nera <= dec.n_era;
      dec_rbd <= dec.rbd;
      dec_unchecked <= dec.unchecked;
      dec_ctx <= dec_ctx_d;
    end
    if (rdcmd.valid && rdcmd.ready) first_rd_slot <= rdcmd.slot;
    if (rddone.valid) begin
      rderr_slot   <= rddone.slot;
      rderr_stream <= rddone.stream;
      rderr_resp   <= rddone.resp;
    end
    if (wrdone.valid) begin
      wrerr_slot <= wrdone.slot;
      wrerr_chan <= 3'(wrdone.chan);
      wrerr_resp <= wrdone.resp;
    end
    if (qm.alloc_valid) begin
      alloc_slot  <= qm.alloc_slot;
      alloc_queue <= qm.alloc_queue;
    end
    if (qm.info_valid) begin
      info_slot <= qm.info_slot;
      info_tag <= qm.info_tag;
      info_count <= qm.info_count;
      info_encode <= qm.info_encode;
      info_prof <= qm.info_prof;
      info_status <= qm.info_status;
    end
    if (qm.cpl_valid) begin
      cpl_slot <= qm.cpl_slot;
      cpl_tag <= qm.cpl_tag;
      cpl_status <= qm.cpl_status;
      cpl_queue <= qm.cpl_queue;
      cpl_ncw <= qm.cpl_ncw;
      cpl_nsym <= qm.cpl_nsym;
    end
  end

  // ---------------------------------------------------------------- descriptor acceptance
  // The SQ head advances by one per accepted descriptor; a size write clears it (no event).
  always_ff @(posedge clk) begin
    if (rst) begin
      sq_head_q <= '0;
      accept_v  <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        sq_head_q[q] <= qm.sq_head[q];
        accept_v[q]  <= (qm.sq_head[q] != sq_head_q[q]) && (qm.sq_head[q] != '0 ||
            sq_head_q[q] == qm.sq_size[q] - 16'd1);
      end
    end
  end

  always_ff @(posedge clk) begin
    accept_head <= qm.sq_head;
  end
endmodule
