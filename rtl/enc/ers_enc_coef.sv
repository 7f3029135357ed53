// ers_enc_coef: computes the encoder's coefficient matrix for one profile.
// With D = 2*T_MAX-(n-k) and G(x) = x^D g(x) (monic, degree 2*T_MAX), row q of the matrix is
// C[q] = x^(2*T_MAX+q) mod G: C[0] holds the low coefficients of G, C[q+1] = x*C[q] mod G =
// (C[q] shifted up by one) + C[q][top] * C[0].
// Sequence after start: load g(x) (one cycle), shift it up D times (one position per cycle),
// then one row per cycle with 2*T_MAX variable multipliers. done pulses when all P rows hold;
// busy is high from start to done. Latency: D + P + 1 cycles.
module ers_enc_coef #(
    parameter int P = 16,
    parameter int T_MAX = 16
) (
    input  logic                                                                   clk,
    input  logic                                                                   rst,
    // control
    input  logic                                                                   start,
    input  logic            [ers_pkg::PROF_W-1:0]                                  prof_idx,
           ers_prof_if.user                                                        prof,
    output logic                                                                   busy,
    output logic                                                                   done,
    // matrix, row q = x^(2*T_MAX+q) mod G
    output logic            [              P-1:0][2*T_MAX-1:0][ers_pkg::SYM_W-1:0] coef
);
  import ers_pkg::*;

  localparam int NR = 2 * T_MAX;
  localparam int ROW_W = $clog2(P + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SHIFT,
    ST_ROWS
  } state_e;

  state_e                        state;
  logic   [CNT_W-1:0]            shift_left;  // shifts still to do
  logic   [ROW_W-1:0]            row;  // next row to compute
  logic   [   NR-1:0][SYM_W-1:0] g_shift;  // g(x) x^(shifts done), monic term dropped
  field_e                        field;
  logic   [   NR-1:0][SYM_W-1:0] row_next;
  logic   [   NR-1:0][SYM_W-1:0] prev_row;

  assign busy = (state != ST_IDLE);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
      done <= 1'b0;
      shift_left <= '0;
      row <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_SHIFT;
            shift_left <= CNT_W'(NR) - prof.nk[prof_idx];
          end
        end
        ST_SHIFT: begin
          if (shift_left == '0) begin
            state <= ST_ROWS;
            row   <= ROW_W'(1);
          end else begin
            shift_left <= shift_left - CNT_W'(1);
          end
        end
        ST_ROWS: begin
          if (row == ROW_W'(P)) begin
            state <= ST_IDLE;
            done  <= 1'b1;
          end else begin
            row <= row + ROW_W'(1);
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      g_shift <= prof.gen[prof_idx][NR-1:0];
      field   <= prof.cfg[prof_idx].field;
    end else if (state == ST_SHIFT && shift_left != '0) begin
      g_shift <= {g_shift[NR-2:0], SYM_W'(0)};
    end
  end

  // Row q from row q-1: shift up by one, fold the overflowing top symbol back through C[0].
  always_comb begin
    prev_row = coef[0];
    for (int q = 1; q < P; q++) begin
      if (row == ROW_W'(q)) prev_row = coef[q-1];
    end
    for (int j = 0; j < NR; j++) begin
      row_next[j] = (j > 0) ? prev_row[j-1] : '0;
      row_next[j] = row_next[j] ^ gf_mul(prev_row[NR-1], coef[0][j], field);
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_SHIFT && shift_left == '0) begin
      coef[0] <= g_shift;
    end
    for (int q = 1; q < P; q++) begin
      if (state == ST_ROWS && row == ROW_W'(q)) coef[q] <= row_next;
    end
  end
endmodule
