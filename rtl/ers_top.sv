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
  if (P != 4 && P != 8 && P != 16) begin : g_bad_p
    $fatal(1, "ers_top: P must be 4, 8 or 16");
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
  if (AXI_DW != 32 && AXI_DW != 64 && AXI_DW != 128) begin : g_bad_dw
    $fatal(1, "ers_top: AXI_DW must be 32, 64 or 128");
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
  logic                    eng_enable;
  logic                    eng_idle;
  logic                    eng_halted;
  logic [N_ERR_CAUSES-1:0] err_event;
  logic                    halt_event;
  logic [    N_QUEUES-1:0] cq_event;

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
      .reg_clk       (reg_clk),
      .reg_rst       (reg_rst),
      .core_clk      (core_clk),
      .core_rst      (core_rst),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .qm_bus        (qm_bus),
      .prof_bus      (prof_bus),
      .dbg_bus       (dbg_bus),
      .eng_enable    (eng_enable),
      .eng_idle      (eng_idle),
      .eng_halted    (eng_halted),
      .err_event     (err_event),
      .halt_event    (halt_event),
      .cq_event      (cq_event),
      .irq_cq        (irq_cq),
      .irq_error     (irq_error),
      .irq_halt      (irq_halt)
  );

  // ---------------------------------------------------------------- units not yet built in
  // Queue manager, data mover, datapath and monitor are added here as they land; until then
  // their register ranges answer SLVERR and the AXI4 manager is idle.
  ers_regbus_err u_qm_bus_err (
      .clk(clk),
      .rst(rst),
      .bus(qm_bus)
  );
  ers_regbus_err u_prof_bus_err (
      .clk(clk),
      .rst(rst),
      .bus(prof_bus)
  );
  ers_regbus_err u_dbg_bus_err (
      .clk(clk),
      .rst(rst),
      .bus(dbg_bus)
  );

  assign eng_idle = 1'b1;
  assign eng_halted = 1'b0;
  assign err_event = '0;
  assign halt_event = 1'b0;
  assign cq_event = '0;

  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b1;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = 1'b1;
endmodule
