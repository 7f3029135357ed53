// ers_jobfail_if: a datapath unit ends a job, to the queue manager's job table.
// In a cycle with valid, job slot slot fails with completion status status (the rebuild unit:
// CPL_BAD_LIST, a position out of range or repeated). The job table treats it as an AXI read
// error of the job: no new reads, issued reads drained, the job's codewords discarded, one
// completion in order after the drain; the first error of a job names it.
// No ready: the job table takes every pulse.
interface ers_jobfail_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic [JOB_W-1:0] slot;
  cpl_status_e status;

  modport src(output valid, output slot, output status);
  modport dst(input valid, input slot, input status);
  modport mon(input valid, input slot, input status);
endinterface
