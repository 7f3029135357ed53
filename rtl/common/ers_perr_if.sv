// ers_perr_if: parity error reports of N RAMs, from the unit that owns them to the queue
// manager (job failure), the register block (ERR_CAUSE.PARITY, PAR_CAPTURE) and the monitor
// (counters). Entry r: valid pulses once for each word of RAM r that failed its parity check
// and was used (a word read and dropped unused is not reported); addr is its word address;
// job = 1 when the word belonged to the job in job slot slot, which then fails with status
// CPL_PARITY (job = 0: no job is affected, or the owning unit handles the job itself). At the
// top level the entries are numbered by ers_pkg::par_ram_e; in a unit, by its own list.
// Handshake: none (pulses; every receiver takes every pulse).
interface ers_perr_if #(
    parameter int N = 1
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic [N-1:0] valid;
  logic [N-1:0][PAR_ADDR_W-1:0] addr;
  logic [N-1:0] job;
  logic [N-1:0][JOB_W-1:0] slot;

  modport src(output valid, output addr, output job, output slot);
  modport dst(input valid, input addr, input job, input slot);
  modport mon(input valid, input addr, input job, input slot);
endinterface
