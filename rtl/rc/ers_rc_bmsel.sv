// ers_rc_bmsel: erasure-bitmap read-out of the bitmap stream ring.
// Output bit l is the ring bit at address base + l (one bitmap bit per transmitted symbol,
// LSB first). The window is the two ring slots from the slot of base; the address is split
// into slot, byte and bit offset: a slot select, a byte rotate of a few bytes and an 8-way bit
// select. Bits of pad and punctured lanes are read from wherever base points; the caller
// masks them.
// Purely combinational; no handshake.
module ers_rc_bmsel #(
    parameter  int P   = 16,
    parameter  int NR  = 2,
    localparam int LP  = $clog2(P),
    localparam int L8P = LP + 3,
    localparam int RBW = L8P + $clog2(NR)
) (
    input  logic [ NR-1:0][8*P-1:0] mem,
    input  logic [RBW-1:0]          base,
    output logic [  P-1:0]          bits
);
  localparam int LNR = $clog2(NR);
  localparam int NBB = (P + 7 + 7) / 8;  // bytes after the byte rotate

  if (NR != 2) begin : g_bad_param0
    $fatal(1, "ers_rc_bmsel: the bitmap ring has two slots");
  end

  logic [LNR-1:0] slot;
  logic [LP-1:0] bo;
  logic [2:0] bi;
  logic [2*8*P-1:0] win;
  logic [8*NBB-1:0] vb;

  assign slot = base[RBW-1:L8P];
  assign bo   = base[L8P-1:3];
  assign bi   = base[2:0];
  assign win  = {mem[LNR'(slot+LNR'(1))], mem[slot]};

  always_comb begin
    for (int j = 0; j < NBB; j++) vb[8*j+:8] = win[8*(32'(bo)+j)+:8];
  end

  assign bits = vb[int'(bi)+:P];
endmodule
