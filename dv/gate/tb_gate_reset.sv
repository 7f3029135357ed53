// tb_gate_reset: reset test of the synthesized netlist of ers_top (boot configuration) in
// Icarus with the platform's cell models. Every register of the netlist starts at X, as the
// cell models have no initial value. With the inputs idle and the resets not yet driven, the
// bench first checks that some control output is X (the start from X is real); it then holds
// both resets low for RST_CYCLES register-clock cycles and releases them, waits SETTLE_CYCLES
// register-clock cycles for the reset synchronizers, and checks on every core-clock edge for
// CHECK_CYCLES cycles that each control output (AXI4 and AXI4-Lite valid and ready outputs,
// interrupts) is 0 or 1. Ends with "tb_gate_reset: PASS" or "tb_gate_reset: FAIL ...".
// Clocks: core_clk 500 MHz, reg_clk 100 MHz; inputs change only at time 0 and with reset.
`timescale 1ns / 10ps
module tb_gate_reset;
  localparam int N_QUEUES = 2;  // boot
  localparam int AXI_DW = 32;  // boot
  localparam int RST_CYCLES = 8;
  localparam int SETTLE_CYCLES = 8;
  localparam int CHECK_CYCLES = 400;
  localparam int N_CTRL = 12 + N_QUEUES;  // control outputs checked
  localparam realtime CORE_HALF = 1.0;  // ns
  localparam realtime REG_HALF = 5.0;  // ns

  // ---------------------------------------------------------------- clocks and resets
  logic                core_clk;
  logic                reg_clk;
  logic                core_rst_n;
  logic                reg_rst_n;

  // ---------------------------------------------------------------- AXI4-Lite subordinate
  logic [        15:0] s_axil_awaddr;
  logic [         2:0] s_axil_awprot;
  logic                s_axil_awvalid;
  logic                s_axil_awready;
  logic [        31:0] s_axil_wdata;
  logic [         3:0] s_axil_wstrb;
  logic                s_axil_wvalid;
  logic                s_axil_wready;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_bvalid;
  logic                s_axil_bready;
  logic [        15:0] s_axil_araddr;
  logic [         2:0] s_axil_arprot;
  logic                s_axil_arvalid;
  logic                s_axil_arready;
  logic [        31:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                s_axil_rvalid;
  logic                s_axil_rready;

  // ---------------------------------------------------------------- interrupts
  logic [N_QUEUES-1:0] irq_cq;
  logic                irq_error;
  logic                irq_halt;

  // ---------------------------------------------------------------- AXI4 manager
  logic [         3:0] m_axi_awid;
  logic [        63:0] m_axi_awaddr;
  logic [         7:0] m_axi_awlen;
  logic [         2:0] m_axi_awsize;
  logic [         1:0] m_axi_awburst;
  logic                m_axi_awlock;
  logic [         3:0] m_axi_awcache;
  logic [         2:0] m_axi_awprot;
  logic                m_axi_awvalid;
  logic                m_axi_awready;
  logic [  AXI_DW-1:0] m_axi_wdata;
  logic [AXI_DW/8-1:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_wvalid;
  logic                m_axi_wready;
  logic [         3:0] m_axi_bid;
  logic [         1:0] m_axi_bresp;
  logic                m_axi_bvalid;
  logic                m_axi_bready;
  logic [         3:0] m_axi_arid;
  logic [        63:0] m_axi_araddr;
  logic [         7:0] m_axi_arlen;
  logic [         2:0] m_axi_arsize;
  logic [         1:0] m_axi_arburst;
  logic                m_axi_arlock;
  logic [         3:0] m_axi_arcache;
  logic [         2:0] m_axi_arprot;
  logic                m_axi_arvalid;
  logic                m_axi_arready;
  logic [         3:0] m_axi_rid;
  logic [  AXI_DW-1:0] m_axi_rdata;
  logic [         1:0] m_axi_rresp;
  logic                m_axi_rlast;
  logic                m_axi_rvalid;
  logic                m_axi_rready;

  // ---------------------------------------------------------------- netlist under test
  ers_top u_dut (
      .reg_clk       (reg_clk),
      .reg_rst_n     (reg_rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq_cq        (irq_cq),
      .irq_error     (irq_error),
      .irq_halt      (irq_halt),
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  // ---------------------------------------------------------------- control outputs
  logic [N_CTRL-1:0] ctrl;
  string ctrl_name[N_CTRL];

  assign ctrl = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq_error,
    irq_halt,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq_cq
  };

  initial begin
    ctrl_name = '{
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_bvalid",
        "s_axil_arready",
        "s_axil_rvalid",
        "irq_error",
        "irq_halt",
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_bready",
        "m_axi_arvalid",
        "m_axi_rready",
        "irq_cq[1]",
        "irq_cq[0]"
    };
  end

  // ---------------------------------------------------------------- clocks
  initial begin
    core_clk = 1'b0;
    forever #(CORE_HALF) core_clk = !core_clk;
  end

  initial begin
    reg_clk = 1'b0;
    forever #(REG_HALF) reg_clk = !reg_clk;
  end

  // ---------------------------------------------------------------- stimulus and checks
  int errors;

  task automatic check_known(input string phase);
    for (int i = 0; i < N_CTRL; i++) begin
      if (ctrl[N_CTRL-1-i] !== 1'b0 && ctrl[N_CTRL-1-i] !== 1'b1) begin
        if (errors < 20) begin
          $display("tb_gate_reset: %s is %b at %0t (%s)", ctrl_name[i], ctrl[N_CTRL-1-i], $time,
                   phase);
        end
        errors++;
      end
    end
  endtask

  initial begin
    errors = 0;
    core_rst_n = 1'bx;
    reg_rst_n = 1'bx;
    // Inputs idle: no request on the AXI4-Lite port, no response on the AXI4 port.
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;

    // Start from X: a few clock edges before any reset leave control outputs unknown.
    repeat (2) @(negedge reg_clk);
    if ((^ctrl) !== 1'bx) begin
      $display("tb_gate_reset: FAIL, every control output known before reset (no X start)");
      $finish;
    end

    core_rst_n = 1'b0;
    reg_rst_n  = 1'b0;
    repeat (RST_CYCLES) @(negedge reg_clk);
    core_rst_n = 1'b1;
    reg_rst_n  = 1'b1;
    repeat (SETTLE_CYCLES) @(negedge reg_clk);

    repeat (CHECK_CYCLES) begin
      @(negedge core_clk);
      check_known("after reset");
    end

    if (errors == 0) begin
      $display("tb_gate_reset: PASS, %0d control outputs known for %0d core cycles after reset",
               N_CTRL, CHECK_CYCLES);
    end else begin
      $display("tb_gate_reset: FAIL, %0d unknown control output samples after reset", errors);
    end
    $finish;
  end
endmodule
