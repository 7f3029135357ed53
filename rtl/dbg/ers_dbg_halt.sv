// ers_dbg_halt: halt on failure of the debug and performance monitor.
// Capture rings of RING_DEPTH entries: syndromes at every syndrome-output handshake (stream
// order); errata syndromes and erasure locator at every solver-bank input handshake that is not
// a skip token, error locator and evaluator at every solver-bank output that is not one. A skip
// token (a codeword the rebuild unit decided) takes no ring entry, so the other two rings hold
// exactly the Chien search's codewords, in its decision order; each of its (tapped) decisions,
// discarded or not, pops them. The bank-input entry keeps the syndrome-ring position of its
// codeword (both streams carry every codeword once, in order). Rebuilt decisions pop nothing and
// never halt. With arm set, the first Chien decision not discarded that is uncorrectable (or
// any, with any) copies the entries and the decision into the snapshot and halts. Release gate
// on the codeword buffer output: while armed or halted a codeword's first beat leaves only after
// its decision was seen (counted per buffer slot, since the two decision sources interleave),
// and not at all while it is the halted one; resume ends the halt. Not armed and not halted the
// gate passes valid and ready unchanged.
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
    input  logic                                       clk,
    input  logic                                       rst,
    // captured stage outputs
           ers_synd_if.mon                             syn,
           ers_kes_if.mon                              era,
           ers_loc_if.mon                              kes,
    // tapped decision
    input  logic                                       dec_v,
    input  logic                                       dec_ok,
    input  unc_reason_e                                dec_reason,
    input  logic           [     CNT_W-1:0]            dec_nerr,
    input  logic           [     CNT_W-1:0]            dec_nera,
    input  logic                                       dec_discard,   // discarded decision
    input  logic           [     JOB_W-1:0]            dec_slot,
    input  logic           [  CW_IDX_W-1:0]            dec_cw_idx,
    input  logic           [    PROF_W-1:0]            dec_prof,
    input  logic           [BUF_SLOT_W-1:0]            dec_buf_slot,
    input  logic                                       dec_rbd,       // rebuild unit's decision
    // release gate: codeword buffer output in, output merge out
           ers_sym_if.dst                              rel_in,
           ers_sym_if.src                              rel_out,
    // control and status
    input  logic                                       arm,
    input  logic                                       any,
    input  logic                                       resume,
    output logic                                       trigger,       // pulse: the halt started
    output logic                                       halted,
    output logic                                       snap_valid,
    output logic                                       snap_match,
    // halt snapshot
    output logic           [        NS-1:0][SYM_W-1:0] s_synd,
    output logic           [        NS-1:0][SYM_W-1:0] s_tsyn,
    output logic           [          NS:0][SYM_W-1:0] s_gamma,
    output logic           [       T_MAX:0][SYM_W-1:0] s_sigma,
    output logic           [        NS-1:0][SYM_W-1:0] s_omega,
    output logic           [     JOB_W-1:0]            s_slot,
    output logic           [  CW_IDX_W-1:0]            s_cw_idx,
    output logic           [    PROF_W-1:0]            s_prof,
    output logic                                       s_ok,
    output unc_reason_e                                s_reason,
    output logic           [     CNT_W-1:0]            s_nerr,
    output logic           [     CNT_W-1:0]            s_nera,
    output logic           [     CNT_W-1:0]            s_sig_deg,
    output logic                                       s_fail,
    output logic                                       s_overflow,
    output logic           [     CNT_W-1:0]            s_era_n,
    output logic                                       s_era_ovf
);
  localparam int RING_DEPTH = N_SLOTS + 2;
  localparam int RP_W = $clog2(RING_DEPTH);

  if (N_SLOTS < 1 || T_MAX < 1) begin : g_bad_param0
    $fatal(1, "ers_dbg_halt: N_SLOTS and T_MAX must be positive");
  end
  if (N_SLOTS > (1 << BUF_SLOT_W)) begin : g_bad_param1
    $fatal(1, "ers_dbg_halt: N_SLOTS exceeds the buffer slot field");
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
  logic [RING_DEPTH-1:0][RP_W-1:0] r_era_sp;  // syndrome-ring position of the codeword
  logic [RING_DEPTH-1:0][T_MAX:0][SYM_W-1:0] r_sigma;
  logic [RING_DEPTH-1:0][NS-1:0][SYM_W-1:0] r_omega;
  logic [RING_DEPTH-1:0][CNT_W-1:0] r_sig_deg;
  logic [RING_DEPTH-1:0] r_fail;
  logic [RING_DEPTH-1:0] r_overflow;
  logic [RING_DEPTH-1:0][JOB_W-1:0] r_kes_slot;
  logic [RING_DEPTH-1:0][CW_IDX_W-1:0] r_kes_idx;
  logic [RP_W-1:0] wp_syn;
  logic [RP_W-1:0] sp_era;  // syndrome-ring position of the next solver-bank input
  logic [RP_W-1:0] wp_era;
  logic [RP_W-1:0] wp_kes;
  logic [RP_W-1:0] rp;
  logic [RP_W-1:0] rp_syn;  // syndrome-ring position of the codeword at rp
  logic syn_fire;
  logic era_fire;  // every solver-bank input transfer, skip tokens included
  logic era_take;  // one that is not a skip token
  logic kes_take;  // solver-bank output that is not a skip token
  logic chien_dec;  // tapped decision of the Chien search

  function automatic logic [RP_W-1:0] ring_next(input logic [RP_W-1:0] p);
    return (p == RP_W'(RING_DEPTH - 1)) ? '0 : p + RP_W'(1);
  endfunction

  function automatic logic same_cw(input logic [JOB_W-1:0] a_slot, input logic [CW_IDX_W-1:0] a_idx,
                                   input logic [JOB_W-1:0] b_slot,
                                   input logic [CW_IDX_W-1:0] b_idx);
    return (a_slot == b_slot) && (a_idx == b_idx);
  endfunction

  assign syn_fire  = syn.valid && syn.ready;
  assign era_fire  = era.valid && era.ready;
  assign era_take  = era_fire && !era.skip;
  assign kes_take  = kes.valid && kes.ready && !kes.skip;
  assign chien_dec = dec_v && !dec_rbd;

  // Pointers. The syndrome output and the solver-bank input both carry every codeword once, in
  // stream order, so the n-th bank input belongs to the n-th syndrome entry (sp_era). The two
  // other rings and rp skip the rebuilt codewords.
  always_ff @(posedge clk) begin
    if (rst) begin
      wp_syn <= '0;
      sp_era <= '0;
      wp_era <= '0;
      wp_kes <= '0;
      rp <= '0;
    end else begin
      if (syn_fire) wp_syn <= ring_next(wp_syn);
      if (era_fire) sp_era <= ring_next(sp_era);
      if (era_take) wp_era <= ring_next(wp_era);
      if (kes_take) wp_kes <= ring_next(wp_kes);
      if (chien_dec) rp <= ring_next(rp);
    end
  end

  always_ff @(posedge clk) begin
    if (syn_fire) begin
      r_synd[wp_syn] <= syn.synd;
      r_synd_slot[wp_syn] <= syn.ctx.slot;
      r_synd_idx[wp_syn] <= syn.ctx.cw_idx;
    end
    if (era_take) begin
      r_tsyn[wp_era] <= era.tsyn;
      r_gamma[wp_era] <= era.gamma;
      r_era_n[wp_era] <= era.n_era;
      r_era_ovf[wp_era] <= era.overflow;
      r_era_slot[wp_era] <= era.ctx.slot;
      r_era_idx[wp_era] <= era.ctx.cw_idx;
      r_era_sp[wp_era] <= sp_era;
    end
    if (kes_take) begin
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

  assign rp_syn = r_era_sp[rp];
  assign synd_same = same_cw(r_synd_slot[rp_syn], r_synd_idx[rp_syn], dec_slot, dec_cw_idx);
  assign era_same = same_cw(r_era_slot[rp], r_era_idx[rp], dec_slot, dec_cw_idx);
  assign kes_same = same_cw(r_kes_slot[rp], r_kes_idx[rp], dec_slot, dec_cw_idx);

  // A rebuilt decision is always ok and has no solver state: it never halts, with ANY too.
  assign trigger = chien_dec && arm && !halted && !dec_discard && (any || !dec_ok);

  always_ff @(posedge clk) begin
    if (trigger) begin
      s_synd <= r_synd[rp_syn];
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
  // Per buffer slot (ctx.buf_slot), dec_seq counts the decisions seen and rel_seq the first
  // beats released (both wrap). Release is in slot order and each source decides in its own
  // codeword order, but the two sources interleave, so a decision is matched to its release
  // within its slot: the next first beat of slot b belongs to slot b's decision number
  // rel_seq[b]. A decision may be taken long before its codeword's release (ahead of its errata
  // rows); within a slot dec_seq leads by at most the codewords that hold a buffer slot plus
  // those in the buffer's output stage, far within the wrap.
  logic [   N_SLOTS-1:0][DBG_SEQ_W-1:0] dec_seq;
  logic [   N_SLOTS-1:0][DBG_SEQ_W-1:0] rel_seq;
  logic [   N_SLOTS-1:0][DBG_SEQ_W-1:0] seq_diff;
  logic [   N_SLOTS-1:0]                slot_decided;  // slot's next first beat has its decision
  logic [   N_SLOTS-1:0]                slot_held;  // slot's next first beat is the halted one
  logic [   N_SLOTS-1:0]                dec_at;  // tapped decision of slot s
  logic [   N_SLOTS-1:0]                rel_at;  // first beat of slot s presented
  logic [ DBG_SEQ_W-1:0]                halt_seq;
  logic [BUF_SLOT_W-1:0]                halt_buf;
  logic                                 gate_on;
  logic                                 presented;
  logic                                 decided;
  logic                                 held;
  logic                                 pass;

  always_comb begin
    for (int b = 0; b < N_SLOTS; b++) begin
      dec_at[b] = dec_v && dec_buf_slot == BUF_SLOT_W'(b);
      rel_at[b] = rel_in.ctx.buf_slot == BUF_SLOT_W'(b);
      seq_diff[b] = dec_seq[b] - rel_seq[b];
      slot_decided[b] = !seq_diff[b][DBG_SEQ_W-1] && (seq_diff[b] != '0);
      slot_held[b] = halt_buf == BUF_SLOT_W'(b) && rel_seq[b] == halt_seq;
    end
  end

  assign decided = (slot_decided & rel_at) != '0;
  assign held = halted && ((slot_held & rel_at) != '0);
  assign gate_on = arm || halted;
  assign pass = !rel_in.sof || !gate_on || presented || (decided && !held);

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
      halt_buf  <= '0;
      presented <= 1'b0;
    end else begin
      for (int b = 0; b < N_SLOTS; b++) begin
        if (dec_at[b]) dec_seq[b] <= dec_seq[b] + DBG_SEQ_W'(1);
        if (rel_in.valid && rel_in.ready && rel_in.sof && rel_at[b]) begin
          rel_seq[b] <= rel_seq[b] + DBG_SEQ_W'(1);
        end
        if (trigger && dec_at[b]) halt_seq <= dec_seq[b];
      end
      if (trigger) halt_buf <= dec_buf_slot;
      presented <= rel_out.valid && !rel_out.ready;
    end
  end
endmodule
