// ers_dbg_regs: register answer of the monitor range and the debug window.
// Holds the monitor's control registers (snapshot, trace, injection, halt and parity injection
// control), the snapshot count and the trace drop count, and reads the counter snapshots (the
// word at the bus address, selected by ers_dbg from the counters it has), the trace RAM (one
// RAM read through the trace block), the halt snapshot and the profile constants (read by
// ers_dbg_pconst). Writes take effect at the edge of the request's first cycle; reads register
// their candidates in the next cycle and answer one cycle later; a trace read answers one cycle
// after its RAM data. Self-clearing bits (snapshot, trace clear, resume, PAR_INJ.ARM) give
// one-cycle pulses; the parity injection broadcast (par_inj) carries its load pulse in the cycle
// after the write, with the fields written. The arm bits clear when injection or halt fires (a
// write in the same cycle wins).
// Latency: ack one cycle after req for a write, two for a register or snapshot read, three for
// a profile constant, three or more for a trace read.
// Handshake: ers_regbus_if (req held until the one-cycle ack).
module ers_dbg_regs
  import ers_pkg::*;
  import ers_reg_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int TRACE_DEPTH = 1024,
    localparam int NS = 2 * T_MAX,
    localparam int TA_W = $clog2(TRACE_DEPTH)
) (
    input  logic                                         clk,
    input  logic                                         rst,
    // register bus (monitor range and debug window)
           ers_regbus_if.unit                            bus,
    // counters
    output logic                                         snap,
    input  logic              [         31:0]            cnt_rdata,      // at bus.addr
    // trace control and status
    output logic                                         trc_enable,
    output logic                                         trc_stop_full,
    output logic                                         trc_trig_unc,
    output logic              [          7:0]            trc_mask,
    output logic              [         15:0]            trc_post,
    output logic                                         trc_clear,
    input  logic              [     TA_W-1:0]            trc_wr_ptr,
    input  logic                                         trc_wrapped,
    input  logic                                         trc_stopped,
    input  logic                                         trc_triggered,
    input  logic              [          3:0]            trc_drop_n,
    input  logic              [ DBG_TS_W-1:0]            timestamp,
    output logic                                         trc_rd_req,
    output logic              [     TA_W-1:0]            trc_rd_idx,
    input  logic                                         trc_rd_ack,
    input  logic              [DBG_TRC_W-1:0]            trc_rd_data,
    // injection control
    output logic                                         inj_arm,
    output logic                                         inj_every,
    output logic                                         inj_by_tag,
    output logic                                         inj_by_index,
    output logic                                         inj_erase,
    output logic              [    TAG_W-1:0]            inj_tag,
    output logic              [ CW_IDX_W-1:0]            inj_index,
    output logic              [   BEAT_W-1:0]            inj_beat,
    output logic              [        P-1:0]            inj_lanes,
    output logic              [    SYM_W-1:0]            inj_sym,
    input  logic                                         inj_fired,
    // parity injection broadcast to every RAM wrapper
    output ers_pkg::par_inj_t                            par_inj,
    // halt control, status and snapshot
    output logic                                         halt_arm,
    output logic                                         halt_any,
    output logic                                         halt_resume,
    input  logic                                         halt_trigger,
    input  logic                                         halted,
    input  logic                                         snap_valid,
    input  logic                                         snap_match,
    input  logic              [       NS-1:0][SYM_W-1:0] s_synd,
    input  logic              [       NS-1:0][SYM_W-1:0] s_tsyn,
    input  logic              [         NS:0][SYM_W-1:0] s_gamma,
    input  logic              [      T_MAX:0][SYM_W-1:0] s_sigma,
    input  logic              [       NS-1:0][SYM_W-1:0] s_omega,
    input  logic              [         31:0]            s_ctx_word,     // HALT_CTX
    input  logic              [         31:0]            s_tag_word,     // HALT_TAG
    input  logic              [         31:0]            s_dec_word,     // HALT_DEC
    input  logic              [         31:0]            s_era_word,     // HALT_ERA
    // profile constants: address decode and the read two edges after the address
    input  logic                                         pc_hit,
    input  logic              [         31:0]            pc_rdata
);
  localparam logic [11:0] OFF_CNT_LO = 12'h400;
  localparam logic [11:0] OFF_CNT_HI = 12'h800;
  localparam int N_BLK = 5;  // snapshot blocks: synd, tsyn, gamma, sigma, omega

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,  // candidates registered, answer next
    ST_TRACE,  // waiting for the trace RAM
    ST_PCONST,  // profile constant: second stage of its read multiplexer
    ST_ACK,
    ST_DONE  // ack given, wait for req to fall
  } acc_state_e;

  acc_state_e state;
  logic acc;  // first cycle of a request
  logic [11:0] off;
  logic [31:0] wmask;
  logic [31:0] old_img;
  logic [31:0] wval;
  logic wr;
  logic mon_hit;  // a listed monitor register
  logic cnt_hit;
  logic trc_hit;
  logic blk_hit;
  logic [31:0] reg_rdata;
  logic [2:0] blk;
  logic [5:0] blk_j;
  logic [31:0] cnt_q;
  logic [31:0] reg_q;
  logic [31:0] blk_q;
  logic [2:0] rsel_q;  // 0 register, 1 counter, 2 snapshot block, 3 trace, 4 constant
  logic [1:0] tword_q;
  logic [31:0] rdata_d;
  logic err_d;
  logic [31:0] snap_count;
  logic [31:0] trc_drops;
  logic [31:0] trc_drops_sum;
  logic pinj_load;  // ARM written as 1: the broadcast's load pulse
  par_ram_e pinj_ram;
  logic pinj_all;
  logic [PAR_CNT_W-1:0] pinj_count;

  assign acc = bus.req && (state == ST_IDLE);
  assign off = bus.addr[11:0];
  assign wmask = {{8{bus.wstrb[3]}}, {8{bus.wstrb[2]}}, {8{bus.wstrb[1]}}, {8{bus.wstrb[0]}}};
  assign wval = (old_img & ~wmask) | (bus.wdata & wmask);
  assign wr = acc && bus.we && !bus.addr[15];

  // ---------------------------------------------------------------- decode
  assign cnt_hit = !bus.addr[15] && (off >= OFF_CNT_LO) && (off < OFF_CNT_HI);
  assign trc_hit = bus.addr[15] && !bus.addr[14] && ({6'd0, bus.addr[13:4]} < 16'(TRACE_DEPTH));
  assign blk = bus.addr[10:8];
  assign blk_j = bus.addr[7:2];
  assign blk_hit = bus.addr[15:14] == 2'b11 && bus.addr[13:11] == '0 && blk < 3'(N_BLK);

  always_comb begin
    mon_hit   = !bus.addr[15];
    reg_rdata = '0;
    old_img   = '0;
    unique case ({
      4'h3, off
    })
      R_MON_CTRL: reg_rdata = '0;
      R_MON_SNAP_COUNT: reg_rdata = snap_count;
      R_TIMESTAMP: reg_rdata = timestamp;
      R_TRC_CTRL: reg_rdata = {8'd0, trc_mask, 13'd0, trc_trig_unc, trc_stop_full, trc_enable};
      R_TRC_CLEAR: reg_rdata = '0;
      R_TRC_POST: reg_rdata = {16'd0, trc_post};
      R_TRC_STATUS: reg_rdata = {13'd0, trc_triggered, trc_stopped, trc_wrapped, 16'(trc_wr_ptr)};
      R_TRC_DROPS: reg_rdata = trc_drops;
      R_INJ_CTRL: reg_rdata = {27'd0, inj_erase, inj_by_index, inj_by_tag, inj_every, inj_arm};
      R_INJ_TAG: reg_rdata = 32'(inj_tag);
      R_INJ_INDEX: reg_rdata = 32'(inj_index);
      R_INJ_BEAT: reg_rdata = 32'(inj_beat);
      R_INJ_LANES: reg_rdata = 32'(inj_lanes);
      R_INJ_SYM: reg_rdata = 32'(inj_sym);
      R_HALT_CTRL: reg_rdata = {30'd0, halt_any, halt_arm};
      R_HALT_RESUME: reg_rdata = '0;
      R_HALT_STATUS: reg_rdata = {29'd0, snap_match, snap_valid, halted};
      R_HALT_CTX: reg_rdata = s_ctx_word;
      R_HALT_TAG: reg_rdata = s_tag_word;
      R_HALT_DEC: reg_rdata = s_dec_word;
      R_HALT_ERA: reg_rdata = s_era_word;
      R_PAR_INJ: reg_rdata = {8'd0, pinj_count, 7'd0, pinj_all, 4'd0, pinj_ram};
      default: mon_hit = 1'b0;
    endcase
    old_img = reg_rdata;
  end

  // ---------------------------------------------------------------- control registers
  always_ff @(posedge clk) begin
    if (rst) begin
      trc_enable <= 1'b0;
      trc_stop_full <= 1'b0;
      trc_trig_unc <= 1'b0;
      trc_mask <= TRC_CTRL_RESET[TRC_MASK_LSB+:8];
      trc_post <= '0;
      inj_every <= 1'b0;
      inj_by_tag <= 1'b0;
      inj_by_index <= 1'b0;
      inj_erase <= 1'b0;
      inj_tag <= '0;
      inj_index <= '0;
      inj_beat <= '0;
      inj_lanes <= '0;
      inj_sym <= '0;
      halt_any <= 1'b0;
      pinj_ram <= PAR_ROB;
      pinj_all <= 1'b0;
      pinj_count <= '0;
    end else if (wr) begin
      unique case ({
        4'h3, off
      })
        R_TRC_CTRL: begin
          trc_enable <= wval[TRC_ENABLE_BIT];
          trc_stop_full <= wval[TRC_STOP_FULL_BIT];
          trc_trig_unc <= wval[TRC_TRIG_UNC_BIT];
          trc_mask <= wval[TRC_MASK_LSB+:8];
        end
        R_TRC_POST: trc_post <= wval[15:0];
        R_INJ_CTRL: begin
          inj_every <= wval[INJ_EVERY_BIT];
          inj_by_tag <= wval[INJ_BY_TAG_BIT];
          inj_by_index <= wval[INJ_BY_INDEX_BIT];
          inj_erase <= wval[INJ_ERASE_BIT];
        end
        R_INJ_TAG: inj_tag <= wval[TAG_W-1:0];
        R_INJ_INDEX: inj_index <= wval[CW_IDX_W-1:0];
        R_INJ_BEAT: inj_beat <= wval[BEAT_W-1:0];
        R_INJ_LANES: inj_lanes <= wval[P-1:0];
        R_INJ_SYM: inj_sym <= wval[SYM_W-1:0];
        R_HALT_CTRL: halt_any <= wval[HALT_ANY_BIT];
        R_PAR_INJ: begin
          pinj_ram   <= par_ram_e'(wval[PINJ_RAM_LSB+:PAR_RAM_W]);
          pinj_all   <= wval[PINJ_ALL_BIT];
          pinj_count <= wval[PINJ_COUNT_LSB+:PAR_CNT_W];
        end
        default: ;
      endcase
    end
  end

  // Arm bits: a write wins over the clear by the event in the same cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      inj_arm  <= 1'b0;
      halt_arm <= 1'b0;
    end else begin
      if (wr && {4'h3, off} == R_INJ_CTRL) inj_arm <= wval[INJ_ARM_BIT];
      else if (inj_fired && !inj_every) inj_arm <= 1'b0;
      if (wr && {4'h3, off} == R_HALT_CTRL) halt_arm <= wval[HALT_ARM_BIT];
      else if (halt_trigger) halt_arm <= 1'b0;
    end
  end

  // Self-clearing bits.
  always_ff @(posedge clk) begin
    if (rst) begin
      snap <= 1'b0;
      trc_clear <= 1'b0;
      halt_resume <= 1'b0;
      pinj_load <= 1'b0;
    end else begin
      snap <= wr && {4'h3, off} == R_MON_CTRL && bus.wstrb[0] && bus.wdata[MON_SNAP_BIT];
      trc_clear <= wr && {4'h3, off} == R_TRC_CLEAR && bus.wstrb[0] && bus.wdata[TRC_CLEAR_BIT];
      halt_resume <= wr && {4'h3, off} == R_HALT_RESUME && bus.wstrb[0] &&
          bus.wdata[HALT_RESUME_BIT];
      pinj_load <= wr && {4'h3, off} == R_PAR_INJ && wval[PINJ_ARM_BIT];
    end
  end

  // Parity injection: the load pulse with the fields just written (all registers).
  assign par_inj.load  = pinj_load;
  assign par_inj.ram   = pinj_ram;
  assign par_inj.count = pinj_count;
  assign par_inj.all   = pinj_all;

  // Snapshot count and trace drops.
  assign trc_drops_sum = trc_drops + 32'(trc_drop_n);

  always_ff @(posedge clk) begin
    if (rst) begin
      snap_count <= '0;
      trc_drops  <= '0;
    end else begin
      if (snap) snap_count <= snap_count + 32'd1;
      if (trc_clear) trc_drops <= '0;
      else if (trc_drops_sum >= trc_drops) trc_drops <= trc_drops_sum;
      else trc_drops <= '1;
    end
  end

  // ---------------------------------------------------------------- read candidates
  always_ff @(posedge clk) begin
    if (acc) begin
      reg_q <= reg_rdata;
      cnt_q <= cnt_rdata;
      blk_q <= '0;
      if (snap_valid)
        unique case (blk)
          3'd0: if (blk_j < 6'(NS)) blk_q <= 32'(s_synd[blk_j]);
          3'd1: if (blk_j < 6'(NS)) blk_q <= 32'(s_tsyn[blk_j]);
          3'd2: if (blk_j <= 6'(NS)) blk_q <= 32'(s_gamma[blk_j]);
          3'd3: if (blk_j <= 6'(T_MAX)) blk_q <= 32'(s_sigma[blk_j]);
          3'd4: if (blk_j < 6'(NS)) blk_q <= 32'(s_omega[blk_j]);
          default: ;
        endcase
      rsel_q <= pc_hit ? 3'd4 : trc_hit ? 3'd3 : blk_hit ? 3'd2 : cnt_hit ? 3'd1 : 3'd0;
      tword_q <= bus.addr[3:2];
      trc_rd_idx <= TA_W'(bus.addr[13:4]);
    end
  end

  // ---------------------------------------------------------------- access sequence
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (acc) begin
            if (bus.we || !(mon_hit || cnt_hit || trc_hit || blk_hit || pc_hit)) state <= ST_ACK;
            else if (trc_hit) state <= ST_TRACE;
            else if (pc_hit) state <= ST_PCONST;
            else state <= ST_READ;
          end
        end
        ST_READ: state <= ST_ACK;
        ST_TRACE: if (trc_rd_ack) state <= ST_ACK;
        ST_PCONST: state <= ST_READ;
        ST_ACK: state <= ST_DONE;
        ST_DONE: if (!bus.req) state <= ST_IDLE;
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign trc_rd_req = (state == ST_TRACE);

  // Answer registers: error decided in the request's first cycle, data when available.
  always_ff @(posedge clk) begin
    if (acc) begin
      err_d   <= bus.addr[15] ? (bus.we || !(trc_hit || blk_hit || pc_hit)) : !(mon_hit || cnt_hit);
      rdata_d <= '0;
    end else if (state == ST_READ) begin
      rdata_d <= (rsel_q == 3'd4) ? pc_rdata : (rsel_q == 3'd2) ? blk_q :
          (rsel_q == 3'd1) ? cnt_q : reg_q;
    end else if (state == ST_TRACE && trc_rd_ack) begin
      rdata_d <= trc_rd_data[32*tword_q+:32];
    end
  end

  assign bus.ack   = (state == ST_ACK);
  assign bus.rdata = rdata_d;
  assign bus.err   = err_d;
endmodule
