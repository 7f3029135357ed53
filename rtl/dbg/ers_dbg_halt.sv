// ers_dbg_halt: halt on failure of the debug and performance monitor.
// Capture rings: at each handshake of the syndrome output, the erasure unit's output and the
// solver bank's output the values and the codeword context go into a ring of RING_DEPTH entries
// per stage; each (tapped) decision, discarded or not, pops the three rings, whose oldest
// entries belong to the deciding codeword (stages in order, at most N_SLOTS + 1 codewords between
// the syndrome output and the decision, wherever the decision falls among its errata rows). With
// arm set, the first decision of a codeword not discarded that is uncorrectable (or any, with
// any) copies the oldest entries and the decision into the snapshot and halts. Release gate on
// the codeword buffer output: while armed or halted a codeword's first beat leaves only after its
// decision was seen (every decision counts: a discarded codeword leaves as one beat), and not at
// all while it is the halted one; resume ends the halt. Not armed and not halted the gate passes
// valid and ready unchanged.
// Latency: the gate is combinational on registers (valid AND pass, ready AND pass); decision to
// halt one cycle after the tap. Handshake: valid/ready through the gate; a beat presented and
// not taken stays presented.
module ers_dbg_halt
  import ers_pkg::*;
#(
    parameter int T_MAX = 16,
    parameter int N_SLOTS = 4,
    localparam int NS = 2 * T_MAX  // syndromes
) (
    input  logic                                     clk,
    input  logic                                     rst,
    // captured stage outputs
           ers_synd_if.mon                           syn,
           ers_kes_if.mon                            era,
           ers_loc_if.mon                            kes,
    // tapped decision
    input  logic                                     dec_v,
    input  logic                                     dec_ok,
    input  unc_reason_e                              dec_reason,
    input  logic           [   CNT_W-1:0]            dec_nerr,
    input  logic           [   CNT_W-1:0]            dec_nera,
    input  logic                                     dec_discard,  // discarded decision
    input  logic           [   JOB_W-1:0]            dec_slot,
    input  logic           [CW_IDX_W-1:0]            dec_cw_idx,
    input  logic           [  PROF_W-1:0]            dec_prof,
    // release gate: codeword buffer output in, output merge out
           ers_sym_if.dst                            rel_in,
           ers_sym_if.src                            rel_out,
    // control and status
    input  logic                                     arm,
    input  logic                                     any,
    input  logic                                     resume,
    output logic                                     trigger,      // pulse: the halt started
    output logic                                     halted,
    output logic                                     snap_valid,
    output logic                                     snap_match,
    // halt snapshot
    output logic           [      NS-1:0][SYM_W-1:0] s_synd,
    output logic           [      NS-1:0][SYM_W-1:0] s_tsyn,
    output logic           [        NS:0][SYM_W-1:0] s_gamma,
    output logic           [     T_MAX:0][SYM_W-1:0] s_sigma,
    output logic           [      NS-1:0][SYM_W-1:0] s_omega,
    output logic           [   JOB_W-1:0]            s_slot,
    output logic           [CW_IDX_W-1:0]            s_cw_idx,
    output logic           [  PROF_W-1:0]            s_prof,
    output logic                                     s_ok,
    output unc_reason_e                              s_reason,
    output logic           [   CNT_W-1:0]            s_nerr,
    output logic           [   CNT_W-1:0]            s_nera,
    output logic           [   CNT_W-1:0]            s_sig_deg,
    output logic                                     s_fail,
    output logic                                     s_overflow,
    output logic           [   CNT_W-1:0]            s_era_n,
    output logic                                     s_era_ovf
);
  localparam int RING_DEPTH = N_SLOTS + 2;
  localparam int RP_W = $clog2(RING_DEPTH);

  if (N_SLOTS < 1 || T_MAX < 1) begin : g_bad_param0
    $fatal(1, "ers_dbg_halt: N_SLOTS and T_MAX must be positive");
  end

  // ---------------------------------------------------------------- capture rings
  logic [RING_DEPTH-1:0][NS-1:0][SYM_W-1:0] r_synd;
  logic [RING_DEPTH-1:0][JOB_W-1:0] r_synd_slot;
  logic [RING_DEPTH-1:0][CW_IDX_W-1:0] r_synd_idx;
  logic [RING_DEPTH-1:0][NS-1:0][SYM_W-1:0] r_tsyn;
  logic [RING_DEPTH-1:0][NS:0][SYM_W-1:0] r_gamma;
  logic [RING_DEPTH-1:0][CNT_W-1:0] r_era_n;
  logic [RING_DEPTH-1:0] r_era_ovf;
  logic [RING_DEPTH-1:0][JOB_W-1:0] r_era_slot;
  logic [RING_DEPTH-1:0][CW_IDX_W-1:0] r_era_idx;
  logic [RING_DEPTH-1:0][T_MAX:0][SYM_W-1:0] r_sigma;
  logic [RING_DEPTH-1:0][NS-1:0][SYM_W-1:0] r_omega;
  logic [RING_DEPTH-1:0][CNT_W-1:0] r_sig_deg;
  logic [RING_DEPTH-1:0] r_fail;
  logic [RING_DEPTH-1:0] r_overflow;
  logic [RING_DEPTH-1:0][JOB_W-1:0] r_kes_slot;
  logic [RING_DEPTH-1:0][CW_IDX_W-1:0] r_kes_idx;
  logic [RP_W-1:0] wp_syn;
  logic [RP_W-1:0] wp_era;
  logic [RP_W-1:0] wp_kes;
  logic [RP_W-1:0] rp;
  logic syn_fire;
  logic era_fire;
  logic kes_fire;

  function automatic logic [RP_W-1:0] ring_next(input logic [RP_W-1:0] p);
    return (p == RP_W'(RING_DEPTH - 1)) ? '0 : p + RP_W'(1);
  endfunction

  function automatic logic same_cw(input logic [JOB_W-1:0] a_slot, input logic [CW_IDX_W-1:0] a_idx,
                                   input logic [JOB_W-1:0] b_slot,
                                   input logic [CW_IDX_W-1:0] b_idx);
    return (a_slot == b_slot) && (a_idx == b_idx);
  endfunction

  assign syn_fire = syn.valid && syn.ready;
  assign era_fire = era.valid && era.ready;
  assign kes_fire = kes.valid && kes.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      wp_syn <= '0;
      wp_era <= '0;
      wp_kes <= '0;
      rp <= '0;
    end else begin
      if (syn_fire) wp_syn <= ring_next(wp_syn);
      if (era_fire) wp_era <= ring_next(wp_era);
      if (kes_fire) wp_kes <= ring_next(wp_kes);
      if (dec_v) rp <= ring_next(rp);
    end
  end

  always_ff @(posedge clk) begin
    if (syn_fire) begin
      r_synd[wp_syn] <= syn.synd;
      r_synd_slot[wp_syn] <= syn.ctx.slot;
      r_synd_idx[wp_syn] <= syn.ctx.cw_idx;
    end
    if (era_fire) begin
      r_tsyn[wp_era] <= era.tsyn;
      r_gamma[wp_era] <= era.gamma;
      r_era_n[wp_era] <= era.n_era;
      r_era_ovf[wp_era] <= era.overflow;
      r_era_slot[wp_era] <= era.ctx.slot;
      r_era_idx[wp_era] <= era.ctx.cw_idx;
    end
    if (kes_fire) begin
      r_sigma[wp_kes] <= kes.sigma;
      r_omega[wp_kes] <= kes.omega;
      r_sig_deg[wp_kes] <= kes.sig_deg;
      r_fail[wp_kes] <= kes.fail;
      r_overflow[wp_kes] <= kes.overflow;
      r_kes_slot[wp_kes] <= kes.ctx.slot;
      r_kes_idx[wp_kes] <= kes.ctx.cw_idx;
    end
  end

  // ---------------------------------------------------------------- trigger and snapshot
  logic synd_same;
  logic era_same;
  logic kes_same;

  assign synd_same = same_cw(r_synd_slot[rp], r_synd_idx[rp], dec_slot, dec_cw_idx);
  assign era_same  = same_cw(r_era_slot[rp], r_era_idx[rp], dec_slot, dec_cw_idx);
  assign kes_same  = same_cw(r_kes_slot[rp], r_kes_idx[rp], dec_slot, dec_cw_idx);

  assign trigger   = dec_v && arm && !halted && !dec_discard && (any || !dec_ok);

  always_ff @(posedge clk) begin
    if (trigger) begin
      s_synd <= r_synd[rp];
      s_tsyn <= r_tsyn[rp];
      s_gamma <= r_gamma[rp];
      s_era_n <= r_era_n[rp];
      s_era_ovf <= r_era_ovf[rp];
      s_sigma <= r_sigma[rp];
      s_omega <= r_omega[rp];
      s_sig_deg <= r_sig_deg[rp];
      s_fail <= r_fail[rp];
      s_overflow <= r_overflow[rp];
      s_slot <= dec_slot;
      s_cw_idx <= dec_cw_idx;
      s_prof <= dec_prof;
      s_ok <= dec_ok;
      s_reason <= dec_reason;
      s_nerr <= dec_nerr;
      s_nera <= dec_nera;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      halted <= 1'b0;
      snap_valid <= 1'b0;
      snap_match <= 1'b0;
    end else begin
      if (trigger) begin
        halted <= 1'b1;
        snap_valid <= 1'b1;
        snap_match <= synd_same && era_same && kes_same;
      end else if (resume) begin
        halted <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- release gate
  // dec_seq counts the decisions seen, rel_seq the first beats released (both wrap); in order,
  // the next first beat belongs to decision number rel_seq. A decision may be taken long before
  // its codeword's release (ahead of its errata rows): dec_seq leads by at most the codewords
  // holding a buffer slot plus those in the buffer's output stage, far within the wrap.
  logic [DBG_SEQ_W-1:0] dec_seq;
  logic [DBG_SEQ_W-1:0] rel_seq;
  logic [DBG_SEQ_W-1:0] halt_seq;
  logic [DBG_SEQ_W-1:0] seq_diff;
  logic                 gate_on;
  logic                 presented;
  logic                 decided;
  logic                 pass;

  assign seq_diff = dec_seq - rel_seq;
  assign decided = !seq_diff[DBG_SEQ_W-1] && (seq_diff != '0);
  assign gate_on = arm || halted;
  assign pass = !rel_in.sof || !gate_on || presented ||
      (decided && !(halted && rel_seq == halt_seq));

  assign rel_out.valid = rel_in.valid && pass;
  assign rel_in.ready = rel_out.ready && pass;
  assign rel_out.sym = rel_in.sym;
  assign rel_out.era = rel_in.era;
  assign rel_out.lane_vld = rel_in.lane_vld;
  assign rel_out.sof = rel_in.sof;
  assign rel_out.eof = rel_in.eof;
  assign rel_out.ctx = rel_in.ctx;

  always_ff @(posedge clk) begin
    if (rst) begin
      dec_seq   <= '0;
      rel_seq   <= '0;
      halt_seq  <= '0;
      presented <= 1'b0;
    end else begin
      if (dec_v) dec_seq <= dec_seq + DBG_SEQ_W'(1);
      if (rel_in.valid && rel_in.ready && rel_in.sof) rel_seq <= rel_seq + DBG_SEQ_W'(1);
      if (trigger) halt_seq <= dec_seq;
      presented <= rel_out.valid && !rel_out.ready;
    end
  end
endmodule
