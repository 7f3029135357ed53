// ers_rc_unpack: symbol read-out of one stream ring (byte-to-symbol gearbox).
// Lane l takes the m bits (m = 8 or 10) at ring bit address base + m*l, LSB first, as the
// dense LSB-first packing of the memory format defines them; GF(2^8) symbols sit in the low 8
// bits. The window is the three ring slots from the slot of base; the bit address is split into
// slot, byte and (GF(2^10): even) bit offset, so the path is a slot select, a byte rotate and
// a 4-way bit select per lane: no shifter wider than a lane.
// Symbol bit addresses are even (GF(2^10) symbols start at bit 0, 2, 4 or 6 of a byte), so
// base has no bit 0.
// Lanes whose bits lie outside the written data (pad and punctured lanes) read whatever the
// ring holds; the caller masks them.
// Purely combinational; no handshake.
module ers_rc_unpack #(
    parameter  int P   = 16,
    parameter  int NR  = 4,
    localparam int LP  = $clog2(P),
    localparam int L8P = LP + 3,
    localparam int RBW = L8P + $clog2(NR)
) (
    input  logic            [ NR-1:0][           8*P-1:0] mem,
    input  logic            [RBW-1:1]                     base,
    input  ers_pkg::field_e                               fld,
    output logic            [  P-1:0][ers_pkg::SYM_W-1:0] sym
);
  import ers_pkg::*;

  localparam int LNR = $clog2(NR);
  localparam int WB = 3;  // window slots
  localparam int NB = (10 * P + 6 + 7) / 8;  // bytes after the byte rotate (GF(2^10) need)

  if (NR != 4) begin : g_bad_param0
    $fatal(1, "ers_rc_unpack: the symbol ring has four slots");
  end

  logic [LNR-1:0] slot;
  logic [LP-1:0] bo;
  logic [1:0] bi;  // GF(2^10) bit offset / 2
  logic [WB*8*P-1:0] win;  // window byte b at bits 8b+7:8b
  logic [8*NB-1:0] vb;

  assign slot = base[RBW-1:L8P];
  assign bo   = base[L8P-1:3];
  assign bi   = base[2:1];

  always_comb begin
    for (int w = 0; w < WB; w++) win[8*P*w+:8*P] = mem[LNR'(slot+LNR'(w))];
  end

  // Byte rotate: vb byte j = window byte bo + j.
  always_comb begin
    for (int j = 0; j < NB; j++) vb[8*j+:8] = win[8*(32'(bo)+j)+:8];
  end

  always_comb begin
    for (int l = 0; l < P; l++) begin
      if (fld == FIELD_GF10) sym[l] = vb[10*l+2*bi+:10];
      else sym[l] = {2'b00, vb[8*l+:8]};
    end
  end
endmodule
