// ers_ram_1r1w: technology wrapper of a synchronous RAM with one write and one read port.
// Read latency one cycle: rd_data holds the word at rd_addr of the previous cycle with rd_en,
// and keeps it until the next read. A read of the address written in the same cycle returns the
// old word in simulation; the macros leave it undefined, and no user reads a word in the cycle
// it is written. No initial contents: the users never use a word not yet written.
// Parity (PARITY = 1): one even-parity bit per byte of the word is stored beside it and checked
// on read; rd_perr[g] flags byte g of rd_data (same timing as rd_data, kept with it). The
// injection (inj, for RAM PAR_ID) inverts the stored parity of the next inj.count writes.
// Up to MAX_FLOP_BITS bits the array is built of flip-flops. A larger array is banked and tiled
// from register-file macros (ers_ram_rf_macro): the depth picks the macro (32x46 up to 32 words,
// 64x64 up to 64, else 128x64 in ceil(DEPTH/128) banks), the width with parity is cut in
// ceil(WS/MW) tiles; a registered bank select picks the read bank, and a hold register keeps the
// word read.
module ers_ram_1r1w #(
    parameter int W = 32,
    parameter int DEPTH = 64,
    parameter bit PARITY = 1'b1,  // store and check byte parity
    parameter ers_pkg::par_ram_e PAR_ID = ers_pkg::PAR_ROB,  // RAM number for the injection
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int NG = (W + ers_pkg::PAR_GRAIN - 1) / ers_pkg::PAR_GRAIN  // bytes of a word
) (
    input  logic                       clk,
    input  logic                       rst,      // resets the injection state only
    // parity injection (monitor)
    input  ers_pkg::par_inj_t          inj,
    // write port
    input  logic                       wr_en,
    input  logic              [AW-1:0] wr_addr,
    input  logic              [ W-1:0] wr_data,
    // read port
    input  logic                       rd_en,
    input  logic              [AW-1:0] rd_addr,
    output logic              [ W-1:0] rd_data,
    output logic              [NG-1:0] rd_perr   // byte g of rd_data failed its parity check
);
  import ers_pkg::*;

  localparam int NP = PARITY ? NG : 0;  // stored parity bits
  localparam int WS = W + NP;  // stored word
  localparam int MAX_FLOP_BITS = 4096;  // the layout flow's limit on a flip-flop array
  localparam int MD = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;  // macro words
  localparam int MW = (MD == 32) ? 46 : 64;  // macro bits per word
  localparam int MAW = $clog2(MD);  // macro address bits
  localparam int N_BANKS = (DEPTH + MD - 1) / MD;
  localparam int N_TILES = (WS + MW - 1) / MW;
  localparam int BAW = (N_BANKS > 1) ? $clog2(N_BANKS) : 1;  // bank index bits

  if (DEPTH < 2) begin : g_bad_param0
    $fatal(1, "ers_ram_1r1w: DEPTH must be at least 2");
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
      .wr_en   (wr_en),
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
      if (wr_en) mem[wr_addr] <= wr_store;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_store <= mem[rd_addr];
    end
  end else begin : g_macros
    typedef logic [N_TILES*MW-1:0] row_t;  // one bank's word, padded to whole tiles

    logic [MAW-1:0] wr_row;
    logic [MAW-1:0] rd_row;
    logic [BAW-1:0] wr_bank;
    logic [BAW-1:0] rd_bank;
    row_t wr_word;
    row_t bank_q[N_BANKS];  // each bank's macro outputs
    logic [BAW-1:0] rd_bank_q;  // bank of the read issued last cycle
    // A read was issued last cycle, so the macros drive its word. Not reset (the wrapper has no
    // reset): before the first read rd_data is undefined either way.
    logic rd_vld_q;
    logic [WS-1:0] hold_q;  // word of the last read, for the cycles without a read
    logic [WS-1:0] rd_word;

    assign wr_row  = MAW'(wr_addr);
    assign rd_row  = MAW'(rd_addr);
    assign wr_word = row_t'(wr_store);

    if (N_BANKS > 1) begin : g_bank_sel
      assign wr_bank = BAW'(wr_addr >> MAW);
      assign rd_bank = BAW'(rd_addr >> MAW);
    end else begin : g_one_bank
      logic unused_hi;
      assign unused_hi = ^{wr_addr, rd_addr};
      assign wr_bank   = '0;
      assign rd_bank   = '0;
    end

    for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
      for (genvar t = 0; t < N_TILES; t++) begin : g_tile
        ers_ram_rf_macro #(
            .MD(MD),
            .MW(MW)
        ) u_rf (
            .clk    (clk),
            .wr_en  (wr_en && (wr_bank == BAW'(b))),
            .wr_addr(wr_row),
            .wr_data(wr_word[t*MW+:MW]),
            .rd_en  (rd_en && (rd_bank == BAW'(b))),
            .rd_addr(rd_row),
            .rd_data(bank_q[b][t*MW+:MW])
        );
      end
    end

    // Control: which bank answers, and whether the macros drive a fresh word.
    always_ff @(posedge clk) begin
      rd_vld_q <= rd_en;
      if (rd_en) rd_bank_q <= rd_bank;
    end

    // Datapath: the fresh word, else the word held since the last read.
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
      logic unused_pad;
      logic [N_BANKS-1:0] unused_rd_pad;
      assign unused_pad = ^{wr_word[N_TILES*MW-1:WS]};
      for (genvar b = 0; b < N_BANKS; b++) begin : g_rd_pad
        assign unused_rd_pad[b] = ^{bank_q[b][N_TILES*MW-1:WS]};
      end
    end
  end
endmodule
