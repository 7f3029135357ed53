// ers_regs_file: core-domain register file and address decoder of the register block.
// Takes one request pulse from the AXI4-Lite bridge, answers global registers itself (one
// cycle) and forwards the queue, profile and monitor ranges on their ers_regbus_if (request
// held until the owner's ack); unmapped addresses answer err. Holds the global registers and
// the interrupt status: event pulses set status bits (a set wins over a W1C clear in the same
// cycle); interrupt levels are status AND enable, registered. PAR_CAPTURE: the first parity
// error report (perr) since reset or since the last clear of ERR_CAUSE.PARITY, the lowest RAM
// number among the reports of one cycle; a report in the cycle of that clear is kept (set wins,
// as for ERR_CAUSE), so VALID always equals ERR_CAUSE.PARITY.
// Latency: a global register answers one cycle after req_valid; an event shows in its status
// bit one cycle later. Handshake: req/rsp pulses; ers_regbus_if to the units.
module ers_regs_file #(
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
    input  logic                                              clk,
    input  logic                                              rst,
    // request from the bridge (one-cycle pulse) and response (one-cycle pulse)
    input  logic                                              req_valid,
    input  logic                                              req_we,
    input  logic              [                         15:0] req_addr,
    input  logic              [                         31:0] req_wdata,
    input  logic              [                          3:0] req_wstrb,
    output logic                                              rsp_valid,
    output logic              [                         31:0] rsp_rdata,
    output logic                                              rsp_err,
    // unit register buses
           ers_regbus_if.host                                 qm_bus,
           ers_regbus_if.host                                 prof_bus,
           ers_regbus_if.host                                 dbg_bus,
    // engine control and status
    output logic                                              eng_enable,
    input  logic                                              eng_idle,
    input  logic                                              eng_halted,
    // read pacing: read-ahead allowance control to the data mover, and its status
    output logic                                              pace_fixed,
    output logic              [ers_reg_pkg::PACE_BYTES_W-1:0] pace_fixed_bytes,
    input  logic              [ers_reg_pkg::PACE_BYTES_W-1:0] pace_allow,
    input  logic              [  ers_reg_pkg::PACE_LAT_W-1:0] pace_lat,
    // events setting interrupt status bits
    input  logic              [ers_reg_pkg::N_ERR_CAUSES-1:0] err_event,
           ers_perr_if.mon                                    perr,              // every RAM
    input  logic                                              halt_event,
    input  logic              [                 N_QUEUES-1:0] cq_event,
    // interrupt levels, core domain
    output logic              [                 N_QUEUES-1:0] irq_cq_core,
    output logic                                              irq_error_core,
    output logic                                              irq_halt_core
);
  import ers_pkg::*;
  import ers_reg_pkg::*;

  if (N_QUEUES < 1 || N_QUEUES > 8) begin : g_bad_queues
    $fatal(1, "ers_regs_file: N_QUEUES must be 1..8");
  end
  if (TRACE_DEPTH < 2 || (TRACE_DEPTH & (TRACE_DEPTH - 1)) != 0) begin : g_bad_trace
    $fatal(1, "ers_regs_file: TRACE_DEPTH must be a power of two");
  end

  typedef enum logic [1:0] {
    TGT_GLOBAL,
    TGT_QM,
    TGT_PROF,
    TGT_DBG
  } target_e;

  localparam logic [31:0] CONFIG0_VALUE = {
    4'(N_PROFILES), 4'(N_SLOTS), 4'(N_SOLVERS), 4'(N_QUEUES), 8'(T_MAX), 8'(P)
  };
  localparam logic [31:0] CONFIG1_VALUE = {
    8'($clog2(TRACE_DEPTH)), 8'(AXI_MAX_WR), 8'(AXI_MAX_RD), 8'(AXI_DW / 8)
  };

  // Request held while a unit answers.
  logic                        busy;
  target_e                     tgt;
  logic                        we_q;
  logic     [            15:0] addr_q;
  logic     [            31:0] wdata_q;
  logic     [             3:0] wstrb_q;
  logic                        global_hit;
  target_e                     tgt_decoded;
  logic                        unit_ack;
  logic     [            31:0] unit_rdata;
  logic                        unit_err;

  // Global registers.
  logic                        ctrl_enable;
  logic     [            31:0] scratch;
  logic                        pace_fixed_q;
  logic     [PACE_BYTES_W-1:0] pace_bytes_q;
  logic     [             1:0] irq_status;
  logic     [             1:0] irq_enable;
  logic     [N_ERR_CAUSES-1:0] err_cause;
  logic     [    N_QUEUES-1:0] cq_irq_status;
  logic     [    N_QUEUES-1:0] cq_irq_enable;
  logic     [            31:0] global_rdata;
  logic                        global_err;
  logic                        global_wr;
  logic     [            31:0] wmask;

  // Parity error capture.
  logic                        pcap_valid;
  par_ram_e                    pcap_ram;
  logic     [  PAR_ADDR_W-1:0] pcap_addr;
  logic                        pcap_any;  // a report this cycle
  par_ram_e                    pcap_ram_d;  // lowest reporting RAM
  logic     [  PAR_ADDR_W-1:0] pcap_addr_d;  // and its word address
  logic                        pcap_clr;  // ERR_CAUSE.PARITY written with 1
  logic                        pcap_load;
  logic     [            31:0] pcap_word;

  // ---------------------------------------------------------------- address decode
  always_comb begin
    tgt_decoded = TGT_GLOBAL;
    global_hit  = 1'b0;
    if (req_addr[15]) begin
      tgt_decoded = TGT_DBG;
    end else begin
      case (req_addr[14:12])
        3'd0: tgt_decoded = TGT_GLOBAL;
        3'd1: tgt_decoded = TGT_QM;
        3'd2: tgt_decoded = TGT_PROF;
        3'd3: tgt_decoded = TGT_DBG;
        default: tgt_decoded = TGT_GLOBAL;  // unmapped: answered as global, err below
      endcase
    end
    global_hit = (tgt_decoded == TGT_GLOBAL);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
    end else if (req_valid && !global_hit) begin
      busy <= 1'b1;
    end else if (unit_ack) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      tgt <= tgt_decoded;
      we_q <= req_we;
      addr_q <= req_addr;
      wdata_q <= req_wdata;
      wstrb_q <= req_wstrb;
    end
  end

  // ---------------------------------------------------------------- unit buses
  assign qm_bus.req = busy && (tgt == TGT_QM);
  assign prof_bus.req = busy && (tgt == TGT_PROF);
  assign dbg_bus.req = busy && (tgt == TGT_DBG);
  assign qm_bus.we = we_q;
  assign prof_bus.we = we_q;
  assign dbg_bus.we = we_q;
  assign qm_bus.addr = addr_q;
  assign prof_bus.addr = addr_q;
  assign dbg_bus.addr = addr_q;
  assign qm_bus.wdata = wdata_q;
  assign prof_bus.wdata = wdata_q;
  assign dbg_bus.wdata = wdata_q;
  assign qm_bus.wstrb = wstrb_q;
  assign prof_bus.wstrb = wstrb_q;
  assign dbg_bus.wstrb = wstrb_q;

  always_comb begin
    unit_ack   = 1'b0;
    unit_rdata = '0;
    unit_err   = 1'b0;
    case (tgt)
      TGT_QM: begin
        unit_ack   = qm_bus.ack;
        unit_rdata = qm_bus.rdata;
        unit_err   = qm_bus.err;
      end
      TGT_PROF: begin
        unit_ack   = prof_bus.ack;
        unit_rdata = prof_bus.rdata;
        unit_err   = prof_bus.err;
      end
      TGT_DBG: begin
        unit_ack   = dbg_bus.ack;
        unit_rdata = dbg_bus.rdata;
        unit_err   = dbg_bus.err;
      end
      default: ;
    endcase
    unit_ack = unit_ack && busy;
  end

  // ---------------------------------------------------------------- global registers
  assign global_wr = req_valid && global_hit && req_we;
  assign wmask = {{8{req_wstrb[3]}}, {8{req_wstrb[2]}}, {8{req_wstrb[1]}}, {8{req_wstrb[0]}}};

  always_comb begin
    global_err   = 1'b0;
    global_rdata = '0;
    if (req_addr[14:12] != 3'd0 || req_addr[11:7] != '0) begin
      global_err = 1'b1;
    end else begin
      case (req_addr)
        R_ID: global_rdata = ID_VALUE;
        R_VERSION: global_rdata = VERSION_VALUE;
        R_CONFIG0: global_rdata = CONFIG0_VALUE;
        R_CONFIG1: global_rdata = CONFIG1_VALUE;
        R_CTRL: global_rdata = 32'(ctrl_enable);
        R_STATUS: global_rdata = 32'({eng_halted, eng_idle});
        R_PACE_CTRL: begin
          global_rdata[PACE_BYTES_LSB+:PACE_BYTES_W] = pace_bytes_q;
          global_rdata[PACE_FIXED_BIT] = pace_fixed_q;
        end
        R_PACE_STATUS: begin
          global_rdata[PACE_ALLOW_LSB+:PACE_BYTES_W] = pace_allow;
          global_rdata[PACE_LAT_LSB+:PACE_LAT_W] = pace_lat;
        end
        R_IRQ_STATUS: global_rdata = 32'(irq_status);
        R_IRQ_ENABLE: global_rdata = 32'(irq_enable);
        R_ERR_CAUSE: global_rdata = 32'(err_cause);
        R_CQ_IRQ_STATUS: global_rdata = 32'(cq_irq_status);
        R_CQ_IRQ_ENABLE: global_rdata = 32'(cq_irq_enable);
        R_SCRATCH: global_rdata = scratch;
        R_PAR_CAPTURE: global_rdata = pcap_word;
        default: global_err = 1'b1;
      endcase
    end
  end

  // Read/write registers.
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl_enable <= 1'b0;
      irq_enable <= '0;
      cq_irq_enable <= '0;
      scratch <= '0;
      pace_fixed_q <= 1'b0;
      pace_bytes_q <= '0;
    end else if (global_wr) begin
      case (req_addr)
        R_CTRL: if (req_wstrb[0]) ctrl_enable <= req_wdata[CTRL_ENABLE];
        R_IRQ_ENABLE: if (req_wstrb[0]) irq_enable <= req_wdata[1:0];
        R_CQ_IRQ_ENABLE: if (req_wstrb[0]) cq_irq_enable <= req_wdata[N_QUEUES-1:0];
        R_SCRATCH: scratch <= (scratch & ~wmask) | (req_wdata & wmask);
        R_PACE_CTRL: begin
          pace_bytes_q <= (pace_bytes_q & ~wmask[PACE_BYTES_LSB+:PACE_BYTES_W])
              | (req_wdata[PACE_BYTES_LSB+:PACE_BYTES_W] & wmask[PACE_BYTES_LSB+:PACE_BYTES_W]);
          if (req_wstrb[PACE_FIXED_BIT/8]) pace_fixed_q <= req_wdata[PACE_FIXED_BIT];
        end
        default: ;
      endcase
    end
  end

  // Status bits: set by events, cleared by writing 1; a set in the clear cycle wins.
  logic [N_ERR_CAUSES-1:0] err_cause_clr;
  logic [1:0] irq_status_clr;
  logic [N_QUEUES-1:0] cq_irq_status_clr;

  always_comb begin
    err_cause_clr = '0;
    irq_status_clr = '0;
    cq_irq_status_clr = '0;
    if (global_wr && req_wstrb[0]) begin
      if (req_addr == R_ERR_CAUSE) err_cause_clr = req_wdata[N_ERR_CAUSES-1:0];
      if (req_addr == R_IRQ_STATUS) irq_status_clr = req_wdata[1:0];
      if (req_addr == R_CQ_IRQ_STATUS) cq_irq_status_clr = req_wdata[N_QUEUES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err_cause <= '0;
      irq_status <= '0;
      cq_irq_status <= '0;
    end else begin
      err_cause <= (err_cause & ~err_cause_clr) | err_event;
      irq_status[IRQ_ERROR] <= (irq_status[IRQ_ERROR] && !irq_status_clr[IRQ_ERROR])
          || (err_event != '0);
      irq_status[IRQ_HALT] <= (irq_status[IRQ_HALT] && !irq_status_clr[IRQ_HALT]) || halt_event;
      cq_irq_status <= (cq_irq_status & ~cq_irq_status_clr) | cq_event;
    end
  end

  // ---------------------------------------------------------------- parity error capture
  // The lowest-numbered reporting RAM of the cycle and its word address.
  always_comb begin
    pcap_any = perr.valid != '0;
    pcap_ram_d = PAR_ROB;
    pcap_addr_d = perr.addr[0];
    for (int r = N_PAR_RAMS - 1; r >= 0; r--) begin
      if (perr.valid[r]) begin
        pcap_ram_d  = par_ram_e'(r);
        pcap_addr_d = perr.addr[r];
      end
    end
  end

  assign pcap_clr  = err_cause_clr[ERR_PARITY];
  assign pcap_load = pcap_any && (!pcap_valid || pcap_clr);

  // VALID (control): set by a report, cleared by the clear of ERR_CAUSE.PARITY unless a report
  // comes in the same cycle, which is then the captured one.
  always_ff @(posedge clk) begin
    if (rst) begin
      pcap_valid <= 1'b0;
    end else if (pcap_load) begin
      pcap_valid <= 1'b1;
    end else if (pcap_clr) begin
      pcap_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pcap_load) begin
      pcap_ram  <= pcap_ram_d;
      pcap_addr <= pcap_addr_d;
    end
  end

  // The register reads zero while nothing is captured.
  always_comb begin
    pcap_word = '0;
    if (pcap_valid) begin
      pcap_word[PARCAP_ADDR_LSB+:PAR_ADDR_W] = pcap_addr;
      pcap_word[PARCAP_RAM_LSB+:PAR_RAM_W] = pcap_ram;
      pcap_word[PARCAP_VALID_BIT] = 1'b1;
    end
  end

  logic unused_perr;  // job and slot are the queue manager's
  assign unused_perr = ^{perr.job, perr.slot};

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_error_core <= 1'b0;
      irq_halt_core <= 1'b0;
      irq_cq_core <= '0;
    end else begin
      irq_error_core <= irq_status[IRQ_ERROR] && irq_enable[IRQ_ERROR];
      irq_halt_core <= irq_status[IRQ_HALT] && irq_enable[IRQ_HALT];
      irq_cq_core <= cq_irq_status & cq_irq_enable;
    end
  end

  assign eng_enable = ctrl_enable;
  assign pace_fixed = pace_fixed_q;
  assign pace_fixed_bytes = pace_bytes_q;

  // ---------------------------------------------------------------- response
  always_ff @(posedge clk) begin
    if (rst) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= (req_valid && global_hit) || unit_ack;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && global_hit) begin
      rsp_rdata <= req_we ? 32'h0 : global_rdata;
      rsp_err   <= global_err;
    end else if (unit_ack) begin
      rsp_rdata <= we_q ? 32'h0 : unit_rdata;
      rsp_err   <= unit_err;
    end
  end
endmodule
