// ers_rc_vote: per-symbol vote of the three-copy combiner.
// Three copies: the symbol is the majority where two copies agree; where no two agree the
// lane is an erasure (copy 0's symbol). Two copies: a disagreement is an erasure (copy 0's
// symbol). strict (the job's strict-vote flag) makes every lane on which the three copies do
// not all agree an erasure, with the same symbol as above; with two copies it changes nothing.
// Depth: one 10-bit equality per pair and a 3:1 select per lane. Purely combinational.
module ers_rc_vote #(
    parameter int P = 16
) (
    input  logic [P-1:0][ers_pkg::SYM_W-1:0] s0,
    input  logic [P-1:0][ers_pkg::SYM_W-1:0] s1,
    input  logic [P-1:0][ers_pkg::SYM_W-1:0] s2,
    input  logic                             three,   // three copies (else two)
    input  logic                             strict,
    output logic [P-1:0][ers_pkg::SYM_W-1:0] sym,
    output logic [P-1:0]                     dis      // disagreement: erasure
);
  always_comb begin
    for (int l = 0; l < P; l++) begin
      logic eq01;
      logic eq02;
      logic eq12;
      eq01 = (s0[l] == s1[l]);
      eq02 = (s0[l] == s2[l]);
      eq12 = (s1[l] == s2[l]);
      if (!three) begin
        sym[l] = s0[l];
        dis[l] = !eq01;
      end else begin
        sym[l] = (!eq01 && !eq02 && eq12) ? s1[l] : s0[l];
        dis[l] = strict ? !(eq01 && eq02) : !(eq01 || eq02 || eq12);
      end
    end
  end
endmodule
