// ers_rc_list: erasure position list of rebuild jobs in the packer: list intake from the bitmap
// stream, hand-off on `plist`, and the list's erasure flags in every codeword of the job.
// Intake: while a rebuild job waits in the setup registers and the bitmap stream has delivered
// the running job's last beat, the list's beats (one read command, up to the beat with last)
// are taken; each leaves as one plist transfer with its NL = P/2 16-bit entries, en marking
// those of the list (entry q of the job at byte 2q from the list's first byte); an empty list
// sends one transfer with en = 0 and last. Error beats (RRESP not OKAY, parity) send zero
// entries with en = 0 and mark the job for discard. Each entry in range (p <= i <= n-1, bits 15:10 zero) is
// written into the prepared table as row (n+z-1-i) >> log2(P) and lane (n+z-1-i) mod P; the
// table moves to the current table when the job starts.
// Flags: lane l of the current beat b is flagged when a current entry has row b and lane l
// (a compare per entry and a one-hot OR, no search).
// Ordering: the job starts (done) only after its list's last beat; its first beat leaves only
// after its last plist transfer (hold).
// Latency: a list beat taken in cycle t is on plist in t+1 and in the table from t+1.
// Handshakes: rd and plist valid/ready; rd_ready and plist.valid are registers (a two-entry
// buffer keeps one beat a cycle).
module ers_rc_list #(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8,
    localparam int LP = $clog2(P)
) (
    input logic clk,
    input logic rst,
    // bitmap stream: list beats (the bitmap ring does not take them)
    input logic rd_valid,
    output logic rd_ready,
    input logic [8*P-1:0] rd_data,
    input logic [1:0] rd_resp,
    input logic rd_perr,
    input logic rd_last,
    input logic ring_free,  // bitmap ring closed
    // job taken into the setup registers, profile table
    input logic accept,
    input ers_pkg::opcode_e acc_op,
    input logic [ers_pkg::DESC_NLIST_W-1:0] acc_nlist,
    input logic [LP-1:1] acc_e0,  // list address mod P, / 2
    input logic [ers_pkg::JOB_W-1:0] acc_slot,
    input logic [ers_pkg::PROF_W-1:0] acc_prof,
    input ers_pkg::prof_cfg_t [N_PROFILES-1:0] prof_cfg,
    input logic [N_PROFILES-1:0][4:0] prof_pad,
    // sequencer: job start, beat leaves, beat ends its codeword
    input logic start,
    input logic go,
    input logic eof,
    output logic done,  // prepared job may start
    output logic err,  // prepared job's list failed
    output logic hold,  // current job waits for plist
    output logic [P-1:0] era,  // list flags of the beat
    // position lists to the rebuild unit
    ers_plist_if.src plist
);
  import ers_pkg::*;

  localparam int NL = P / 2;  // 16-bit entries per bus beat
  localparam int LNL = LP - 1;
  localparam int NE = 2 * T_MAX;  // table entries
  localparam int WB_W = 8;  // list beats taken (a list spans at most 33 beats)
  localparam int IX_W = WB_W + LNL + 1;  // signed entry index
  localparam int Q_W = N_W + 1;  // n+z-1-i
  localparam int ROW_W = Q_W - LP;
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  localparam int PL_W = JOB_W + PROF_W + 16 * NL + NL + 1;  // plist payload

  if ((1 << LP) != P || P < 4 || P > 32) begin : g_bad_param0
    $fatal(1, "ers_rc_list: P must be a power of two from 4 to 32");
  end
  if (plist.NL != NL) begin : g_bad_param1
    $fatal(1, "ers_rc_list: plist must carry P/2 entries (NL = AXI data width / 16)");
  end
  if (ROW_W > BEAT_W) begin : g_bad_param2
    $fatal(1, "ers_rc_list: rows wider than the beat index");
  end

  // ---------------------------------------------------------------- prepared job
  logic pend_q;  // a job is in the setup registers
  logic rbd_q;  // it is a rebuild job
  logic [DESC_NLIST_W-1:0] nl_q;
  logic [LNL-1:0] e0_q;  // entry lane of the list's first byte in its first beat
  logic [JOB_W-1:0] slot_q;
  logic [PROF_W-1:0] prof_q;
  logic [PI_W-1:0] pi_q;
  logic kv_q;  // constants below loaded
  logic [N_W-1:0] nm1_q;  // n-1
  logic [CNT_W-1:0] pun_q;  // p
  logic [Q_W-1:0] nz1_q;  // n+z-1
  logic done_q;
  logic err_q;
  logic wait_q;  // the prepared job's last plist transfer is not accepted yet
  logic [WB_W-1:0] wb_q;  // list beats taken

  always_ff @(posedge clk) begin
    if (accept) begin
      rbd_q  <= (acc_op == OP_REBUILD);
      nl_q   <= acc_nlist;
      e0_q   <= acc_e0;
      slot_q <= acc_slot;
      prof_q <= acc_prof;
      pi_q   <= (int'(acc_prof) < N_PROFILES) ? PI_W'(acc_prof) : '0;
    end
    // the cycle after accept: the profile's constants
    if (pend_q && !kv_q) begin
      nm1_q <= prof_cfg[pi_q].n - N_W'(1);
      pun_q <= prof_cfg[pi_q].punct;
      nz1_q <= Q_W'(prof_cfg[pi_q].n) + Q_W'(prof_pad[pi_q]) - Q_W'(1);
    end
  end

  // ---------------------------------------------------------------- intake
  logic take_beat;
  logic bad_beat;
  logic empty_push;
  logic want;
  logic in_fire;
  logic pl_hs_last;  // a final plist transfer is accepted
  logic [NL-1:0] en_k;
  logic [NL-1:0] ok_k;
  logic [NL-1:0][ROW_W-1:0] row_k;
  logic [NL-1:0][LP-1:0] lane_k;
  logic [PL_W-1:0] in_data;

  assign take_beat = rd_valid && rd_ready;
  assign bad_beat = (rd_resp != AXI_RESP_OKAY) || rd_perr;
  // The constants are loaded in the cycle after accept, before the first beat can be taken.
  assign want = pend_q && rbd_q && !done_q;
  assign pl_hs_last = plist.valid && plist.ready && plist.last;

  // Entry q = wb*NL + k - e0 of lane k; position i, its row and lane, in-range test.
  always_comb begin
    for (int k = 0; k < NL; k++) begin
      logic signed [IX_W-1:0] ix;
      logic [15:0] pos;
      logic [Q_W-1:0] q;
      ix = $signed({1'b0, wb_q, LNL'(k)}) - $signed(IX_W'(e0_q));
      pos = rd_data[16*k+:16];
      q = nz1_q - Q_W'(pos[N_W-1:0]);
      en_k[k] = !bad_beat && (ix >= 0) && (ix < $signed(IX_W'(nl_q)));
      ok_k[k] = (pos[15:N_W] == '0) && (pos[N_W-1:0] <= nm1_q) && (pos[N_W-1:0] >= N_W'(pun_q));
      row_k[k] = q[Q_W-1:LP];
      lane_k[k] = q[LP-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_q <= 1'b0;
      kv_q   <= 1'b0;
      done_q <= 1'b0;
      err_q  <= 1'b0;
      wait_q <= 1'b0;
      wb_q   <= '0;
    end else if (accept) begin
      pend_q <= 1'b1;
      kv_q   <= 1'b0;
      done_q <= (acc_op != OP_REBUILD);
      err_q  <= 1'b0;
      wait_q <= (acc_op == OP_REBUILD);
      wb_q   <= '0;
    end else begin
      if (start) pend_q <= 1'b0;
      if (pend_q) kv_q <= 1'b1;
      if ((take_beat && rd_last) || empty_push) done_q <= 1'b1;
      if (take_beat && bad_beat) err_q <= 1'b1;
      if (pl_hs_last && plist.slot == slot_q) wait_q <= 1'b0;
      if (take_beat) wb_q <= wb_q + WB_W'(1);
    end
  end

  // ---------------------------------------------------------------- plist buffer
  // Output register and one skid entry; rd_ready (a register) is high only while the skid
  // entry will be free, and an empty list is pushed only then, so nothing is lost.
  logic pl_v_q;
  logic sk_v_q;
  logic sk_v_d;
  logic out_free;
  logic [PL_W-1:0] out_q;
  logic [PL_W-1:0] sk_q;
  logic rdy_d;

  assign empty_push = want && (nl_q == '0) && !sk_v_q;
  assign in_fire = take_beat || empty_push;
  assign in_data = empty_push ? {slot_q, prof_q, (16 * NL)'(0), NL'(0), 1'b1} :
      {slot_q, prof_q, bad_beat ? (16 * NL)'(0) : rd_data, en_k, rd_last};
  assign out_free = !pl_v_q || plist.ready;
  assign sk_v_d = out_free ? 1'b0 : (sk_v_q || in_fire);
  // The bitmap ring is closed while `want` holds (the prepared job does not use it), and it
  // can only reopen at the start of this job, which waits for done.
  assign rdy_d = want && ring_free && (nl_q != '0) && !(take_beat && rd_last) && !sk_v_d;

  always_ff @(posedge clk) begin
    if (rst) begin
      pl_v_q   <= 1'b0;
      sk_v_q   <= 1'b0;
      rd_ready <= 1'b0;
    end else begin
      if (out_free) pl_v_q <= sk_v_q || in_fire;
      sk_v_q   <= sk_v_d;
      rd_ready <= rdy_d;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && sk_v_q) out_q <= sk_q;
    else if (out_free && in_fire) out_q <= in_data;
    if (in_fire && !out_free) sk_q <= in_data;
  end

  assign plist.valid = pl_v_q;
  assign {plist.slot, plist.prof, plist.pos, plist.en, plist.last} = out_q;

  // ---------------------------------------------------------------- tables
  // Entry j of the prepared table comes from lane (j+e0) mod NL of list beat (j+e0) / NL.
  logic [NE-1:0] p_v_q;
  logic [NE-1:0][ROW_W-1:0] p_row_q;
  logic [NE-1:0][LP-1:0] p_lane_q;
  logic [NE-1:0] c_v_q;
  logic [NE-1:0][ROW_W-1:0] c_row_q;
  logic [NE-1:0][LP-1:0] c_lane_q;
  logic [JOB_W-1:0] c_slot_q;
  logic [BEAT_W-1:0] beat_q;  // beat index of the current beat in its codeword

  always_ff @(posedge clk) begin
    if (rst) begin
      p_v_q <= '0;
      c_v_q <= '0;
    end else begin
      if (accept) p_v_q <= '0;
      for (int j = 0; j < NE; j++) begin
        logic [IX_W-1:0] jj;
        jj = IX_W'(j) + IX_W'(e0_q);
        if (!accept && take_beat && jj[IX_W-1:LNL] == (IX_W - LNL)'(wb_q)) begin
          p_v_q[j] <= en_k[jj[LNL-1:0]] && ok_k[jj[LNL-1:0]];
        end
      end
      if (start) c_v_q <= p_v_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NE; j++) begin
      logic [IX_W-1:0] jj;
      jj = IX_W'(j) + IX_W'(e0_q);
      if (take_beat && jj[IX_W-1:LNL] == (IX_W - LNL)'(wb_q)) begin
        p_row_q[j]  <= row_k[jj[LNL-1:0]];
        p_lane_q[j] <= lane_k[jj[LNL-1:0]];
      end
    end
    if (start) begin
      c_row_q  <= p_row_q;
      c_lane_q <= p_lane_q;
      c_slot_q <= slot_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start || (go && eof)) beat_q <= '0;
    else if (go) beat_q <= beat_q + BEAT_W'(1);
  end

  // Row match per entry, one-hot lane, OR over the entries.
  always_comb begin
    era = '0;
    for (int j = 0; j < NE; j++) begin
      for (int l = 0; l < P; l++) begin
        era[l] = era[l] || (c_v_q[j] && (BEAT_W'(c_row_q[j]) == beat_q) && (c_lane_q[j] == LP'(l)));
      end
    end
  end

  // Hold: the job starts with its last transfer pending; the next final transfer of its slot
  // releases it (transfers leave in job order, and a slot is reused only after its job retired).
  always_ff @(posedge clk) begin
    if (rst) hold <= 1'b0;
    else if (start) hold <= rbd_q && wait_q && !(pl_hs_last && plist.slot == slot_q);
    else if (pl_hs_last && plist.slot == c_slot_q) hold <= 1'b0;
  end

  assign done = done_q;
  assign err  = err_q;
endmodule
