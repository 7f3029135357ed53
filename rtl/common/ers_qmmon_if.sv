// ers_qmmon_if: queue manager state and events observed by the debug and performance monitor.
// Ring pointers and sizes per queue (registers of the queue manager), the dispatch of a job into
// a slot (alloc: slot and queue; info two cycles later: the job facts with the tag), the hand-off
// of a completion entry to the writer, and the first cycle of a queue abort.
// No handshake: alloc, info, cpl and abort are one-cycle pulses; the monitor registers every
// signal on arrival, takes every pulse and never drives anything back.
interface ers_qmmon_if #(
    parameter int N_QUEUES = 8
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  localparam int RING_W = 16;

  logic [N_QUEUES-1:0][RING_W-1:0] sq_head;  // next descriptor the engine fetches
  logic [N_QUEUES-1:0][RING_W-1:0] sq_tail;  // software doorbell
  logic [N_QUEUES-1:0][RING_W-1:0] sq_size;
  logic [N_QUEUES-1:0][RING_W-1:0] cq_head;  // software doorbell
  logic [N_QUEUES-1:0][RING_W-1:0] cq_tail;  // next entry the engine writes
  logic [N_QUEUES-1:0][RING_W-1:0] cq_size;
  logic alloc_valid;  // a job took a slot
  logic [JOB_W-1:0] alloc_slot;
  logic [QUEUE_W-1:0] alloc_queue;
  logic info_valid;  // the job's checks resolved (two cycles after its alloc)
  logic [JOB_W-1:0] info_slot;
  logic [TAG_W-1:0] info_tag;
  logic [CW_IDX_W-1:0] info_count;
  logic info_encode;
  logic [PROF_W-1:0] info_prof;
  logic [7:0] info_status;  // completion status code of the checks (0: passed)
  logic cpl_valid;  // a completion entry was taken by the writer
  logic [JOB_W-1:0] cpl_slot;
  logic [TAG_W-1:0] cpl_tag;  // fields of the completion entry
  logic [7:0] cpl_status;
  logic [QUEUE_W-1:0] cpl_queue;
  logic [15:0] cpl_ncw;
  logic [31:0] cpl_nsym;
  logic [N_QUEUES-1:0] abort_start;  // first cycle of a queue abort

  modport src(
      output sq_head,
      output sq_tail,
      output sq_size,
      output cq_head,
      output cq_tail,
      output cq_size,
      output alloc_valid,
      output alloc_slot,
      output alloc_queue,
      output info_valid,
      output info_slot,
      output info_tag,
      output info_count,
      output info_encode,
      output info_prof,
      output info_status,
      output cpl_valid,
      output cpl_slot,
      output cpl_tag,
      output cpl_status,
      output cpl_queue,
      output cpl_ncw,
      output cpl_nsym,
      output abort_start
  );
  modport mon(
      input sq_head,
      input sq_tail,
      input sq_size,
      input cq_head,
      input cq_tail,
      input cq_size,
      input alloc_valid,
      input alloc_slot,
      input alloc_queue,
      input info_valid,
      input info_slot,
      input info_tag,
      input info_count,
      input info_encode,
      input info_prof,
      input info_status,
      input cpl_valid,
      input cpl_slot,
      input cpl_tag,
      input cpl_status,
      input cpl_queue,
      input cpl_ncw,
      input cpl_nsym,
      input abort_start
  );
endinterface
