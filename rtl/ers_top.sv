// ers_top: Etna-RS Reed-Solomon encode and decode engine, top level with flat ports.
// Clock domains: reg_clk (AXI4-Lite registers, interrupts) and core_clk (everything else, the
// AXI4 manager included); each reset input (active low) goes through a reset synchronizer of
// its own domain. All register traffic crosses in the register block.
// Configuration by parameters; the shipped sets are in rtl/cfg/*.f.
module ers_top #(
    parameter int P = 16,  // symbols per cycle
    parameter int T_MAX = 16,  // n-k up to 2*T_MAX
    parameter int N_QUEUES = 8,
    parameter int N_SOLVERS = 2,
    parameter int N_SLOTS = 4,  // codeword buffer slots
    parameter int AXI_DW = 128,
    parameter int AXI_MAX_RD = 16,
    parameter int AXI_MAX_WR = 8,
    parameter int N_PROFILES = 8,
    parameter int TRACE_DEPTH = 1024
) (
    // register clock domain
    input  logic                reg_clk,
    input  logic                reg_rst_n,
    // AXI4-Lite subordinate (reg_clk)
    input  logic [        15:0] s_axil_awaddr,
    input  logic [         2:0] s_axil_awprot,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [        31:0] s_axil_wdata,
    input  logic [         3:0] s_axil_wstrb,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    output logic [         1:0] s_axil_bresp,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    input  logic [        15:0] s_axil_araddr,
    input  logic [         2:0] s_axil_arprot,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    output logic [        31:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    // interrupts (reg_clk)
    output logic [N_QUEUES-1:0] irq_cq,
    output logic                irq_error,
    output logic                irq_halt,
    // core clock domain
    input  logic                core_clk,
    input  logic                core_rst_n,
    // AXI4 manager (core_clk): write address
    output logic [         3:0] m_axi_awid,
    output logic [        63:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    // AXI4 manager: write data
    output logic [  AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_DW/8-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    // AXI4 manager: write response
    input  logic [         3:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    // AXI4 manager: read address
    output logic [         3:0] m_axi_arid,
    output logic [        63:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    // AXI4 manager: read data
    input  logic [         3:0] m_axi_rid,
    input  logic [  AXI_DW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);
  import ers_pkg::*;
  import ers_reg_pkg::*;

  // ---------------------------------------------------------------- parameter checks
  if (P != 4 && P != 8 && P != 16 && P != 32) begin : g_bad_p
    $fatal(1, "ers_top: P must be 4, 8, 16 or 32");
  end
  if (T_MAX < 1 || T_MAX > 16) begin : g_bad_t
    $fatal(1, "ers_top: T_MAX must be 1..16");
  end
  if (N_QUEUES < 1 || N_QUEUES > 8) begin : g_bad_queues
    $fatal(1, "ers_top: N_QUEUES must be 1..8");
  end
  if (N_PROFILES < 1 || N_PROFILES > 8) begin : g_bad_profiles
    $fatal(1, "ers_top: N_PROFILES must be 1..8");
  end
  if (AXI_DW != 32 && AXI_DW != 64 && AXI_DW != 128 && AXI_DW != 256) begin : g_bad_dw
    $fatal(1, "ers_top: AXI_DW must be 32, 64, 128 or 256");
  end

  // ---------------------------------------------------------------- clocks and resets
  logic reg_rst;
  logic core_rst;
  logic clk;
  logic rst;

  ers_rst_sync u_reg_rst_sync (
      .clk    (reg_clk),
      .rst_in (!reg_rst_n),
      .rst_out(reg_rst)
  );

  ers_rst_sync u_core_rst_sync (
      .clk    (core_clk),
      .rst_in (!core_rst_n),
      .rst_out(core_rst)
  );

  assign clk = core_clk;
  assign rst = core_rst;

  // ---------------------------------------------------------------- interfaces
  ers_regbus_if qm_bus (
      .clk(clk),
      .rst(rst)
  );
  ers_regbus_if prof_bus (
      .clk(clk),
      .rst(rst)
  );
  ers_regbus_if dbg_bus (
      .clk(clk),
      .rst(rst)
  );

  // ---------------------------------------------------------------- register block
  logic                        eng_enable;
  logic                        eng_idle;
  logic                        eng_halted;
  logic     [N_ERR_CAUSES-1:0] err_event;
  logic                        halt_event;
  logic     [    N_QUEUES-1:0] cq_event;
  // read pacing: read-ahead allowance control (register block to data mover) and its status
  logic                        pace_fixed;
  logic     [PACE_BYTES_W-1:0] pace_fixed_bytes;
  logic     [PACE_BYTES_W-1:0] pace_allow;
  logic     [  PACE_LAT_W-1:0] pace_lat;

  // ---------------------------------------------------------------- RAM parity
  // Each unit reports the parity errors of its RAMs; the reports are numbered by par_ram_e in
  // perr, which the queue manager (job failures), the register block (PAR_CAPTURE) and the
  // monitor (counters) observe. The monitor broadcasts the parity injection to every RAM.
  par_inj_t                    par_inj;

  ers_perr_if #(
      .N(4)
  ) dm_perr (
      .clk(clk),
      .rst(rst)
  );
  ers_perr_if #(
      .N(2)
  ) cbuf_perr (
      .clk(clk),
      .rst(rst)
  );
  ers_perr_if #(
      .N(1)
  ) csee_perr (
      .clk(clk),
      .rst(rst)
  );
  ers_perr_if #(
      .N(1)
  ) qm_perr (
      .clk(clk),
      .rst(rst)
  );
  ers_perr_if #(
      .N(1)
  ) trace_perr (
      .clk(clk),
      .rst(rst)
  );
  ers_perr_if #(
      .N(N_PAR_RAMS)
  ) perr (
      .clk(clk),
      .rst(rst)
  );

  // One entry per RAM, in par_ram_e order.
  assign perr.valid = {
    trace_perr.valid, qm_perr.valid, csee_perr.valid, cbuf_perr.valid, dm_perr.valid
  };
  assign perr.addr = {trace_perr.addr, qm_perr.addr, csee_perr.addr, cbuf_perr.addr, dm_perr.addr};
  assign perr.job = {trace_perr.job, qm_perr.job, csee_perr.job, cbuf_perr.job, dm_perr.job};
  assign perr.slot = {trace_perr.slot, qm_perr.slot, csee_perr.slot, cbuf_perr.slot, dm_perr.slot};

  ers_regs #(
      .N_QUEUES   (N_QUEUES),
      .P          (P),
      .T_MAX      (T_MAX),
      .N_SOLVERS  (N_SOLVERS),
      .N_SLOTS    (N_SLOTS),
      .AXI_DW     (AXI_DW),
      .AXI_MAX_RD (AXI_MAX_RD),
      .AXI_MAX_WR (AXI_MAX_WR),
      .N_PROFILES (N_PROFILES),
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_regs (
      .reg_clk         (reg_clk),
      .reg_rst         (reg_rst),
      .core_clk        (core_clk),
      .core_rst        (core_rst),
      .perr            (perr),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .qm_bus          (qm_bus),
      .prof_bus        (prof_bus),
      .dbg_bus         (dbg_bus),
      .eng_enable      (eng_enable),
      .eng_idle        (eng_idle),
      .eng_halted      (eng_halted),
      .pace_fixed      (pace_fixed),
      .pace_fixed_bytes(pace_fixed_bytes),
      .pace_allow      (pace_allow),
      .pace_lat        (pace_lat),
      .err_event       (err_event),
      .halt_event      (halt_event),
      .cq_event        (cq_event),
      .irq_cq          (irq_cq),
      .irq_error       (irq_error),
      .irq_halt        (irq_halt)
  );

  // ---------------------------------------------------------------- datapath interfaces
  // Profile table, constants and lock (one table; the queue manager both locks and reads it).
  ers_prof_if #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) prof_tab (
      .clk(clk),
      .rst(rst)
  );

  // Read side: commands, per-stream read data, completions.
  ers_rdcmd_if rd_cmd (
      .clk(clk),
      .rst(rst)
  );
  ers_rddata_if #(
      .DW(AXI_DW)
  ) desc_rd (
      .clk(clk),
      .rst(rst)
  );
  ers_rddata_if #(
      .DW(AXI_DW)
  ) bmp_rd (
      .clk(clk),
      .rst(rst)
  );
  ers_rddata_if #(
      .DW(AXI_DW)
  ) copy0_rd (
      .clk(clk),
      .rst(rst)
  );
  ers_rddata_if #(
      .DW(AXI_DW)
  ) copy1_rd (
      .clk(clk),
      .rst(rst)
  );
  ers_rddata_if #(
      .DW(AXI_DW)
  ) copy2_rd (
      .clk(clk),
      .rst(rst)
  );
  ers_rddone_if rd_done (
      .clk(clk),
      .rst(rst)
  );

  // Write side: data, status-record and completion commands, completion bytes, completions.
  ers_wrcmd_if data_wcmd (
      .clk(clk),
      .rst(rst)
  );
  ers_wrcmd_if status_wcmd (
      .clk(clk),
      .rst(rst)
  );
  ers_wrcmd_if cpl_wcmd (
      .clk(clk),
      .rst(rst)
  );
  ers_wrdata_if #(
      .DW(AXI_DW)
  ) cpl_wdata (
      .clk(clk),
      .rst(rst)
  );
  ers_wrdone_if wr_done (
      .clk(clk),
      .rst(rst)
  );

  // Jobs: queue manager to packer, packer to output merge; per-slot failed state; merge events.
  ers_job_if qm_job (
      .clk(clk),
      .rst(rst)
  );
  ers_job_if rc_order (
      .clk(clk),
      .rst(rst)
  );
  ers_jobstat_if job_state (
      .clk(clk),
      .rst(rst)
  );
  ers_evt_if out_done (
      .clk(clk),
      .rst(rst)
  );

  // Symbol streams: packer to encoder and to the injection stage, injection stage to the decoder
  // fork, decoder fork, codeword buffer to the release gate, outputs to the merge.
  ers_sym_if #(
      .P(P)
  ) pk_dec (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) cbuf_rel (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) enc_msg (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) enc_cw (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) dec_in (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) syn_in (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) era_in (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) cbuf_in (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) csee_era (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) dec_cw (
      .clk(clk),
      .rst(rst)
  );

  // Decoder hand-offs: syndromes, solver input, locator and evaluator, errata, decisions.
  ers_synd_if #(
      .T_MAX(T_MAX)
  ) syn_out (
      .clk(clk),
      .rst(rst)
  );
  ers_synd_if #(
      .T_MAX(T_MAX)
  ) syn_era (
      .clk(clk),
      .rst(rst)
  );
  ers_synd_if #(
      .T_MAX(T_MAX)
  ) syn_rbd (
      .clk(clk),
      .rst(rst)
  );
  ers_kes_if #(
      .T_MAX(T_MAX)
  ) era_out (
      .clk(clk),
      .rst(rst)
  );
  ers_kes_if #(
      .T_MAX(T_MAX)
  ) kes_in (
      .clk(clk),
      .rst(rst)
  );
  ers_errata_if #(
      .P(P)
  ) rbd_errata (
      .clk(clk),
      .rst(rst)
  );
  ers_dec_if rbd_dec (
      .clk(clk),
      .rst(rst)
  );
  ers_loc_if #(
      .T_MAX(T_MAX)
  ) kes_loc (
      .clk(clk),
      .rst(rst)
  );
  ers_errata_if #(
      .P(P)
  ) csee_errata (
      .clk(clk),
      .rst(rst)
  );
  ers_dec_if csee_dec (
      .clk(clk),
      .rst(rst)
  );
  ers_errata_if #(
      .P(P)
  ) cbuf_errata (
      .clk(clk),
      .rst(rst)
  );
  ers_dec_if cbuf_dec (
      .clk(clk),
      .rst(rst)
  );
  ers_rec_if cw_rec (
      .clk(clk),
      .rst(rst)
  );
  // Position lists of rebuild jobs, packer to the rebuild unit; taken every cycle until the
  // rebuild unit is in place.
  ers_plist_if #(
      .NL(AXI_DW / 16)
  ) rc_plist (
      .clk(clk),
      .rst(rst)
  );

  // Queue manager state and events observed by the monitor.
  ers_qmmon_if #(
      .N_QUEUES(N_QUEUES)
  ) qm_mon (
      .clk(clk),
      .rst(rst)
  );

  // ---------------------------------------------------------------- queue manager
  logic qm_err_job;

  // Job failures of the datapath (the rebuild unit's bad position lists): none yet.
  ers_jobfail_if rbd_jobfail (
      .clk(clk),
      .rst(rst)
  );

  ers_qm #(
      .N_QUEUES  (N_QUEUES),
      .AXI_DW    (AXI_DW),
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_qm (
      .clk        (clk),
      .rst        (rst),
      .par_inj    (par_inj),
      .perr_out   (qm_perr),
      .perr       (perr),
      .jobfail    (rbd_jobfail),
      .bus        (qm_bus),
      .eng_enable (eng_enable),
      .eng_idle   (eng_idle),
      .cq_event   (cq_event),
      .err_job    (qm_err_job),
      .rdcmd      (rd_cmd),
      .desc_rd    (desc_rd),
      .rddone     (rd_done),
      .data_wcmd  (data_wcmd),
      .status_wcmd(status_wcmd),
      .cpl_wcmd   (cpl_wcmd),
      .cpl_wdata  (cpl_wdata),
      .wrdone     (wr_done),
      .out_done   (out_done),
      .job        (qm_job),
      .jobstat    (job_state),
      .rec        (cw_rec),
      .prof_lock  (prof_tab),
      .prof       (prof_tab),
      .mon        (qm_mon)
  );

  // ---------------------------------------------------------------- profile unit
  logic prof_err_locked;
  logic prof_err_bad;

  ers_prof #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_prof (
      .clk       (clk),
      .rst       (rst),
      .bus       (prof_bus),
      .prof      (prof_tab),
      .err_locked(prof_err_locked),
      .err_bad   (prof_err_bad)
  );

  // ---------------------------------------------------------------- data mover
  ers_dm #(
      .AXI_DW    (AXI_DW),
      .AXI_MAX_RD(AXI_MAX_RD),
      .AXI_MAX_WR(AXI_MAX_WR),
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_dm (
      .clk             (clk),
      .rst             (rst),
      .par_inj         (par_inj),
      .perr            (dm_perr),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .rdcmd           (rd_cmd),
      .desc_rd         (desc_rd),
      .bmp_rd          (bmp_rd),
      .copy0_rd        (copy0_rd),
      .copy1_rd        (copy1_rd),
      .copy2_rd        (copy2_rd),
      .rddone          (rd_done),
      .data_wcmd       (data_wcmd),
      .status_wcmd     (status_wcmd),
      .cpl_wcmd        (cpl_wcmd),
      .cpl_wdata       (cpl_wdata),
      .wrdone          (wr_done),
      .jobstat         (job_state),
      .order           (rc_order),
      .enc_in          (enc_cw),
      .dec_in          (dec_cw),
      .rec             (cw_rec),
      .prof            (prof_tab),
      .out_done        (out_done),
      .pace_fixed      (pace_fixed),
      .pace_fixed_bytes(pace_fixed_bytes),
      .pace_allow      (pace_allow),
      .pace_lat        (pace_lat)
  );

  // ---------------------------------------------------------------- read combiner and packer
  ers_rc #(
      .P         (P),
      .AXI_DW    (AXI_DW),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES),
      .N_SLOTS   (N_SLOTS)
  ) u_rc (
      .clk     (clk),
      .rst     (rst),
      .job     (qm_job),
      .order   (rc_order),
      .copy0_rd(copy0_rd),
      .copy1_rd(copy1_rd),
      .copy2_rd(copy2_rd),
      .bmp_rd  (bmp_rd),
      .prof    (prof_tab),
      .jobstat (job_state),
      .dec_out (pk_dec),
      .enc_out (enc_msg),
      .plist   (rc_plist)
  );

  // ---------------------------------------------------------------- encoder
  ers_enc #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_enc (
      .clk (clk),
      .rst (rst),
      .in  (enc_msg),
      .prof(prof_tab),
      .out (enc_cw)
  );

  // ---------------------------------------------------------------- decode stream fork
  // The decode stream feeds the syndrome computer, the erasure unit, the codeword buffer and the
  // Chien search's erasure-flag FIFO. Each branch is released by its own handshake, so one unit
  // may run a beat ahead of another; their readies are registers, so the fork adds one AND gate
  // to dec_in.ready, which ends at the injection stage's skid buffer (its output side).
  localparam int N_DEC_BRANCHES = 4;
  localparam int BR_SYN = 0;
  localparam int BR_ERA = 1;
  localparam int BR_CBUF = 2;
  localparam int BR_CSEE = 3;

  logic [N_DEC_BRANCHES-1:0] dec_br_valid;
  logic [N_DEC_BRANCHES-1:0] dec_br_ready;

  ers_fork #(
      .N(N_DEC_BRANCHES)
  ) u_dec_fork (
      .clk      (clk),
      .rst      (rst),
      .in_valid (dec_in.valid),
      .in_ready (dec_in.ready),
      .out_valid(dec_br_valid),
      .out_ready(dec_br_ready)
  );

  assign syn_in.valid = dec_br_valid[BR_SYN];
  assign era_in.valid = dec_br_valid[BR_ERA];
  assign cbuf_in.valid = dec_br_valid[BR_CBUF];
  assign csee_era.valid = dec_br_valid[BR_CSEE];
  assign dec_br_ready[BR_SYN] = syn_in.ready;
  assign dec_br_ready[BR_ERA] = era_in.ready;
  assign dec_br_ready[BR_CBUF] = cbuf_in.ready;
  assign dec_br_ready[BR_CSEE] = csee_era.ready;

  assign syn_in.sym = dec_in.sym;
  assign syn_in.era = dec_in.era;
  assign syn_in.lane_vld = dec_in.lane_vld;
  assign syn_in.sof = dec_in.sof;
  assign syn_in.eof = dec_in.eof;
  assign syn_in.ctx = dec_in.ctx;

  assign era_in.sym = dec_in.sym;
  assign era_in.era = dec_in.era;
  assign era_in.lane_vld = dec_in.lane_vld;
  assign era_in.sof = dec_in.sof;
  assign era_in.eof = dec_in.eof;
  assign era_in.ctx = dec_in.ctx;

  assign cbuf_in.sym = dec_in.sym;
  assign cbuf_in.era = dec_in.era;
  assign cbuf_in.lane_vld = dec_in.lane_vld;
  assign cbuf_in.sof = dec_in.sof;
  assign cbuf_in.eof = dec_in.eof;
  assign cbuf_in.ctx = dec_in.ctx;

  assign csee_era.sym = dec_in.sym;
  assign csee_era.era = dec_in.era;
  assign csee_era.lane_vld = dec_in.lane_vld;
  assign csee_era.sof = dec_in.sof;
  assign csee_era.eof = dec_in.eof;
  assign csee_era.ctx = dec_in.ctx;

  // ---------------------------------------------------------------- syndrome computer
  ers_syn #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_syn (
      .clk (clk),
      .rst (rst),
      .in  (syn_in),
      .prof(prof_tab),
      .out (syn_out)
  );

  // ---------------------------------------------------------------- syndrome fork
  // The syndromes go to the erasure unit and, plain, to the rebuild unit, which computes the
  // values of rebuild codewords from them. Both readies are registers, so the fork adds one AND
  // gate to the syndrome computer's ready.
  localparam int N_SYN_BRANCHES = 2;
  localparam int SBR_ERA = 0;
  localparam int SBR_RBD = 1;

  logic [N_SYN_BRANCHES-1:0] syn_br_valid;
  logic [N_SYN_BRANCHES-1:0] syn_br_ready;

  ers_fork #(
      .N(N_SYN_BRANCHES)
  ) u_syn_fork (
      .clk      (clk),
      .rst      (rst),
      .in_valid (syn_out.valid),
      .in_ready (syn_out.ready),
      .out_valid(syn_br_valid),
      .out_ready(syn_br_ready)
  );

  assign syn_era.valid = syn_br_valid[SBR_ERA];
  assign syn_rbd.valid = syn_br_valid[SBR_RBD];
  assign syn_br_ready[SBR_ERA] = syn_era.ready;
  assign syn_br_ready[SBR_RBD] = syn_rbd.ready;
  assign syn_era.synd = syn_out.synd;
  assign syn_era.n_era = syn_out.n_era;
  assign syn_era.ctx = syn_out.ctx;
  assign syn_rbd.synd = syn_out.synd;
  assign syn_rbd.n_era = syn_out.n_era;
  assign syn_rbd.ctx = syn_out.ctx;

  // ---------------------------------------------------------------- erasure unit
  ers_era #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_era (
      .clk (clk),
      .rst (rst),
      .in  (era_in),
      .synd(syn_era),
      .prof(prof_tab),
      .out (era_out)
  );

  // ---------------------------------------------------------------- rebuild unit
  // Every decode-path codeword passes it in stream order, its syndromes on syn and the erasure
  // unit's output on in: rebuilt codewords leave as errata rows and a decision into the buffer
  // (from the syndromes, ahead of the erasure unit's output) and as a skip token to the solver
  // bank; all others go on to the solver bank unchanged.
  ers_rbd #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES),
      .NL        (AXI_DW / 16)
  ) u_rbd (
      .clk    (clk),
      .rst    (rst),
      .prof   (prof_tab),
      .plist  (rc_plist),
      .syn    (syn_rbd),
      .in     (era_out),
      .kes    (kes_in),
      .errata (rbd_errata),
      .dec    (rbd_dec),
      .jobfail(rbd_jobfail)
  );

  // ---------------------------------------------------------------- key-equation solver bank
  ers_kes_bank #(
      .T_MAX     (T_MAX),
      .N_SOLVERS (N_SOLVERS),
      .N_PROFILES(N_PROFILES)
  ) u_kes_bank (
      .clk (clk),
      .rst (rst),
      .in  (kes_in),
      .prof(prof_tab),
      .out (kes_loc)
  );

  // ---------------------------------------------------------------- Chien search and Forney
  ers_csee #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES),
      .N_SLOTS   (N_SLOTS)
  ) u_csee (
      .clk      (clk),
      .rst      (rst),
      .par_inj  (par_inj),
      .perr     (csee_perr),
      .in       (kes_loc),
      .era_flags(csee_era),
      .prof     (prof_tab),
      .errata   (csee_errata),
      .dec      (csee_dec)
  );

  // ---------------------------------------------------------------- errata and decision merge
  // Two sources of slot-addressed errata rows and decisions: the Chien search and the rebuild
  // unit.
  ers_cbuf_arb #(
      .P(P)
  ) u_cbuf_arb (
      .clk        (clk),
      .rst        (rst),
      .errata_csee(csee_errata),
      .errata_rbd (rbd_errata),
      .errata     (cbuf_errata),
      .dec_csee   (csee_dec),
      .dec_rbd    (rbd_dec),
      .dec        (cbuf_dec)
  );

  // ---------------------------------------------------------------- codeword buffer, corrector
  ers_cbuf #(
      .P         (P),
      .N_SLOTS   (N_SLOTS),
      .N_PROFILES(N_PROFILES)
  ) u_cbuf (
      .clk    (clk),
      .rst    (rst),
      .par_inj(par_inj),
      .perr   (cbuf_perr),
      .in     (cbuf_in),
      .errata (cbuf_errata),
      .dec    (cbuf_dec),
      .prof   (prof_tab),
      .jobstat(job_state),
      .out    (cbuf_rel),
      .rec    (cw_rec)
  );

  // ---------------------------------------------------------------- monitor
  // Observes the unit boundaries through registered taps; owns the injection stage between the
  // packer and the decode fork (one register stage) and the release gate between the codeword
  // buffer and the output merge (which holds only while a halt is armed or in effect).
  logic dbg_trace_drop;

  ers_dbg #(
      .P          (P),
      .T_MAX      (T_MAX),
      .N_QUEUES   (N_QUEUES),
      .N_SLOTS    (N_SLOTS),
      .N_PROFILES (N_PROFILES),
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_dbg (
      .clk       (clk),
      .rst       (rst),
      .par_inj   (par_inj),
      .perr_trace(trace_perr),
      .perr      (perr),
      .bus       (dbg_bus),
      .pk_dec    (pk_dec),
      .dec_out   (dec_in),
      .rel_in    (cbuf_rel),
      .rel_out   (dec_cw),
      .pk_enc    (enc_msg),
      .enc_out   (enc_cw),
      .syn       (syn_out),
      .era       (kes_in),
      .kes       (kes_loc),
      .errata    (cbuf_errata),
      .dec       (cbuf_dec),
      .rdcmd     (rd_cmd),
      .rddone    (rd_done),
      .wrdone    (wr_done),
      .qm        (qm_mon),
      .jobstat   (job_state),
      .prof      (prof_tab),
      .axi_rvalid(m_axi_rvalid),
      .axi_rready(m_axi_rready),
      .axi_rerr  (m_axi_rresp[1]),
      .axi_wvalid(m_axi_wvalid),
      .axi_wready(m_axi_wready),
      .axi_bvalid(m_axi_bvalid),
      .axi_bready(m_axi_bready),
      .axi_berr  (m_axi_bresp[1]),
      .halted    (eng_halted),
      .halt_event(halt_event),
      .trace_drop(dbg_trace_drop)
  );

  // ---------------------------------------------------------------- error causes
  always_comb begin
    err_event = '0;
    err_event[ERR_PROF_LOCKED] = prof_err_locked;
    err_event[ERR_PROF_BAD] = prof_err_bad;
    err_event[ERR_JOB] = qm_err_job;
    err_event[ERR_TRACE_DROP] = dbg_trace_drop;
    err_event[ERR_PARITY] = |perr.valid;
  end
endmodule
