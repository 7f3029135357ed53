// ers_regs: register block of the engine. AXI4-Lite subordinate (32-bit, 16-bit address) on
// reg_clk, one clock-domain crossing of every access to core_clk (ers_regs_axil), the
// core-domain global registers and decoder (ers_regs_file), the unit register buses, and the
// interrupt levels synchronized back to reg_clk through two-flop synchronizers. The parity
// error reports (perr, core domain) feed PAR_CAPTURE in the register file.
// Latency of an access: about 3 core cycles in, the owner's answer, about 3 reg cycles back.
// Interrupts: level, reg_clk domain, about 3 reg cycles after the core-domain status changes.
module ers_regs #(
    parameter int N_QUEUES = 8,
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_SOLVERS = 2,
    parameter int N_SLOTS = 4,
    parameter int AXI_DW = 128,
    parameter int AXI_MAX_RD = 16,
    parameter int AXI_MAX_WR = 8,
    parameter int N_PROFILES = 8,
    parameter int TRACE_DEPTH = 1024
) (
    // register clock domain
    input logic reg_clk,
    input logic reg_rst,
    // core clock domain
    input logic core_clk,
    input logic core_rst,
    ers_perr_if.mon perr,  // every RAM (ers_pkg::par_ram_e): PAR_CAPTURE
    // AXI4-Lite subordinate (reg_clk)
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    // unit register buses (core_clk)
    ers_regbus_if.host qm_bus,
    ers_regbus_if.host prof_bus,
    ers_regbus_if.host dbg_bus,
    // engine control, status and events (core_clk)
    output logic eng_enable,
    input logic eng_idle,
    input logic eng_halted,
    output logic pace_fixed,
    output logic [ers_reg_pkg::PACE_BYTES_W-1:0] pace_fixed_bytes,
    input logic [ers_reg_pkg::PACE_BYTES_W-1:0] pace_allow,
    input logic [ers_reg_pkg::PACE_LAT_W-1:0] pace_lat,
    input logic [ers_reg_pkg::N_ERR_CAUSES-1:0] err_event,
    input logic halt_event,
    input logic [N_QUEUES-1:0] cq_event,
    // interrupts (reg_clk)
    output logic [N_QUEUES-1:0] irq_cq,
    output logic irq_error,
    output logic irq_halt
);
  logic                core_req_valid;
  logic                core_req_we;
  logic [        15:0] core_req_addr;
  logic [        31:0] core_req_wdata;
  logic [         3:0] core_req_wstrb;
  logic                core_rsp_valid;
  logic [        31:0] core_rsp_rdata;
  logic                core_rsp_err;
  logic [N_QUEUES-1:0] irq_cq_core;
  logic                irq_error_core;
  logic                irq_halt_core;

  ers_regs_axil u_axil (
      .reg_clk       (reg_clk),
      .reg_rst       (reg_rst),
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
      .core_clk      (core_clk),
      .core_rst      (core_rst),
      .core_req_valid(core_req_valid),
      .core_req_we   (core_req_we),
      .core_req_addr (core_req_addr),
      .core_req_wdata(core_req_wdata),
      .core_req_wstrb(core_req_wstrb),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_rdata(core_rsp_rdata),
      .core_rsp_err  (core_rsp_err)
  );

  ers_regs_file #(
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
  ) u_file (
      .clk             (core_clk),
      .rst             (core_rst),
      .req_valid       (core_req_valid),
      .req_we          (core_req_we),
      .req_addr        (core_req_addr),
      .req_wdata       (core_req_wdata),
      .req_wstrb       (core_req_wstrb),
      .rsp_valid       (core_rsp_valid),
      .rsp_rdata       (core_rsp_rdata),
      .rsp_err         (core_rsp_err),
      .qm_bus          (qm_bus),
      .prof_bus        (prof_bus),
      .dbg_bus         (dbg_bus),
      .eng_enable      (eng_enable),
      .eng_idle        (eng_idle),
      .pace_fixed      (pace_fixed),
      .pace_fixed_bytes(pace_fixed_bytes),
      .pace_allow      (pace_allow),
      .pace_lat        (pace_lat),
      .eng_halted      (eng_halted),
      .err_event       (err_event),
      .perr            (perr),
      .halt_event      (halt_event),
      .cq_event        (cq_event),
      .irq_cq_core     (irq_cq_core),
      .irq_error_core  (irq_error_core),
      .irq_halt_core   (irq_halt_core)
  );

  ers_sync2 #(
      .W(N_QUEUES + 2)
  ) u_irq_sync (
      .clk(reg_clk),
      .rst(reg_rst),
      .d  ({irq_cq_core, irq_error_core, irq_halt_core}),
      .q  ({irq_cq, irq_error, irq_halt})
  );
endmodule
