// ers_chk_parity: no parity error report without an injection. Bound into ers_top on the
// collected reports (perr, one entry per RAM in par_ram_e order) and the injection broadcast.
// Simulation models of the RAMs never lose a bit, so a report of RAM r is an error unless an
// injection with COUNT > 0 was loaded for RAM r since reset. The flag per RAM is sticky ("armed
// ever"): it does not follow the count down, so a report after the injected writes have been
// used up is not flagged (the checker finds reports with no injection at all, not miscounts).
// It is cleared by the core reset, as the wrappers' injection state is.
// The specification's RAMs without a job report (write burst buffer of the completion channel,
// descriptor prefetch, trace RAM) never report with job = 1.
// No handshake; the checks start once the synchronized reset has been seen.
module ers_chk_parity #(
    parameter int N = ers_pkg::N_PAR_RAMS
) (
    input logic                      clk,
    input logic                      rst,
    input ers_pkg::par_inj_t         inj,
    input logic              [N-1:0] perr_valid,
    input logic              [N-1:0] perr_job
);
  import ers_pkg::*;

  if (N != N_PAR_RAMS) begin : g_bad_param0
    $fatal(1, "ers_chk_parity: N must be N_PAR_RAMS");
  end

  // Before the first reset every register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  logic [N-1:0] arm_now;  // an injection with COUNT > 0 is loaded for RAM r in this cycle
  logic [N-1:0] armed_q;  // such a load was seen since reset

  always_comb begin
    for (int r = 0; r < N; r++) begin
      arm_now[r] = inj.load && (inj.ram == par_ram_e'(r)) && (inj.count != '0);
    end
  end

  always @(posedge clk) begin
    if (rst) armed_q <= '0;
    else armed_q <= armed_q | arm_now;
  end

  for (genvar r = 0; r < N; r++) begin : g_ram
    a_report_armed :
    assert property (@(posedge clk) disable iff (chk_off) perr_valid[r] |-> armed_q[r])
    else $error("ers_chk_parity: RAM %0d reported a parity error, no injection since reset", r);
  end

  localparam logic [N-1:0] NO_JOB_RAMS = (N'(1) << PAR_WBUF_CPL) | (N'(1) << PAR_PREFETCH)
      | (N'(1) << PAR_TRACE);

  a_no_job_report :
  assert property (@(posedge clk) disable iff (chk_off) (perr_valid & perr_job & NO_JOB_RAMS) == '0)
  else
    $error(
        "ers_chk_parity: a RAM without job reports reported a job: 0x%0h", perr_valid & perr_job
    );
endmodule
