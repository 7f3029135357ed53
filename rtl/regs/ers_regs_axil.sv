// ers_regs_axil: AXI4-Lite subordinate on reg_clk, bridging each access to the core domain.
// AW, W and AR each have a one-entry holding register; their READY is a register, high while
// it is empty, so AW and W are taken in either order or together. One access crosses at a time:
// a write once its AW and W are in (or arrive in that cycle), a read its AR; reads and writes
// take turns when both wait. The request {we, addr, wdata, wstrb} crosses to core_clk through
// ers_cdc_handshake (held stable, toggle through a two-flop synchronizer) and the response
// {rdata, err} comes back the same way; err gives SLVERR, else OKAY. Every AXI4-Lite output
// is a register (no path from an input port to an output port).
// Resets: each reset is taken into the other domain by a reset synchronizer, and each half of
// both crossings is reset by its domain's reset OR the other's, so both restart with their
// toggles cleared on either reset. While core_rst is seen, an access being sent or waiting for
// its answer, or arriving meanwhile, is answered SLVERR: the port never hangs. An access that
// reached the core domain before reg_rst is seen there finishes; its answer is dropped, and
// the next request is held until then, so no answer is stale and none is executed twice.
// Latency: the access starts in the cycle of its last request handshake; about 3 core cycles
// forward, the register owner's time, 3 reg cycles back; BVALID or RVALID the cycle after.
module ers_regs_axil (
    // register clock domain
    input  logic        reg_clk,
    input  logic        reg_rst,
    // AXI4-Lite subordinate
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    // core clock domain: one request pulse, one response pulse
    input  logic        core_clk,
    input  logic        core_rst,
    output logic        core_req_valid,
    output logic        core_req_we,
    output logic [15:0] core_req_addr,
    output logic [31:0] core_req_wdata,
    output logic [ 3:0] core_req_wstrb,
    input  logic        core_rsp_valid,
    input  logic [31:0] core_rsp_rdata,
    input  logic        core_rsp_err
);
  import ers_pkg::AXI_RESP_OKAY;
  import ers_pkg::AXI_RESP_SLVERR;

  localparam int REQ_W = 1 + 16 + 32 + 4;
  localparam int RSP_W = 32 + 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SEND,
    ST_WAIT,
    ST_RESP
  } state_e;

  state_e state;
  state_e state_next;
  logic cur_we;  // access in progress is a write
  logic last_was_write;  // turn-taking between reads and writes
  logic take_write;
  logic take_read;
  logic [REQ_W-1:0] req_data;
  logic req_ready;
  logic rsp_valid;
  logic [RSP_W-1:0] rsp_data;
  logic rsp_cdc_free;
  logic [31:0] rsp_rdata_q;
  logic rsp_err_q;
  logic core_down;  // core_rst seen in reg_clk
  logic reg_down;  // reg_rst seen in core_clk
  logic cdc_rst;  // reg-side reset of the crossings
  logic core_cdc_rst;  // core-side reset of the crossings
  logic core_pend;  // an access is in the register file (core_clk)
  logic core_drop;  // its answer is dropped: reg_rst was seen since its request arrived
  logic acc_abort;  // the access in progress is answered SLVERR (core reset)

  // Request holding registers: READY is high exactly while the entry is empty.
  logic awready_q;
  logic awready_n;
  logic wready_q;
  logic wready_n;
  logic arready_q;
  logic arready_n;
  logic aw_hs;
  logic w_hs;
  logic ar_hs;
  logic aw_avail;  // a write address is held or arrives in this cycle
  logic w_avail;
  logic ar_avail;
  logic [15:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic [15:0] ar_addr_q;
  logic [15:0] wr_addr;  // the write taken: held entry, else the handshake of this cycle
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic [15:0] rd_addr;
  logic bvalid_q;
  logic rvalid_q;

  assign aw_hs    = s_axil_awvalid && awready_q;
  assign w_hs     = s_axil_wvalid && wready_q;
  assign ar_hs    = s_axil_arvalid && arready_q;
  assign aw_avail = !awready_q || aw_hs;
  assign w_avail  = !wready_q || w_hs;
  assign ar_avail = !arready_q || ar_hs;

  // Arbitration between a pending write and a pending read.
  always_comb begin
    take_write = 1'b0;
    take_read  = 1'b0;
    if (state == ST_IDLE) begin
      if (aw_avail && w_avail && (!ar_avail || !last_was_write)) begin
        take_write = 1'b1;
      end else if (ar_avail) begin
        take_read = 1'b1;
      end
    end
  end

  // An entry empties when its access is taken (or is taken in its handshake cycle) and fills
  // at a handshake that is not taken at once.
  always_comb begin
    awready_n = awready_q;
    wready_n  = wready_q;
    arready_n = arready_q;
    if (take_write) begin
      awready_n = 1'b1;
      wready_n  = 1'b1;
    end else begin
      if (aw_hs) awready_n = 1'b0;
      if (w_hs) wready_n = 1'b0;
    end
    if (take_read) arready_n = 1'b1;
    else if (ar_hs) arready_n = 1'b0;
  end

  // READY is high from reset: the entries are empty and the manager holds VALID low in reset.
  always_ff @(posedge reg_clk) begin
    if (reg_rst) begin
      awready_q <= 1'b1;
      wready_q  <= 1'b1;
      arready_q <= 1'b1;
    end else begin
      awready_q <= awready_n;
      wready_q  <= wready_n;
      arready_q <= arready_n;
    end
  end

  always_ff @(posedge reg_clk) begin
    if (aw_hs) aw_addr_q <= s_axil_awaddr;
    if (w_hs) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_hs) ar_addr_q <= s_axil_araddr;
  end

  assign wr_addr        = awready_q ? s_axil_awaddr : aw_addr_q;
  assign wr_data        = wready_q ? s_axil_wdata : w_data_q;
  assign wr_strb        = wready_q ? s_axil_wstrb : w_strb_q;
  assign rd_addr        = arready_q ? s_axil_araddr : ar_addr_q;

  assign s_axil_awready = awready_q;
  assign s_axil_wready  = wready_q;
  assign s_axil_arready = arready_q;

  always_comb begin
    state_next = state;
    case (state)
      ST_IDLE: if (take_write || take_read) state_next = ST_SEND;
      ST_SEND: if (core_down || req_ready) state_next = core_down ? ST_RESP : ST_WAIT;
      ST_WAIT: if (core_down || rsp_valid) state_next = ST_RESP;
      ST_RESP: begin
        if (cur_we ? s_axil_bready : s_axil_rready) state_next = ST_IDLE;
      end
      default: state_next = ST_IDLE;
    endcase
  end

  // BVALID and RVALID are registered copies of the response state (ST_RESP and the access kind).
  always_ff @(posedge reg_clk) begin
    if (reg_rst) begin
      state <= ST_IDLE;
      cur_we <= 1'b0;
      last_was_write <= 1'b0;
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      state <= state_next;
      bvalid_q <= (state_next == ST_RESP) && cur_we;
      rvalid_q <= (state_next == ST_RESP) && !cur_we;
      if (take_write || take_read) begin
        cur_we <= take_write;
        last_was_write <= take_write;
      end
    end
  end

  // Request payload, captured when the access is taken and held until the next access.
  // Address bits 1:0 are cleared: a byte or half-word store to AWADDR with bits 1:0 set writes
  // the strobed bytes of the addressed register (the specification's access rules).
  localparam logic [15:0] WORD_MASK = 16'hFFFC;
  always_ff @(posedge reg_clk) begin
    if (take_write) req_data <= {1'b1, wr_addr & WORD_MASK, wr_data, wr_strb};
    else if (take_read) req_data <= {1'b0, rd_addr & WORD_MASK, 32'h0, 4'h0};
  end

  // Core reset during the access (or before its answer): no answer will come, SLVERR instead.
  assign acc_abort = core_down && (state == ST_SEND || state == ST_WAIT);

  always_ff @(posedge reg_clk) begin
    if (acc_abort) begin
      rsp_rdata_q <= '0;
      rsp_err_q   <= 1'b1;
    end else if (rsp_valid && state == ST_WAIT) begin
      rsp_rdata_q <= rsp_data[RSP_W-1:1];
      rsp_err_q   <= rsp_data[0];
    end
  end

  // Each reset seen in the other domain: it rises one cycle of that domain after the reset
  // (before a toggle that the reset clears can cross: that takes two synchronizer flops and a
  // register) and falls two cycles after it. So each half enters reset before the other
  // domain's toggles change and, each reset being held for three cycles of the slower clock,
  // leaves it after they have been cleared: no half sees a toggle change that no transfer
  // made. The half of the domain that was reset alone leaves reset first.
  ers_rst_sync u_core_rst_sync (
      .clk    (reg_clk),
      .rst_in (core_rst),
      .rst_out(core_down)
  );

  ers_rst_sync u_reg_rst_sync (
      .clk    (core_clk),
      .rst_in (reg_rst),
      .rst_out(reg_down)
  );

  assign cdc_rst      = reg_rst || core_down;
  assign core_cdc_rst = core_rst || reg_down;

  // An access whose request reached the register file before reg_rst was seen there (the
  // request pulse may come in the first cycle of reg_down) runs to its answer, which is
  // dropped: the AXI4-Lite side that asked for it has been reset. Until that answer the core
  // half of the request crossing is held in reset, so a request sent after the release waits
  // for it and then enters the register file once; the file takes one access at a time.
  always_ff @(posedge core_clk) begin
    if (core_rst) core_pend <= 1'b0;
    else if (core_req_valid) core_pend <= 1'b1;
    else if (core_rsp_valid) core_pend <= 1'b0;
  end

  always_ff @(posedge core_clk) begin
    if (core_rst || core_rsp_valid) core_drop <= 1'b0;
    else if (reg_down && (core_pend || core_req_valid)) core_drop <= 1'b1;
  end

  // The response codes are the error register itself (SLVERR 2'b10, OKAY 2'b00).
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_bresp  = rsp_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axil_rresp  = rsp_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axil_rdata  = rsp_rdata_q;

  // Request crossing, reg_clk to core_clk.
  ers_cdc_handshake #(
      .W(REQ_W)
  ) u_req_cdc (
      .src_clk  (reg_clk),
      .src_rst  (cdc_rst),
      .src_valid(state == ST_SEND && !core_down),
      .src_ready(req_ready),
      .src_data (req_data),
      .dst_clk  (core_clk),
      .dst_rst  (core_cdc_rst || core_drop),
      .dst_valid(core_req_valid),
      .dst_data ({core_req_we, core_req_addr, core_req_wdata, core_req_wstrb})
  );

  // Response crossing, core_clk to reg_clk. One access is in flight at a time and a dropped
  // answer never enters, so the crossing is free whenever an answer is passed (src_ready is
  // not used; the bound checker asserts it).
  ers_cdc_handshake #(
      .W(RSP_W)
  ) u_rsp_cdc (
      .src_clk  (core_clk),
      .src_rst  (core_cdc_rst),
      .src_valid(core_rsp_valid && !core_drop),
      .src_ready(rsp_cdc_free),
      .src_data ({core_rsp_rdata, core_rsp_err}),
      .dst_clk  (reg_clk),
      .dst_rst  (cdc_rst),
      .dst_valid(rsp_valid),
      .dst_data (rsp_data)
  );
endmodule
