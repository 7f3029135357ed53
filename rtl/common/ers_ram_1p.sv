// ers_ram_1p: technology wrapper of a synchronous single-port RAM.
// One access per cycle: a write when en and we, else a read when en; read latency one cycle
// (rd_data holds the word read by the last read). No initial contents.
// Parity (PARITY = 1): one even-parity bit per byte of the word is stored beside it and checked
// on read; rd_perr[g] flags byte g of rd_data (same timing as rd_data, kept with it). The
// injection (inj, for RAM PAR_ID) inverts the stored parity of the next inj.count writes.
// Up to MAX_FLOP_BITS bits the array is built of flip-flops. A larger array is banked in
// ceil(DEPTH/256) banks and cut in ceil(WS/32) tiles (WS the width with parity) of single-port
// macros (ers_ram_sp_macro, 256x32, no write mask: every write writes whole words); a registered
// bank select picks the read bank and a hold register keeps the word read.
module ers_ram_1p #(
    parameter int W = 32,
    parameter int DEPTH = 64,
    parameter bit PARITY = 1'b1,  // store and check byte parity
    parameter ers_pkg::par_ram_e PAR_ID = ers_pkg::PAR_TRACE,  // RAM number for the injection
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int NG = (W + ers_pkg::PAR_GRAIN - 1) / ers_pkg::PAR_GRAIN  // bytes of a word
) (
    input  logic                       clk,
    input  logic                       rst,      // resets the injection state only
    // parity injection (monitor)
    input  ers_pkg::par_inj_t          inj,
    // the port
    input  logic                       en,
    input  logic                       we,
    input  logic              [AW-1:0] addr,
    input  logic              [ W-1:0] wr_data,
    output logic              [ W-1:0] rd_data,
    output logic              [NG-1:0] rd_perr   // byte g of rd_data failed its parity check
);
  import ers_pkg::*;

  localparam int NP = PARITY ? NG : 0;  // stored parity bits
  localparam int WS = W + NP;  // stored word
  localparam int MAX_FLOP_BITS = 4096;  // the layout flow's limit on a flip-flop array
  localparam int MD = 256;  // macro words
  localparam int MW = 32;  // macro bits per word
  localparam int MAW = $clog2(MD);
  localparam int N_BANKS = (DEPTH + MD - 1) / MD;
  localparam int N_TILES = (WS + MW - 1) / MW;
  localparam int BAW = (N_BANKS > 1) ? $clog2(N_BANKS) : 1;

  if (DEPTH < 2) begin : g_bad_param0
    $fatal(1, "ers_ram_1p: DEPTH must be at least 2");
  end

  // ---------------------------------------------------------------- parity and injection
  logic [WS-1:0] wr_store;  // data and parity as stored
  logic [WS-1:0] rd_store;  // data and parity as read

  ers_ram_par #(
      .W     (W),
      .PARITY(PARITY),
      .PAR_ID(PAR_ID)
  ) u_par (
      .clk     (clk),
      .rst     (rst),
      .inj     (inj),
      .wr_en   (en && we),
      .wr_data (wr_data),
      .wr_store(wr_store),
      .rd_store(rd_store),
      .rd_data (rd_data),
      .rd_perr (rd_perr)
  );

  // ---------------------------------------------------------------- storage
  if (WS * DEPTH <= MAX_FLOP_BITS) begin : g_flops
    logic [WS-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wr_store;
    end

    always_ff @(posedge clk) begin
      if (en && !we) rd_store <= mem[addr];
    end
  end else begin : g_macros
    typedef logic [N_TILES*MW-1:0] row_t;  // one bank's word, padded to whole tiles

    logic [MAW-1:0] row;
    logic [BAW-1:0] bank;
    row_t wr_word;
    row_t bank_q[N_BANKS];  // each bank's macro outputs
    logic [BAW-1:0] rd_bank_q;  // bank of the read issued last cycle
    // A read was issued last cycle, so the macros drive its word. Not reset (the wrapper has no
    // reset): before the first read rd_data is undefined either way.
    logic rd_vld_q;
    logic [WS-1:0] hold_q;  // word of the last read, for the cycles without a read
    logic [WS-1:0] rd_word;

    assign row     = MAW'(addr);
    assign wr_word = row_t'(wr_store);

    if (N_BANKS > 1) begin : g_bank_sel
      assign bank = BAW'(addr >> MAW);
    end else begin : g_one_bank
      logic unused_hi;
      assign unused_hi = ^addr;
      assign bank      = '0;
    end

    for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
      for (genvar t = 0; t < N_TILES; t++) begin : g_tile
        ers_ram_sp_macro #(
            .MD(MD),
            .MW(MW)
        ) u_sp (
            .clk    (clk),
            .ce     (en && (bank == BAW'(b))),
            .we     (we),
            .addr   (row),
            .wr_data(wr_word[t*MW+:MW]),
            .rd_data(bank_q[b][t*MW+:MW])
        );
      end
    end

    always_ff @(posedge clk) begin
      rd_vld_q <= en && !we;
      if (en && !we) rd_bank_q <= bank;
    end

    always_comb begin
      rd_word = WS'(bank_q[0]);
      for (int b = 1; b < N_BANKS; b++) begin
        if (rd_bank_q == BAW'(b)) rd_word = WS'(bank_q[b]);
      end
    end

    always_ff @(posedge clk) begin
      if (rd_vld_q) hold_q <= rd_word;
    end

    assign rd_store = rd_vld_q ? rd_word : hold_q;

    if (N_TILES * MW > WS) begin : g_pad
      logic               unused_pad;
      logic [N_BANKS-1:0] unused_rd_pad;
      assign unused_pad = ^{wr_word[N_TILES*MW-1:WS]};
      for (genvar b = 0; b < N_BANKS; b++) begin : g_rd_pad
        assign unused_rd_pad[b] = ^{bank_q[b][N_TILES*MW-1:WS]};
      end
    end
  end
endmodule
