// ers_dbg_pconst: debug-window read of the profile constants (ers_prof_if), one word per
// constant: profile p at W_PCONST + p*PCONST_STRIDE, the constant at the PC_* offsets of
// ers_reg_pkg. The tables are registers of the profile unit, read here through the interface's
// user modport, so a read shares no RAM port with the datapath and never delays it.
// hit decodes addr combinationally (a listed constant of a present profile). The read is a
// multiplexer in two register stages: the first selects, for each constant group, the entry of
// the addressed profile (an entry select and an 8:1 profile select), the second the group.
// Latency: rdata holds the addressed constant two clock edges after addr is stable with en
// high (the register bus holds addr for the whole request). Handshake: none (en, addr in).
module ers_dbg_pconst
  import ers_pkg::*;
  import ers_reg_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input  logic                   clk,
    // profile table and constants (read only)
           ers_prof_if.user        prof,
    // window word address (byte address bits 15:2, held stable while en is high) and the read
    input  logic            [15:2] addr,
    input  logic                   en,
    output logic                   hit,
    output logic            [31:0] rdata
);
  localparam int L = 2 * T_MAX + 1;
  localparam int N_SCALAR = 10;
  localparam int N_GRP = 5;  // scalars, syn_scale0, forney0, chien_off, gen

  typedef enum logic [2:0] {
    GRP_SCALAR,
    GRP_SYN_SCALE0,
    GRP_FORNEY0,
    GRP_CHIEN_OFF,
    GRP_GEN,
    GRP_NONE
  } grp_e;

  if (P > 32 || L > 64 || N_PROFILES > 8) begin : g_bad_param
    $fatal(1, "ers_dbg_pconst: the window layout holds P <= 32, 2*T_MAX+1 <= 64, 8 profiles");
  end

  logic [      7:0]       woff;  // word offset in the profile's block
  logic [      2:0]       pidx;
  logic [      3:0]       sc_idx;
  logic [      4:0]       lane_idx;
  logic [      5:0]       coef_idx;
  grp_e                   grp;
  logic                   entry_ok;
  logic [N_GRP-1:0][31:0] word_q;  // stage 1: entry of each group
  grp_e                   grp_q;

  // ---------------------------------------------------------------- address decode
  assign woff = addr[9:2];
  assign pidx = addr[12:10];
  assign sc_idx = woff[3:0];
  assign lane_idx = woff[4:0];
  assign coef_idx = woff[5:0];

  always_comb begin
    grp = GRP_NONE;
    entry_ok = 1'b0;
    if (woff[7:4] == 4'h0) begin
      grp = GRP_SCALAR;
      entry_ok = 32'(sc_idx) < N_SCALAR;
    end else if (woff[7:5] == 3'b010) begin
      grp = GRP_SYN_SCALE0;
      entry_ok = 32'(lane_idx) < P;
    end else if (woff[7:5] == 3'b011) begin
      grp = GRP_FORNEY0;
      entry_ok = 32'(lane_idx) < P;
    end else if (woff[7:6] == 2'b10) begin
      grp = GRP_CHIEN_OFF;
      entry_ok = 32'(coef_idx) < L;
    end else if (woff[7:6] == 2'b11) begin
      grp = GRP_GEN;
      entry_ok = 32'(coef_idx) < L;
    end
  end

  assign hit = (addr[15:13] == W_PCONST[15:13]) && (32'(pidx) < N_PROFILES) && entry_ok;

  // ---------------------------------------------------------------- stage 1: entry per group
  always_ff @(posedge clk) begin
    if (en) begin
      word_q <= '0;
      for (int p = 0; p < N_PROFILES; p++) begin
        if (pidx == 3'(p)) begin
          unique case (sc_idx)
            4'd0: word_q[GRP_SCALAR] <= 32'(prof.nk[p]);
            4'd1: word_q[GRP_SCALAR] <= 32'(prof.pad[p]);
            4'd2: word_q[GRP_SCALAR] <= 32'(prof.beats[p]);
            4'd3: word_q[GRP_SCALAR] <= 32'(prof.enc_beats[p]);
            4'd4: word_q[GRP_SCALAR] <= 32'(prof.cw_bytes[p]);
            4'd5: word_q[GRP_SCALAR] <= 32'(prof.msg_bytes[p]);
            4'd6: word_q[GRP_SCALAR] <= 32'(prof.bmp_bytes[p]);
            4'd7: word_q[GRP_SCALAR] <= 32'(prof.syn_step[p]);
            4'd8: word_q[GRP_SCALAR] <= 32'(prof.pos_top[p]);
            4'd9: word_q[GRP_SCALAR] <= 32'(prof.forney_step[p]);
            default: ;
          endcase
          for (int l = 0; l < P; l++) begin
            if (lane_idx == 5'(l)) begin
              word_q[GRP_SYN_SCALE0] <= 32'(prof.syn_scale0[p][l]);
              word_q[GRP_FORNEY0] <= 32'(prof.forney0[p][l]);
            end
          end
          for (int j = 0; j < L; j++) begin
            if (coef_idx == 6'(j)) begin
              word_q[GRP_CHIEN_OFF] <= 32'(prof.chien_off[p][j]);
              word_q[GRP_GEN] <= 32'(prof.gen[p][j]);
            end
          end
        end
      end
      grp_q <= grp;
    end
  end

  // ---------------------------------------------------------------- stage 2: group
  always_ff @(posedge clk) begin
    if (en) begin
      rdata <= '0;
      for (int g = 0; g < N_GRP; g++) begin
        if (grp_q == grp_e'(g)) rdata <= word_q[g];
      end
    end
  end
endmodule
