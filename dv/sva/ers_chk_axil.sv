// ers_chk_axil: protocol checker of the engine's AXI4-Lite subordinate port, bound to ers_top.
// Outside reset: valid and ready never X, payload never X while valid; every channel holds
// valid and its payload until ready (the manager side checks the test's driver, the response
// side the design); one response per request: a B only for a write whose address and data
// have both been accepted, an R only for an accepted read address; responses are OKAY or
// SLVERR (never EXOKAY or DECERR).
module ers_chk_axil (
    input logic        clk,
    input logic        rst,
    // write address
    input logic [15:0] awaddr,
    input logic [ 2:0] awprot,
    input logic        awvalid,
    input logic        awready,
    // write data
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        wvalid,
    input logic        wready,
    // write response
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    // read address
    input logic [15:0] araddr,
    input logic [ 2:0] arprot,
    input logic        arvalid,
    input logic        arready,
    // read data
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rvalid,
    input logic        rready
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  localparam int CW = 32;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  assign aw_hs = awvalid && awready;
  assign w_hs  = wvalid && wready;
  assign b_hs  = bvalid && bready;
  assign ar_hs = arvalid && arready;
  assign r_hs  = rvalid && rready;

  // Accepted requests and responses so far (handshakes of earlier cycles).
  logic [CW-1:0] n_aw;
  logic [CW-1:0] n_w;
  logic [CW-1:0] n_b;
  logic [CW-1:0] n_ar;
  logic [CW-1:0] n_r;

  always_ff @(posedge clk) begin
    if (rst) begin
      n_aw <= '0;
      n_w  <= '0;
      n_b  <= '0;
      n_ar <= '0;
      n_r  <= '0;
    end else begin
      n_aw <= n_aw + CW'(aw_hs);
      n_w  <= n_w + CW'(w_hs);
      n_b  <= n_b + CW'(b_hs);
      n_ar <= n_ar + CW'(ar_hs);
      n_r  <= n_r + CW'(r_hs);
    end
  end

  a_known_ctrl :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(
      {awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready}
  ))
  else $error("axil: valid or ready is X");

  a_known_bresp :
  assert property (@(posedge clk) disable iff (chk_off) bvalid |-> !$isunknown(bresp))
  else $error("axil: B payload X while valid");

  a_known_rdata :
  assert property (@(posedge clk) disable iff (chk_off) rvalid |-> !$isunknown({rdata, rresp}))
  else $error("axil: R payload X while valid");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (chk_off) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awprot}
  ))
  else $error("axil: AW dropped or changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (chk_off) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ))
  else $error("axil: W dropped or changed before WREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (chk_off) arvalid && !arready |=> arvalid && $stable(
      {araddr, arprot}
  ))
  else $error("axil: AR dropped or changed before ARREADY");

  a_b_stable :
  assert property (@(posedge clk) disable iff (chk_off) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("axil: B dropped or changed before BREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (chk_off) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ))
  else $error("axil: R dropped or changed before RREADY");

  a_b_has_request :
  assert property (@(posedge clk) disable iff (chk_off) bvalid |-> n_aw > n_b && n_w > n_b)
  else $error("axil: B without an accepted write address and data");

  a_r_has_request :
  assert property (@(posedge clk) disable iff (chk_off) rvalid |-> n_ar > n_r)
  else $error("axil: R without an accepted read address");

  a_bresp_code :
  assert property (@(posedge clk) disable iff (chk_off) bvalid |->
      bresp == RESP_OKAY || bresp == RESP_SLVERR)
  else $error("axil: write response neither OKAY nor SLVERR");

  a_rresp_code :
  assert property (@(posedge clk) disable iff (chk_off) rvalid |->
      rresp == RESP_OKAY || rresp == RESP_SLVERR)
  else $error("axil: read response neither OKAY nor SLVERR");
endmodule
