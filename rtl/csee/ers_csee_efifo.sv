// ers_csee_efifo: erasure-flag FIFO of the decision scan, two rows of P flags per entry.
// Write side: the decode stream's beats (erasure flags and last beat), row 0 of a codeword first.
// The first row of a pair waits in a hold register and the entry is written with the second; a
// codeword's last row closes its entry, so an entry never holds rows of two codewords and a
// codeword of odd B fills its last entry half (second row zero). Each entry carries the flag of
// the codeword's last row.
// Read side: the decision scan pops one entry per pair row while rd_avail; the entry's flags
// are on rd_era and rd_last in the cycle after the pop (the read latency of ers_ram_1r1w).
// rd_era lane l < P is the first row's lane l, lane P+l the second row's lane l. Parity:
// rd_perr (any byte of the entry failed its check) and rd_addr (its word) come with rd_era.
// Latency: an entry can be popped from the cycle after its write.
// Handshakes: wr_valid/wr_ready, wr_ready a register (room for one more entry, not counting
// the hold register); rd_avail a register (an entry is stored); no pop without rd_avail.
module ers_csee_efifo #(
    parameter int P = 16,
    parameter int DEPTH = 128,
    localparam int CW = $clog2(DEPTH + 1),
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                        clk,
    input  logic                        rst,
    input  ers_pkg::par_inj_t           par_inj,   // parity injection (monitor)
    // decode stream beats (erasure flags of P lanes, last beat of the codeword)
    input  logic                        wr_valid,
    output logic                        wr_ready,
    input  logic              [  P-1:0] wr_era,
    input  logic                        wr_eof,
    // entries, one per pair row
    output logic                        rd_avail,
    input  logic                        rd_pop,
    output logic              [2*P-1:0] rd_era,
    output logic                        rd_last,
    output logic                        rd_perr,   // the entry failed its parity check
    output logic              [ AW-1:0] rd_addr,   // word address of the entry
    // stored entries
    output logic              [ CW-1:0] count
);
  localparam int ENTRY_W = 2 * P + 1;  // second row, first row, last row of the codeword

  if (P < 1 || P > 32) begin : g_bad_param0
    $fatal(1, "ers_csee_efifo: P must be in 1..32");
  end
  if (DEPTH < 2) begin : g_bad_param1
    $fatal(1, "ers_csee_efifo: DEPTH must be at least 2");
  end

  logic               take;
  logic               wr_en;
  logic [ENTRY_W-1:0] wr_data;
  logic [ENTRY_W-1:0] rd_data;
  logic               hold_vld;
  logic [      P-1:0] hold_era;
  logic [     AW-1:0] wr_ptr;
  logic [     AW-1:0] rd_ptr;
  logic [     CW-1:0] count_nx;
  logic               ready_q;

  assign take = wr_valid && ready_q;
  // The second row of a pair, or a codeword's last row, writes the entry.
  assign wr_en = take && (hold_vld || wr_eof);
  assign wr_data = hold_vld ? {wr_era, hold_era, wr_eof} : {P'(0), wr_era, wr_eof};

  // Pointer wrap by compare: DEPTH need not be a power of two.
  function automatic logic [AW-1:0] ptr_next(input logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  always_comb begin : p_count
    count_nx = count;
    if (wr_en && !rd_pop) count_nx = count + CW'(1);
    else if (rd_pop && !wr_en) count_nx = count - CW'(1);
  end

  // Control: hold state, pointers, count and the registered ready. A write never meets a read of
  // the same word: the read address holds a stored entry and the write address a free one.
  always_ff @(posedge clk) begin
    if (rst) begin
      hold_vld <= 1'b0;
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      count    <= '0;
      ready_q  <= 1'b1;
    end else begin
      if (take) hold_vld <= !hold_vld && !wr_eof;
      if (wr_en) wr_ptr <= ptr_next(wr_ptr);
      if (rd_pop) rd_ptr <= ptr_next(rd_ptr);
      count   <= count_nx;
      ready_q <= (count_nx < CW'(DEPTH));
    end
  end

  // Datapath: the first row of a pair.
  always_ff @(posedge clk) begin
    if (take && !hold_vld) hold_era <= wr_era;
  end

  // Datapath: the word address of the entry read, kept with its data.
  always_ff @(posedge clk) begin
    if (rd_pop) rd_addr <= rd_ptr;
  end

  // failing bytes of the word read
  logic [(ENTRY_W + ers_pkg::PAR_GRAIN-1)/ers_pkg::PAR_GRAIN-1:0] perr_ram;
  assign rd_perr = |perr_ram;
  ers_ram_1r1w #(
      .W     (ENTRY_W),
      .DEPTH (DEPTH),
      .PAR_ID(ers_pkg::PAR_EFLAGS)
  ) u_ram (
      .clk    (clk),
      .rst    (rst),
      .inj    (par_inj),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr),
      .wr_data(wr_data),
      .rd_en  (rd_pop),
      .rd_addr(rd_ptr),
      .rd_data(rd_data),
      .rd_perr(perr_ram)
  );

  assign wr_ready = ready_q;
  assign rd_avail = (count != '0);
  assign {rd_era, rd_last} = rd_data;
endmodule
