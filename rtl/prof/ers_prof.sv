// ers_prof: profile unit. Profile table of N_PROFILES code profiles (field, n, k, fcr, punctured
// count) with their registers, the per-profile constants of ers_prof_if and the profile lock.
// A field write makes the profile invalid; COMMIT checks the fields and queues the profile for
// the constant engines (ers_prof_eng, ers_prof_gen), which serve one profile at a time, lowest
// index first; the state is PS_COMPUTING until every constant is written, then PS_VALID. The
// shipped profiles reset to PS_COMPUTING and are computed by the same engines after reset.
// Lock: use counts raised by acq_valid and lowered by rel_valid (both in one cycle allowed); a
// write to a profile with a nonzero use count, in PS_COMPUTING, or acquired in the same cycle is
// refused (err, err_locked pulse). A failed commit leaves the profile PS_INVALID, is answered
// without error and pulses err_bad. A write to STATE (read-only) of an unlocked profile is
// ignored and answered without error.
// Latency: a register access is answered two cycles after req rises (the first cycle decodes
// the address and checks the fields); a commit takes about 300 cycles (P = 16, T_MAX = 16) to
// PS_VALID when the engines are free.
// Outputs: every table entry is a register, written only while its profile is computing.
module ers_prof #(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input  logic              clk,
    input  logic              rst,
    // register bus (profile range)
           ers_regbus_if.unit bus,
    // profile table, constants and lock
           ers_prof_if.prof   prof,
    // error causes: one-cycle pulses
    output logic              err_locked,
    output logic              err_bad
);
  import ers_pkg::*;
  import ers_reg_pkg::*;

  localparam int L = 2 * T_MAX + 1;
  localparam int IW = $clog2(((P > L) ? P : L));
  localparam int GIW = $clog2(L);
  localparam int USE_W = 8;
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  // Shipped codes: the reference documents' RS(255,239) and RS(528,514) where T_MAX allows them
  // (n-k = 16 and 14), else n-k = 2*T_MAX (boot: RS(255,247), RS(528,520)).
  localparam int SHIP_NK0 = (2 * T_MAX < 16) ? 2 * T_MAX : 16;
  localparam int SHIP_NK1 = (2 * T_MAX < 14) ? 2 * T_MAX : 14;

  if (N_PROFILES < 2 || N_PROFILES > (1 << PROF_W)) begin : g_bad_param0
    $fatal(1, "ers_prof: N_PROFILES must be from 2 to %0d", 1 << PROF_W);
  end
  if (T_MAX < 2 || 2 * T_MAX >= (1 << CNT_W)) begin : g_bad_param1
    $fatal(1, "ers_prof: T_MAX out of range");
  end
  // The interface must carry the unit's sizes: a unit elaborated on its own takes its interface
  // port at the default parameters, which would silently drop lanes or profiles of the tables.
  if (prof.P != P || prof.T_MAX != T_MAX || prof.N_PROFILES != N_PROFILES) begin : g_bad_param2
    $fatal(1, "ers_prof: prof must have the unit's P, T_MAX and N_PROFILES");
  end

  function automatic prof_cfg_t ship_cfg(input int p);
    prof_cfg_t c;
    c = '0;
    if (p == 0) begin
      c.field = FIELD_GF8;
      c.n = N_W'(255);
      c.k = N_W'(255 - SHIP_NK0);
    end else if (p == 1) begin
      c.field = FIELD_GF10;
      c.n = N_W'(528);
      c.k = N_W'(528 - SHIP_NK1);
    end
    return c;
  endfunction

  function automatic logic [31:0] wmerge(input logic [31:0] old, input logic [31:0] wd,
                                         input logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return (old & ~m) | (wd & m);
  endfunction

  // ---------------------------------------------------------------- profile state
  prof_cfg_t   [N_PROFILES-1:0]            cfg_q;
  prof_state_e [N_PROFILES-1:0]            state_q;
  logic        [N_PROFILES-1:0]            pend_q;  // committed, waiting for or in the engines
  logic        [N_PROFILES-1:0][USE_W-1:0] use_q;

  // ---------------------------------------------------------------- register access decode
  logic                                    acc_now;  // request answered at this edge
  logic                                    bus_ph_q;  // request decoded, answered next cycle
  logic                                    chk_q;  // commit check of the addressed profile
  logic        [           6:0]            pidx;
  logic        [      PI_W-1:0]            pi;
  logic        [           4:0]            off;
  logic                                    in_range;
  logic                                    off_mapped;
  logic                                    locked;
  logic                                    wr_field;  // accepted write of a staged field
  logic                                    wr_commit;  // accepted write of COMMIT with bit 0
  logic                                    commit_ok;
  logic                                    refuse_lock;
  logic                                    refuse_map;
  logic                                    ack_q;
  logic        [          31:0]            rdata_q;
  logic                                    err_q;
  logic        [          31:0]            rd_mux;
  logic        [       N_W-1:0]            wval;

  assign acc_now = bus.req && bus_ph_q;
  assign pidx = bus.addr[11:5];
  assign pi = PI_W'(pidx);
  assign off = {bus.addr[4:2], 2'b00};  // byte lanes 1:0 select bytes, not registers
  assign in_range = (bus.addr[15:12] == RANGE_PROF[15:12]) && (pidx < 7'(N_PROFILES));
  assign off_mapped = (off == P_FIELD) || (off == P_N) || (off == P_K) || (off == P_FCR) ||
      (off == P_PUNCT) || (off == P_COMMIT) || (off == P_STATE);
  assign locked = (use_q[pi] != '0) || (state_q[pi] == PS_COMPUTING) ||
      (prof.acq_valid && (prof.acq_prof == PROF_W'(pi)));

  assign refuse_map = acc_now && !(in_range && off_mapped);
  assign refuse_lock = acc_now && bus.we && in_range && off_mapped && locked;
  assign wr_field = acc_now && bus.we && in_range && !locked &&
      ((off == P_FIELD) || (off == P_N) || (off == P_K) || (off == P_FCR) || (off == P_PUNCT));
  assign wr_commit = acc_now && bus.we && in_range && !locked && (off == P_COMMIT) &&
      bus.wstrb[0] && bus.wdata[0];

  // Commit check on the staged fields: n <= 2^m-1, 2 <= n-k <= 2*T_MAX, p < n-k, k >= 1.
  logic [N_W:0] nk_full;
  assign nk_full = {1'b0, cfg_q[pi].n} - {1'b0, cfg_q[pi].k};
  assign commit_ok = ((cfg_q[pi].field == FIELD_GF10) || (cfg_q[pi].n <= N_W'(255))) &&
      !nk_full[N_W] && (nk_full >= (N_W + 1)'(2)) && (nk_full <= (N_W + 1)'(2 * T_MAX)) &&
      ((N_W + 1)'(cfg_q[pi].punct) < nk_full) && (cfg_q[pi].k != '0);

  always_comb begin
    rd_mux = '0;
    unique case (off)
      P_FIELD: rd_mux[0] = cfg_q[pi].field;
      P_N: rd_mux[N_W-1:0] = cfg_q[pi].n;
      P_K: rd_mux[N_W-1:0] = cfg_q[pi].k;
      P_FCR: rd_mux[N_W-1:0] = cfg_q[pi].fcr;
      P_PUNCT: rd_mux[CNT_W-1:0] = cfg_q[pi].punct;
      P_STATE: begin
        rd_mux[1:0] = state_q[pi];
        rd_mux[8] = (use_q[pi] != '0);
        rd_mux[23:16] = use_q[pi];
      end
      default: ;
    endcase
  end

  // Written value of the addressed field (byte strobes applied to its current value).
  assign wval = N_W'(wmerge(rd_mux, bus.wdata, bus.wstrb));

  always_ff @(posedge clk) begin
    if (rst) begin
      bus_ph_q <= 1'b0;
      ack_q <= 1'b0;
      err_q <= 1'b0;
      err_locked <= 1'b0;
      err_bad <= 1'b0;
    end else begin
      bus_ph_q <= bus.req && !bus_ph_q && !ack_q;
      ack_q <= acc_now;
      err_q <= refuse_map || refuse_lock;
      err_locked <= refuse_lock;
      err_bad <= wr_commit && !chk_q;
    end
  end

  // The fields cannot change between the decode cycle and the answer: one access at a time.
  always_ff @(posedge clk) begin
    if (!bus_ph_q) chk_q <= commit_ok;
  end

  always_ff @(posedge clk) begin
    if (acc_now) rdata_q <= (bus.we || !in_range || !off_mapped) ? '0 : rd_mux;
  end

  assign bus.ack   = ack_q;
  assign bus.rdata = rdata_q;
  assign bus.err   = err_q;

  // ---------------------------------------------------------------- engines
  logic eng_busy;
  logic eng_start;
  logic eng_active_q;
  logic eng_done;
  logic [PI_W-1:0] eng_p_q;
  logic [PI_W-1:0] pick;
  logic gen_start;
  logic gen_busy;
  sym_t a_fcr;
  logic int_wr;
  logic [CNT_W-1:0] e_nk;
  logic [4:0] e_pad;
  logic [BEAT_W-1:0] e_beats;
  logic [BEAT_W-1:0] e_enc_beats;
  logic [CWB_W-1:0] e_cw_bytes;
  logic [CWB_W-1:0] e_msg_bytes;
  logic [7:0] e_bmp_bytes;
  logic wr_syn0;
  logic wr_synstep;
  logic wr_pos;
  logic wr_chien;
  logic wr_for0;
  logic wr_fstep;
  logic [IW-1:0] wr_idx;
  sym_t wr_data;
  logic gwr_en;
  logic [GIW-1:0] gwr_idx;
  sym_t gwr_data;

  // Lowest pending profile.
  always_comb begin
    pick = '0;
    for (int p = N_PROFILES - 1; p >= 0; p--) begin
      if (pend_q[p]) pick = PI_W'(p);
    end
  end

  assign eng_start = !eng_active_q && !eng_busy && (pend_q != '0);
  assign eng_done  = eng_active_q && !eng_busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      eng_active_q <= 1'b0;
      eng_p_q <= '0;
    end else if (eng_start) begin
      eng_active_q <= 1'b1;
      eng_p_q <= pick;
    end else if (eng_done) begin
      eng_active_q <= 1'b0;
    end
  end

  ers_prof_eng #(
      .P(P),
      .T_MAX(T_MAX)
  ) u_eng (
      .clk(clk),
      .rst(rst),
      .start(eng_start),
      .cfg(cfg_q[pick]),
      .busy(eng_busy),
      .gen_start(gen_start),
      .a_fcr(a_fcr),
      .gen_busy(gen_busy),
      .int_wr(int_wr),
      .nk(e_nk),
      .pad(e_pad),
      .beats(e_beats),
      .enc_beats(e_enc_beats),
      .cw_bytes(e_cw_bytes),
      .msg_bytes(e_msg_bytes),
      .bmp_bytes(e_bmp_bytes),
      .wr_syn0(wr_syn0),
      .wr_synstep(wr_synstep),
      .wr_pos(wr_pos),
      .wr_chien(wr_chien),
      .wr_for0(wr_for0),
      .wr_fstep(wr_fstep),
      .wr_idx(wr_idx),
      .wr_data(wr_data)
  );

  ers_prof_gen #(
      .T_MAX(T_MAX)
  ) u_gen (
      .clk(clk),
      .rst(rst),
      .start(gen_start),
      .fld(cfg_q[eng_p_q].field),
      .nk(e_nk),
      .a_fcr(a_fcr),
      .busy(gen_busy),
      .wr_en(gwr_en),
      .wr_idx(gwr_idx),
      .wr_data(gwr_data)
  );

  // ---------------------------------------------------------------- fields, state, lock
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < N_PROFILES; p++) begin
        cfg_q[p]   <= ship_cfg(p);
        state_q[p] <= (p < 2) ? PS_COMPUTING : PS_INVALID;
        pend_q[p]  <= (p < 2);
        use_q[p]   <= '0;
      end
    end else begin
      for (int p = 0; p < N_PROFILES; p++) begin
        if (wr_field && pi == PI_W'(p)) begin
          unique case (off)
            P_FIELD: cfg_q[p].field <= field_e'(wval[0]);
            P_N: cfg_q[p].n <= wval[N_W-1:0];
            P_K: cfg_q[p].k <= wval[N_W-1:0];
            P_FCR: cfg_q[p].fcr <= wval[N_W-1:0];
            default: cfg_q[p].punct <= wval[CNT_W-1:0];
          endcase
          state_q[p] <= PS_INVALID;
        end else if (wr_commit && pi == PI_W'(p)) begin
          state_q[p] <= chk_q ? PS_COMPUTING : PS_INVALID;
          pend_q[p]  <= chk_q;
        end else if (eng_done && eng_p_q == PI_W'(p)) begin
          state_q[p] <= PS_VALID;
          pend_q[p]  <= 1'b0;
        end
        use_q[p] <= use_q[p] + USE_W'(prof.acq_valid && prof.acq_prof == PROF_W'(p)) -
            USE_W'(prof.rel_valid && prof.rel_prof == PROF_W'(p));
      end
    end
  end

  // ---------------------------------------------------------------- constant tables
  logic [N_PROFILES-1:0][CNT_W-1:0] nk_q;
  logic [N_PROFILES-1:0][4:0] pad_q;
  logic [N_PROFILES-1:0][BEAT_W-1:0] beats_q;
  logic [N_PROFILES-1:0][BEAT_W-1:0] enc_beats_q;
  logic [N_PROFILES-1:0][CWB_W-1:0] cw_bytes_q;
  logic [N_PROFILES-1:0][CWB_W-1:0] msg_bytes_q;
  logic [N_PROFILES-1:0][7:0] bmp_bytes_q;
  logic [N_PROFILES-1:0][P-1:0][SYM_W-1:0] syn_scale0_q;
  logic [N_PROFILES-1:0][SYM_W-1:0] syn_step_q;
  logic [N_PROFILES-1:0][SYM_W-1:0] pos_top_q;
  logic [N_PROFILES-1:0][2*T_MAX:0][SYM_W-1:0] chien_off_q;
  logic [N_PROFILES-1:0][P-1:0][SYM_W-1:0] forney0_q;
  logic [N_PROFILES-1:0][SYM_W-1:0] forney_step_q;
  logic [N_PROFILES-1:0][2*T_MAX:0][SYM_W-1:0] gen_q;

  always_ff @(posedge clk) begin
    if (int_wr) begin
      nk_q[eng_p_q] <= e_nk;
      pad_q[eng_p_q] <= e_pad;
      beats_q[eng_p_q] <= e_beats;
      enc_beats_q[eng_p_q] <= e_enc_beats;
      cw_bytes_q[eng_p_q] <= e_cw_bytes;
      msg_bytes_q[eng_p_q] <= e_msg_bytes;
      bmp_bytes_q[eng_p_q] <= e_bmp_bytes;
    end
    if (wr_syn0) syn_scale0_q[eng_p_q][wr_idx] <= wr_data;
    if (wr_synstep) syn_step_q[eng_p_q] <= wr_data;
    if (wr_pos) pos_top_q[eng_p_q] <= wr_data;
    if (wr_chien) chien_off_q[eng_p_q][wr_idx] <= wr_data;
    if (wr_for0) forney0_q[eng_p_q][wr_idx] <= wr_data;
    if (wr_fstep) forney_step_q[eng_p_q] <= wr_data;
    if (gwr_en) gen_q[eng_p_q][gwr_idx] <= gwr_data;
  end

  assign prof.state = state_q;
  assign prof.cfg = cfg_q;
  assign prof.nk = nk_q;
  assign prof.pad = pad_q;
  assign prof.beats = beats_q;
  assign prof.enc_beats = enc_beats_q;
  assign prof.cw_bytes = cw_bytes_q;
  assign prof.msg_bytes = msg_bytes_q;
  assign prof.bmp_bytes = bmp_bytes_q;
  assign prof.syn_scale0 = syn_scale0_q;
  assign prof.syn_step = syn_step_q;
  assign prof.pos_top = pos_top_q;
  assign prof.chien_off = chien_off_q;
  assign prof.forney0 = forney0_q;
  assign prof.forney_step = forney_step_q;
  assign prof.gen = gen_q;
endmodule
