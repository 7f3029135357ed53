// ers_ram_par: byte parity of the ers_ram wrappers: generation at the write port, check at the
// read port, and the parity injection of one RAM.
// Write: wr_store = {parity, wr_data}, parity bit g the even parity of byte g of wr_data
// (bits 8g+7:8g, the last byte partial), inverted for an injected write. Read: rd_data is the
// data part of rd_store, rd_perr[g] = 1 when byte g and its stored bit have odd parity; both
// combinational, so they keep the timing of the wrapper's read word.
// Injection: in a cycle with inj.load for RAM PAR_ID, the count of writes to invert is loaded
// (0 cancels); each write while the count is not zero inverts the parity bit of byte 0, or of
// every byte with inj.all, and counts down. A load in the cycle of a write takes effect from
// the next write. PARITY = 0: nothing stored, rd_perr = 0.
// Latency: none (combinational), the injection state one register. No handshake.
module ers_ram_par #(
    parameter int W = 32,
    parameter bit PARITY = 1'b1,
    parameter ers_pkg::par_ram_e PAR_ID = ers_pkg::PAR_ROB,
    localparam int NG = (W + ers_pkg::PAR_GRAIN - 1) / ers_pkg::PAR_GRAIN,
    localparam int WS = W + (PARITY ? NG : 0)
) (
    input  logic                       clk,
    input  logic                       rst,
    // injection broadcast
    input  ers_pkg::par_inj_t          inj,
    // write side
    input  logic                       wr_en,
    input  logic              [ W-1:0] wr_data,
    output logic              [WS-1:0] wr_store,
    // read side
    input  logic              [WS-1:0] rd_store,
    output logic              [ W-1:0] rd_data,
    output logic              [NG-1:0] rd_perr
);
  import ers_pkg::*;

  localparam int GW = PAR_GRAIN;
  localparam int WP = NG * GW;  // data padded to whole bytes

  if (W < 1) begin : g_bad_param0
    $fatal(1, "ers_ram_par: W must be at least 1");
  end

  assign rd_data = rd_store[W-1:0];

  if (PARITY) begin : g_par
    logic [WP-1:0] wr_pad;
    logic [WP-1:0] rd_pad;
    logic [NG-1:0] wr_par;
    logic [NG-1:0] flip;
    logic [PAR_CNT_W-1:0] inj_cnt_q;  // injected writes still to come
    logic inj_all_q;

    assign wr_pad = WP'(wr_data);
    assign rd_pad = WP'(rd_store[W-1:0]);

    // Injection state (control): loaded by the broadcast, counted down by the writes.
    always_ff @(posedge clk) begin
      if (rst) begin
        inj_cnt_q <= '0;
        inj_all_q <= 1'b0;
      end else if (inj.load && inj.ram == PAR_ID) begin
        inj_cnt_q <= inj.count;
        inj_all_q <= inj.all;
      end else if (wr_en && inj_cnt_q != '0) begin
        inj_cnt_q <= inj_cnt_q - PAR_CNT_W'(1);
      end
    end

    always_comb begin
      flip = '0;
      if (wr_en && inj_cnt_q != '0) flip = inj_all_q ? '1 : NG'(1);
    end

    for (genvar g = 0; g < NG; g++) begin : g_byte
      assign wr_par[g]  = ^wr_pad[g*GW+:GW] ^ flip[g];
      assign rd_perr[g] = ^rd_pad[g*GW+:GW] ^ rd_store[W+g];
    end

    assign wr_store = {wr_par, wr_data};
  end else begin : g_nopar
    logic unused_inj;
    assign unused_inj = ^{clk, rst, inj, wr_en};
    assign wr_store   = wr_data;
    assign rd_perr    = '0;
  end
endmodule
