// ers_prof_gen: generator polynomial engine of the profile unit.
// Computes g(x) = prod_{j<nk} (x - alpha^(fcr+j)) over the selected field and writes its
// 2*T_MAX+1 coefficients, lowest degree first, one per cycle on the write port.
// Structure: the coefficients circulate in a ring of L = 2*T_MAX+1 registers, one coefficient
// per register, lowest degree leading. The first GEN_STAGES registers are multiply stages:
// stage m multiplies the passing polynomial by (x + r_m), y_i = x_(i-1) + r_m * x_i, with one
// variable multiply and one XOR. A pass of the ring (L cycles) applies GEN_STAGES roots; a
// stage whose root index has reached nk passes its input through. After ceil(nk/GEN_STAGES)
// passes one more pass reads the finished coefficients out of the ring's last register.
// Latency: (ceil(nk/GEN_STAGES)+1)*L cycles from start to the last write (165 cycles for
// nk = 16, T_MAX = 16). Handshake: start is a one-cycle pulse while busy is low; busy is high
// from the next cycle until the last coefficient is written.
module ers_prof_gen #(
    parameter int T_MAX = 16,
    localparam int L = 2 * T_MAX + 1,
    localparam int IW = $clog2(L)
) (
    input  logic                                 clk,
    input  logic                                 rst,
    // start: field, parity count and alpha^fcr (the first root)
    input  logic                                 start,
    input  ers_pkg::field_e                      fld,
    input  logic            [ers_pkg::CNT_W-1:0] nk,
    input  ers_pkg::sym_t                        a_fcr,
    output logic                                 busy,
    // coefficient write port
    output logic                                 wr_en,
    output logic            [            IW-1:0] wr_idx,
    output ers_pkg::sym_t                        wr_data
);
  import ers_pkg::*;

  localparam int GEN_STAGES = 4;
  localparam int JW = CNT_W + 1;

  if (T_MAX < 2) begin : g_bad_param0
    $fatal(1, "ers_prof_gen: T_MAX must be at least 2 (ring longer than its multiply stages)");
  end

  // Constant multiplier by c8 (GF(2^8)) or c10 (GF(2^10)), selected by the field.
  function automatic sym_t mul_const(input sym_t x, input sym_t c8, input sym_t c10,
                                     input field_e f);
    return (f == FIELD_GF10) ? gf_mul(x, c10, FIELD_GF10) : gf_mul(x, c8, FIELD_GF8);
  endfunction

  // alpha^GEN_STAGES: a stage's root advances by GEN_STAGES powers per pass.
  localparam sym_t STEP8 = gf_alpha_pow(GEN_STAGES, FIELD_GF8);
  localparam sym_t STEP10 = gf_alpha_pow(GEN_STAGES, FIELD_GF10);

  // ---------------------------------------------------------------- control state
  logic               run_q;  // ring running
  logic               first_q;  // first pass: stage 0 takes the constant polynomial 1
  logic   [   IW-1:0] pos_q;  // coefficient index at the input of stage 0
  logic   [     JW:0] base_q;  // roots applied by stage 0 before the current pass
  field_e             fld_q;
  logic   [CNT_W-1:0] nk_q;
  logic               drain;  // read-out pass: every root applied
  logic               pass_end;

  assign drain    = (base_q >= (JW + 1)'(nk_q));
  assign pass_end = (pos_q == IW'(L - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      run_q   <= 1'b0;
      first_q <= 1'b0;
      pos_q   <= '0;
      base_q  <= '0;
      fld_q   <= FIELD_GF8;
      nk_q    <= '0;
    end else if (start && !run_q) begin
      run_q   <= 1'b1;
      first_q <= 1'b1;
      pos_q   <= '0;
      base_q  <= '0;
      fld_q   <= fld;
      nk_q    <= nk;
    end else if (run_q) begin
      pos_q <= pass_end ? '0 : pos_q + IW'(1);
      if (pass_end) begin
        first_q <= 1'b0;
        base_q  <= base_q + (JW + 1)'(GEN_STAGES);
        if (drain) run_q <= 1'b0;
      end
    end
  end

  assign busy = run_q;

  // ---------------------------------------------------------------- ring and multiply stages
  sym_t ring_q[L];
  sym_t stage_in[GEN_STAGES];
  sym_t stage_out[GEN_STAGES];
  sym_t prev_q[GEN_STAGES];  // previous input of each stage (coefficient i-1)
  sym_t root_q[GEN_STAGES];  // current root of each stage
  logic [JW-1:0] ridx_q[GEN_STAGES];  // index j of that root, alpha^(fcr+j)

  for (genvar m = 0; m < GEN_STAGES; m++) begin : g_stage
    logic head;  // coefficient 0 at the stage input: no lower coefficient to add
    logic last;  // coefficient L-1 at the stage input: the stage moves to its next root
    logic apply;
    logic live;  // the stage has started its first pass (stages m > 0 start m cycles late)
    sym_t prod;
    // alpha^m: stage m starts with root alpha^(fcr+m).
    localparam sym_t INIT8 = gf_alpha_pow(m, FIELD_GF8);
    localparam sym_t INIT10 = gf_alpha_pow(m, FIELD_GF10);

    if (m == 0) begin : g_in0
      assign stage_in[m] = first_q ? ((pos_q == '0) ? sym_t'(1) : '0) : ring_q[L-1];
      assign live = 1'b1;
    end else begin : g_in
      assign stage_in[m] = ring_q[m-1];
      assign live = !first_q || (pos_q >= IW'(m));
    end

    assign head = (pos_q == IW'(m));
    assign last = (pos_q == IW'((m + L - 1) % L));
    assign apply = (ridx_q[m] < JW'(nk_q));
    assign prod = gf_mul(root_q[m], stage_in[m], fld_q);
    assign stage_out[m] = apply ? ((head ? '0 : prev_q[m]) ^ prod) : stage_in[m];

    // The root index is control state (it decides apply): reset, so that it is never unknown,
    // also in a four-state simulation of the netlist, where a load folded into gates with the
    // register's own output would keep an unknown index unknown.
    always_ff @(posedge clk) begin
      if (rst) begin
        ridx_q[m] <= JW'(m);
      end else if (start && !run_q) begin
        ridx_q[m] <= JW'(m);
      end else if (run_q && last && live) begin
        ridx_q[m] <= ridx_q[m] + JW'(GEN_STAGES);
      end
    end

    always_ff @(posedge clk) begin
      if (start && !run_q) begin
        root_q[m] <= mul_const(a_fcr, INIT8, INIT10, fld);
      end else if (run_q && last && live) begin
        root_q[m] <= mul_const(root_q[m], STEP8, STEP10, fld_q);
      end
      if (run_q) prev_q[m] <= stage_in[m];
    end
  end

  always_ff @(posedge clk) begin
    if (run_q) begin
      for (int i = 0; i < L; i++) begin
        if (i < GEN_STAGES) ring_q[i] <= stage_out[i];
        else ring_q[i] <= ring_q[i-1];
      end
    end
  end

  // ---------------------------------------------------------------- read-out
  // In the read-out pass the ring's last register holds coefficient pos_q of the result.
  assign wr_en   = run_q && drain;
  assign wr_idx  = pos_q;
  assign wr_data = ring_q[L-1];
endmodule
