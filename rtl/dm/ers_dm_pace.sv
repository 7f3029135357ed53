// ers_dm_pace: read pacing of the data mover. Holds copy-0 bursts at the read scheduler while
// the exact count of bytes between the scheduler and the write port reaches the limit of the
// job being read: PACE_KX4 / 4 codewords of its input bytes (PACE_KX4_RBD / 4 for a rebuild
// job, whose pipeline has no solver and no Chien search), plus for a decode job whose n-k
// exceeds NK_BASE the R port's bytes over the n-k-NK_BASE further solver iterations, plus the
// read-ahead allowance.
// Count per job slot: + command bytes of each granted copy-0 burst, - strobed bytes of each
// data W beat of the slot, never below zero, cleared by the slot's copy-0 read command, zero
// while the slot has failed. Allowance: min(cap, L x AXI_DW/8) bytes, L the measured copy-0
// read latency (AR handshake to a burst's first R beat: the last burst whose first beat
// followed an idle R cycle, lowered by any later burst that took less, raised by the age of a
// burst still waiting with R idle), or min(cap, pace_fixed_bytes) with pace_fixed;
// cap = AXI_MAX_RD x 16 x AXI_DW/8.
// Latency (cycles): a grant is in the sum from the third cycle after it, a W beat from the
// fourth; a latency sample is in the limit in use from the fifth cycle after its R beat (or
// after its wait cycle).
// Handshakes: none of its own; it observes the AXI AR and R handshakes and the W handshakes.
module ers_dm_pace #(
    parameter int AXI_DW = 128,  // AXI data width
    parameter int AXI_MAX_RD = 16,  // reads outstanding
    parameter int N_PROFILES = 8,
    localparam int BEAT_LG = $clog2(AXI_DW / 8),
    localparam int PB_W = BEAT_LG + 5,  // command bytes of one burst
    localparam int JOB_W = ers_pkg::JOB_W,
    localparam int N_JOBS = ers_pkg::N_JOBS,
    localparam int CWB_W = ers_pkg::CWB_W,
    localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1
) (
    input logic clk,
    input logic rst,
    // read scheduler: copy-0 burst presented and granted, and the hold
    input logic [PB_W-1:0] c0_bytes,  // granted, or 0
    input logic [JOB_W-1:0] c0_slot,  // presented
    output logic pace_hold,
    // copy-0 read command taken (the job's dispatch)
    input logic c0_cmd,
    input logic [JOB_W-1:0] c0_cmd_slot,
    // job announcement (order handshake) and profiles
    input logic ord_fire,
    input logic [JOB_W-1:0] ord_slot,
    input logic ord_encode,
    input logic ord_rebuild,
    input logic [ers_pkg::PROF_W-1:0] ord_prof,
    input logic [N_PROFILES-1:0][CWB_W-1:0] prof_cw_bytes,
    input logic [N_PROFILES-1:0][CWB_W-1:0] prof_msg_bytes,
    input logic [N_PROFILES-1:0][ers_pkg::CNT_W-1:0] prof_nk,
    // last codeword of a job has passed the merge; failed job slots
    input logic out_done_valid,
    input logic [JOB_W-1:0] out_done_slot,
    input logic [N_JOBS-1:0] failed,
    // W port: handshake of a data channel beat, its slot and strobes
    input logic data_w,
    input logic [JOB_W-1:0] data_w_slot,
    input logic [AXI_DW/8-1:0] wstrb,
    // AXI read address and read data handshakes (observed)
    input logic [ers_pkg::AXI_ID_W-1:0] arid,
    input logic arvalid,
    input logic arready,
    input logic [ers_pkg::AXI_ID_W-1:0] rid,
    input logic rvalid,
    input logic rready,
    input logic rlast,
    // read-ahead allowance: control and status
    input logic pace_fixed,
    input logic [ers_reg_pkg::PACE_BYTES_W-1:0] pace_fixed_bytes,
    output logic [ers_reg_pkg::PACE_BYTES_W-1:0] pace_allow,
    output logic [ers_reg_pkg::PACE_LAT_W-1:0] pace_lat
);
  import ers_pkg::*;

  // Four times the codewords' input bytes read ahead of the write port. The K part covers the
  // bytes between a copy-0 grant and their W beats outside memory (reorder buffer, decode
  // pipeline, write port), the rate times some 50 to 60 cycles: 3.5 codewords up to 128 bits,
  // 6.75 at 256 bits (twice the rate in about the same cycles; more lets data queue at the write
  // port).
  localparam int PACE_KX4 = (AXI_DW >= 256) ? 27 : 14;
  // A rebuild job's codewords leave the rebuild unit some 20 cycles before a decode codeword
  // leaves the Chien search; the write port (data and records) is slower than the R port, so
  // in a long job the bytes in flight reach the limit and its K part sets the latency of the
  // later codewords. Three codewords at up to 128 bits keep the R port's rate.
  localparam int PACE_KX4_RBD = (AXI_DW >= 256) ? 23 : 12;
  // K was chosen with RS(255,239), n-k = 16. A codeword of more parity spends one more cycle in
  // its solver per parity symbol (n-k iterations), so its job's limit grows by what the R port
  // takes at full rate in those cycles (AXI_DW/8 bytes each); a code of fewer keeps K alone.
  localparam int NK_BASE = 16;
  localparam int NK_EXTRA_MAX = ((1 << CNT_W) - 1 - NK_BASE) * (AXI_DW / 8);  // bound, bytes
  localparam int CWB_MAX = 1279;  // largest stored codeword, bytes
  localparam int CAP_LAT = AXI_MAX_RD * 16;  // latency whose allowance is the cap, cycles
  localparam int CAP = CAP_LAT * (AXI_DW / 8);  // cap of the allowance, bytes
  localparam int KLIM_MAX = (PACE_KX4 * CWB_MAX) / 4 + 1 + NK_EXTRA_MAX;
  localparam int PC_W = $clog2(KLIM_MAX + CAP + 16 * (AXI_DW / 8) + 1);  // counts and limits
  localparam int AL_W = ers_reg_pkg::PACE_BYTES_W;  // allowance, bytes
  localparam int LAT_W = $clog2(CAP_LAT + 1);  // latency sample, cycles (saturated)
  localparam int SB_W = BEAT_LG + 1;  // strobed bytes of one W beat
  localparam int TS_N = AXI_MAX_RD;  // copy-0 bursts outstanding, at most
  localparam int TS_PW = (TS_N > 1) ? $clog2(TS_N) : 1;

  if (PACE_KX4 <= 4 || KLIM_MAX + CAP + 16 * (AXI_DW / 8) >= (1 << PC_W)) begin : g_bad_pace
    $fatal(1, "ers_dm_pace: the pacing limit must exceed one codeword and fit its count");
  end
  if (CAP >= (1 << AL_W) || LAT_W > ers_reg_pkg::PACE_LAT_W || AXI_MAX_RD < 1) begin : g_bad_cap
    $fatal(1, "ers_dm_pace: the allowance's cap must fit PACE_STATUS");
  end

  // ---------------------------------------------------------------- copy-0 read latency
  // One entry per copy-0 burst outstanding, in AR order (AXI returns the bursts of one ID in
  // order): the cycles since its AR handshake, saturated at CAP_LAT. An entry written in the AR
  // cycle reads 1 in the next cycle, so a first R beat L cycles after the AR reads L.
  logic                        ar_c0;  // AR handshake of a copy-0 burst
  logic                        r_c0;  // R handshake of a copy-0 beat
  logic                        r_first_q;  // the next copy-0 R beat starts a burst
  logic                        r_first;  // first R beat of a copy-0 burst
  logic                        r_any_q;  // an R handshake (any ID) in the cycle before
  logic                        smp_idle;  // the first beat follows an R cycle without a beat
  logic                        r_wait;  // no R beat while a copy-0 burst awaits its first beat
  logic [TS_PW-1:0]            ts_wp_q;
  logic [TS_PW-1:0]            ts_rp_q;
  logic [ TS_N-1:0][LAT_W-1:0] age_q;  // cycles since each entry's AR handshake

  assign ar_c0 = arvalid && arready && (arid == AXI_ID_W'(RS_COPY0));
  assign r_c0 = rvalid && rready && (rid == AXI_ID_W'(RS_COPY0));
  assign r_first = r_c0 && r_first_q;
  // Every first beat is a sample. A burst whose first beat follows another beat at once may have
  // waited behind it on R: that wait is not memory latency, so such a sample bounds the
  // latency from above only, and it may lower the measured latency but never raise it
  // (counted as a rise it would raise the allowance, so the reads outstanding, so the wait).
  assign smp_idle = !r_any_q;
  // A burst that awaits its first beat while R carries no beat waits for the memory alone, so
  // its age is a lower bound of the memory's latency: it raises the measured latency while the
  // burst waits, before its data arrive. The entries never fill (copy 0's reorder-buffer cap
  // is below AXI_MAX_RD), so equal pointers mean none is outstanding.
  assign r_wait = !(rvalid && rready) && (ts_wp_q != ts_rp_q);

  function automatic logic [TS_PW-1:0] ts_next(input logic [TS_PW-1:0] p);
    return (int'(p) == TS_N - 1) ? '0 : p + TS_PW'(1);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      r_first_q <= 1'b1;
      r_any_q   <= 1'b0;
      ts_wp_q   <= '0;
      ts_rp_q   <= '0;
    end else begin
      r_any_q <= rvalid && rready;
      if (r_c0) r_first_q <= rlast;
      if (ar_c0) ts_wp_q <= ts_next(ts_wp_q);
      if (r_first) ts_rp_q <= ts_next(ts_rp_q);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TS_N; i++) begin
      if (ar_c0 && ts_wp_q == TS_PW'(i)) age_q[i] <= LAT_W'(1);
      else if (age_q[i] != LAT_W'(CAP_LAT)) age_q[i] <= age_q[i] + LAT_W'(1);
    end
  end

  // Measured latency, one registered step per sample or wait cycle: a sample after an idle R
  // cycle is the memory's latency and replaces it (up or down); a sample after a beat replaces
  // it only when lower, so while R is saturated a faster memory still lowers it, burst by burst;
  // the age of a burst waiting with R idle replaces it when higher, so a slower memory raises
  // it cycle by cycle from the first burst that waits longer. Reset to 0.
  logic             smp_q;  // a first beat one cycle ago: x is its sample
  logic             smp_idle_q;
  logic             wait_q;  // a wait cycle one cycle ago: x is the waiting burst's age
  logic [LAT_W-1:0] smp_x_q;  // the sample or the age, cycles
  logic [LAT_W-1:0] lat_meas_q;  // measured latency, cycles
  logic [LAT_W-1:0] lat_q;  // the same, one cycle later (PACE_STATUS.LAT)
  logic             lat_take;

  always_ff @(posedge clk) begin
    if (rst) begin
      smp_q  <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      smp_q  <= r_first;
      wait_q <= r_wait;
    end
  end

  // The head entry is the burst whose first beat comes next: at a first beat its sample, in a
  // wait cycle the waiting burst's age (r_first and r_wait never hold together).
  always_ff @(posedge clk) begin
    if (r_first || r_wait) begin
      smp_idle_q <= smp_idle;
      smp_x_q    <= age_q[ts_rp_q];
    end
  end

  assign lat_take = smp_q ? (smp_idle_q || smp_x_q < lat_meas_q) : (wait_q && smp_x_q > lat_meas_q);

  always_ff @(posedge clk) begin
    if (rst) lat_meas_q <= '0;
    else if (lat_take) lat_meas_q <= smp_x_q;
  end

  always_ff @(posedge clk) begin
    if (rst) lat_q <= '0;
    else lat_q <= lat_meas_q;
  end

  // ---------------------------------------------------------------- allowance in use
  logic            fixed_q;
  logic [AL_W-1:0] fixed_bytes_q;  // PACE_CTRL.BYTES capped
  logic [AL_W-1:0] allow_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      fixed_q       <= 1'b0;
      fixed_bytes_q <= '0;
      allow_q       <= '0;
    end else begin
      fixed_q       <= pace_fixed;
      fixed_bytes_q <= (pace_fixed_bytes > AL_W'(CAP)) ? AL_W'(CAP) : pace_fixed_bytes;
      allow_q       <= fixed_q ? fixed_bytes_q : AL_W'({lat_q, BEAT_LG'(0)});
    end
  end

  assign pace_allow = allow_q;
  assign pace_lat   = ers_reg_pkg::PACE_LAT_W'(lat_q);

  // ---------------------------------------------------------------- limits per job slot
  // The K part is formed from the announcement (registered), the limit in use one cycle later
  // from it and the allowance; the slot counts as announced from then on.
  logic                        ord_v_q;
  logic [ JOB_W-1:0]           ord_slot_q;
  logic [  PC_W-1:0]           ord_lim_q;
  logic [  PI_W-1:0]           ord_pi;
  logic [ CWB_W-1:0]           ord_bytes;  // input bytes of one codeword of the announced job
  logic [  PC_W-1:0]           ord_lim;  // its K part
  logic [       1:0]           ord_lim_frac_unused;  // quarters of a byte: dropped
  logic [ CNT_W-1:0]           ord_nk;  // n-k of the announced job's profile
  logic [  PC_W-1:0]           ord_extra;  // its bytes for the iterations past NK_BASE
  logic [  PC_W-1:0]           ord_extra_q;
  logic [N_JOBS-1:0][PC_W-1:0] klim_q;  // K part of the limit of the job of each slot
  logic [N_JOBS-1:0][PC_W-1:0] lim_q;  // limit in use: K part plus the allowance
  logic [N_JOBS-1:0]           kn_k_q;  // the slot's K part is written
  logic [N_JOBS-1:0]           known_q;  // the slot's job is announced and has a limit

  assign ord_pi = (int'(ord_prof) < N_PROFILES) ? PI_W'(ord_prof) : '0;
  assign ord_bytes = ord_encode ? prof_msg_bytes[ord_pi] : prof_cw_bytes[ord_pi];
  assign {ord_lim, ord_lim_frac_unused} = ord_rebuild ?
      (PC_W + 2)'(ord_bytes) * (PC_W + 2)'(PACE_KX4_RBD) :
      (PC_W + 2)'(ord_bytes) * (PC_W + 2)'(PACE_KX4);
  assign ord_nk = prof_nk[ord_pi];
  // Registered apart from the K part and added when the slot's K part is written, so that the
  // announcement cycle holds one constant multiply and no second adder.
  assign ord_extra = (!ord_encode && int'(ord_nk) > NK_BASE) ?
      PC_W'(ord_nk - CNT_W'(NK_BASE)) << BEAT_LG : '0;

  always_ff @(posedge clk) begin
    if (rst) ord_v_q <= 1'b0;
    else ord_v_q <= ord_fire;
  end

  always_ff @(posedge clk) begin
    if (ord_fire) begin
      ord_slot_q  <= ord_slot;
      ord_lim_q   <= ord_lim;
      ord_extra_q <= ord_extra;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      kn_k_q  <= '0;
      known_q <= '0;
    end else begin
      for (int j = 0; j < N_JOBS; j++) begin
        if (out_done_valid && out_done_slot == JOB_W'(j)) begin
          kn_k_q[j]  <= 1'b0;
          known_q[j] <= 1'b0;
        end else begin
          if (ord_v_q && ord_slot_q == JOB_W'(j)) kn_k_q[j] <= 1'b1;
          known_q[j] <= kn_k_q[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      if (ord_v_q && ord_slot_q == JOB_W'(j)) klim_q[j] <= ord_lim_q + ord_extra_q;
      lim_q[j] <= klim_q[j] + PC_W'(allow_q);
    end
  end

  // ---------------------------------------------------------------- exact count
  logic [  N_JOBS-1:0]           pace_clr;  // the slot's copy-0 read command: its job dispatched
  logic                          inc_v_q;  // a copy-0 burst was granted one cycle ago
  logic                          inc_v2_q;  // two cycles ago
  logic [   JOB_W-1:0]           inc_slot_q;
  logic [    PB_W-1:0]           inc_q;
  logic                          dec1_v_q;  // a data W beat was taken one cycle ago
  logic [   JOB_W-1:0]           dec1_slot_q;
  logic [AXI_DW/8-1:0]           dec1_strb_q;
  logic                          dec_v_q;  // two cycles ago: its strobed bytes counted
  logic [   JOB_W-1:0]           dec_slot_q;
  logic [    SB_W-1:0]           dec_q;
  logic [  N_JOBS-1:0][PC_W-1:0] cnt_q;  // bytes of the slot between scheduler and write port
  logic [    PC_W-1:0]           sum_q;  // the sum over the slots
  logic [    PC_W-1:0]           lim_sel;  // limit of the job being read
  logic                          pace_full;  // the sum reaches the limit of the job being read

  always_comb begin
    for (int j = 0; j < N_JOBS; j++) pace_clr[j] = c0_cmd && (c0_cmd_slot == JOB_W'(j));
  end

  function automatic logic [SB_W-1:0] popcount(input logic [AXI_DW/8-1:0] m);
    logic [SB_W-1:0] n;
    n = '0;
    for (int i = 0; i < AXI_DW / 8; i++) n = n + SB_W'(m[i]);
    return n;
  endfunction

  // Step 1: the granted burst's bytes; the data W beat's strobes. Step 2: its strobed bytes.
  always_ff @(posedge clk) begin
    if (rst) begin
      inc_v_q  <= 1'b0;
      inc_v2_q <= 1'b0;
      dec1_v_q <= 1'b0;
      dec_v_q  <= 1'b0;
    end else begin
      inc_v_q  <= (c0_bytes != '0);
      inc_v2_q <= inc_v_q;
      dec1_v_q <= data_w;
      dec_v_q  <= dec1_v_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c0_bytes != '0) begin
      inc_slot_q <= c0_slot;
      inc_q      <= c0_bytes;
    end
    if (data_w) begin
      dec1_slot_q <= data_w_slot;
      dec1_strb_q <= wstrb;
    end
    if (dec1_v_q) begin
      dec_slot_q <= dec1_slot_q;
      dec_q      <= popcount(dec1_strb_q);
    end
  end

  // Step 3: the slots' counts, never below zero, cleared at dispatch, zero while failed.
  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      logic [PC_W:0] up;
      logic [PC_W:0] nx;
      up = {1'b0, cnt_q[j]} + ((inc_v_q && inc_slot_q == JOB_W'(j)) ? (PC_W + 1)'(inc_q) : '0);
      nx = up - ((dec_v_q && dec_slot_q == JOB_W'(j)) ? (PC_W + 1)'(dec_q) : '0);
      if (rst || pace_clr[j] || failed[j]) cnt_q[j] <= '0;
      else cnt_q[j] <= nx[PC_W] ? '0 : nx[PC_W-1:0];
    end
  end

  // Step 4: the sum over the slots. Grants stop at the limit, so the sum stays below the
  // largest limit plus one burst, which the width holds (checked at elaboration above).
  always_ff @(posedge clk) begin
    logic [PC_W-1:0] acc;
    acc = '0;
    for (int j = 0; j < N_JOBS; j++) acc = acc + cnt_q[j];
    if (rst) sum_q <= '0;
    else sum_q <= acc;
  end

  assign lim_sel   = lim_q[c0_slot];
  assign pace_full = (sum_q >= lim_sel);
  assign pace_hold = pace_full || !known_q[c0_slot] || inc_v_q || inc_v2_q;
endmodule
