// ers_rbd_pos: position converter of the rebuild unit. Takes up to NL position entries a cycle
// and gives, per entry, the locator X = alpha^i and its inverse alpha^-i (square-and-multiply
// over the 10 bits of i with the constants alpha^(+-2^b): two constant multipliers per chain a
// stage), the range flag (p <= i <= n-1 and bits 15:10 zero; punctured entries always in
// range), the offset n+z-1-i of the position in the decode framing (row and lane) and the
// prefix count of the entries before it in the same transfer.
// Latency: an entry taken in cycle c leaves in cycle c+5 (out_v). Full rate, no stall: the
// consumer takes every output. Stage 0 uses in_fld; the job parameters (n, p, n+z-1) must be
// stable from the cycle after in_v on, which covers stage 1 where they are used.
module ers_rbd_pos
  import ers_pkg::*;
  import ers_rbd_pkg::*;
#(
    parameter int NL = 8,
    localparam int PRE_W = $clog2(NL + 1)
) (
    input  logic                           clk,
    input  logic                           rst,
    // entries
    input  logic                           in_v,
    input  logic   [   NL-1:0][LIST_W-1:0] in_pos,
    input  logic   [   NL-1:0]             in_en,
    input  logic                           in_punct,  // punctured positions: no range check
    input  field_e                         in_fld,
    // job parameters
    input  logic   [  N_W-1:0]             job_n,
    input  logic   [CNT_W-1:0]             job_p,
    input  logic   [  N_W-1:0]             job_nz1,   // n+z-1
    // converted entries
    output logic                           out_v,
    output logic   [   NL-1:0]             out_en,
    output logic   [   NL-1:0]             out_inr,
    output logic   [   NL-1:0][ SYM_W-1:0] out_x,
    output logic   [   NL-1:0][ SYM_W-1:0] out_xi,
    output logic   [   NL-1:0][   N_W-1:0] out_off,
    output logic   [   NL-1:0][ PRE_W-1:0] out_pre,
    output logic   [PRE_W-1:0]             out_cnt,   // entries of the transfer
    output logic                           busy       // an entry in flight
);
  localparam int NST = 5;  // stages, two exponent bits each

  if (NL < 1) begin : g_bad_nl
    $fatal(1, "ers_rbd_pos: NL must be at least 1");
  end

  typedef struct packed {
    logic en;
    logic inr;
    logic hz;  // bits 15:10 zero
    logic pu;  // punctured position
    logic [N_W-1:0] i;
    logic [N_W-1:0] off;
    logic [PRE_W-1:0] pre;
    sym_t x;
    sym_t xi;
  } ent_t;

  logic   [NST-1:0]         sv;
  field_e [NST-1:0]         sfld;
  ent_t   [NST-1:0][NL-1:0] se;
  ent_t   [NST-1:0][NL-1:0] sd;  // next value of each stage register

  // Stage inputs: entry fields and the conversion of two exponent bits per stage.
  for (genvar s = 0; s < NST; s++) begin : g_st
    localparam sym_t CX8_LO = gf_alpha_pow(1 << (2 * s), FIELD_GF8);
    localparam sym_t CX8_HI = gf_alpha_pow(1 << (2 * s + 1), FIELD_GF8);
    localparam sym_t CX10_LO = gf_alpha_pow(1 << (2 * s), FIELD_GF10);
    localparam sym_t CX10_HI = gf_alpha_pow(1 << (2 * s + 1), FIELD_GF10);
    localparam sym_t CI8_LO = gf_alpha_pow(-(1 << (2 * s)), FIELD_GF8);
    localparam sym_t CI8_HI = gf_alpha_pow(-(1 << (2 * s + 1)), FIELD_GF8);
    localparam sym_t CI10_LO = gf_alpha_pow(-(1 << (2 * s)), FIELD_GF10);
    localparam sym_t CI10_HI = gf_alpha_pow(-(1 << (2 * s + 1)), FIELD_GF10);
    field_e fld;
    assign fld = (s == 0) ? in_fld : sfld[(s>0)?s-1 : 0];
    for (genvar q = 0; q < NL; q++) begin : g_ent
      ent_t src;
      ent_t dst;
      sym_t x1;
      sym_t xi1;
      always_comb begin
        if (s == 0) begin
          src     = '0;
          src.en  = in_en[q];
          src.pu  = in_punct;
          src.hz  = (in_pos[q][LIST_W-1:N_W] == '0);
          src.i   = in_pos[q][N_W-1:0];
          src.x   = sym_t'(1);
          src.xi  = sym_t'(1);
          src.pre = '0;
          for (int r = 0; r < q; r++) begin
            src.pre = src.pre + PRE_W'(in_en[r]);
          end
        end else begin
          src = se[(s>0)?s-1 : 0][q];
        end
        dst = src;
        // Range and framing offset once the job parameters are held (stage 1).
        if (s == 1) begin
          dst.inr = src.pu || (src.hz && (src.i >= N_W'(job_p)) && (src.i < job_n));
          dst.off = job_nz1 - src.i;
        end
        x1     = src.i[2*s] ? gf_cmul(src.x, CX8_LO, CX10_LO, fld) : src.x;
        xi1    = src.i[2*s] ? gf_cmul(src.xi, CI8_LO, CI10_LO, fld) : src.xi;
        dst.x  = src.i[2*s+1] ? gf_cmul(x1, CX8_HI, CX10_HI, fld) : x1;
        dst.xi = src.i[2*s+1] ? gf_cmul(xi1, CI8_HI, CI10_HI, fld) : xi1;
      end
      assign sd[s][q] = dst;
    end
  end

  // Stage valid bits (control, reset) and stage registers (datapath, enabled by valid).
  always_ff @(posedge clk) begin
    if (rst) begin
      sv <= '0;
    end else begin
      sv <= {sv[NST-2:0], in_v};
    end
  end

  always_ff @(posedge clk) begin
    if (in_v) begin
      se[0]   <= sd[0];
      sfld[0] <= in_fld;
    end
    for (int s = 1; s < NST; s++) begin
      if (sv[s-1]) begin
        se[s]   <= sd[s];
        sfld[s] <= sfld[s-1];
      end
    end
  end

  assign out_v = sv[NST-1];
  assign busy  = |sv;
  always_comb begin
    for (int q = 0; q < NL; q++) begin
      out_en[q]  = se[NST-1][q].en;
      out_inr[q] = se[NST-1][q].inr;
      out_x[q]   = se[NST-1][q].x;
      out_xi[q]  = se[NST-1][q].xi;
      out_off[q] = se[NST-1][q].off;
      out_pre[q] = se[NST-1][q].pre;
    end
    out_cnt = se[NST-1][NL-1].pre + PRE_W'(se[NST-1][NL-1].en);
  end
endmodule
