// ers_qm_pkg: sizes and internal records of the queue manager (ers_qm and its sub-blocks).
// Prefetch buffer depth, outstanding limits, the prefetch entry kept per descriptor, the job
// facts fixed by the dispatch checks, and the completion record handed to the writer.
// No logic, no state.
package ers_qm_pkg;
  import ers_pkg::*;

  // ---------------------------------------------------------------- sizes
  localparam int RING_W = 16;  // ring index and ring size width (2..65535 entries)
  localparam int PF_DEPTH = 4;  // prefetched descriptors per queue
  localparam int PF_PTR_W = 2;  // index inside one queue's prefetch buffer
  localparam int PF_CNT_W = 3;  // 0..PF_DEPTH
  localparam int FETCH_MIN = 2;  // free entries that start a refill burst
  localparam int RAM_FLOP_BITS = 4096;  // RAM wrappers: arrays up to this size are flip-flops
  localparam int FQ_DEPTH = 8;  // descriptor fetch commands outstanding
  localparam int CPL_OUTST = 8;  // completion writes awaiting their wrdone
  localparam int XLEN_W = 27;  // count x codeword bytes (65535 x 1279 < 2^27)
  localparam int RDP_W = 3;  // read commands of one job still to complete (up to 4)
  localparam int WRP_W = 2;  // write commands of one job still to complete (up to 2)
  localparam int DESC_SHIFT = 5;  // log2 of the descriptor size
  localparam int CPL_SHIFT = 4;  // log2 of the completion entry size
  localparam int EXT_W = ADDR_W - DESC_ADDR_W;  // address extension (ADDR_EXT) bits
  // Descriptor bits kept in the prefetch buffer: the reserved fields (bits 15:12 and 55:54,
  // zero by the memory format, never checked) are dropped; n_list (53:48) is kept.
  localparam int RSV0_LSB = 12;
  localparam int RSV0_W = 4;
  localparam int RSV1_LSB = DESC_NLIST_LSB + DESC_NLIST_W;
  localparam int RSV1_W = 2;
  localparam int PFD_W = DESC_W - RSV0_W - RSV1_W;

  // Position of descriptor bit d in the prefetch buffer's form (reserved fields dropped).
  function automatic int pfd_bit(input int d);
    if (d < RSV0_LSB) return d;
    if (d < RSV1_LSB) return d - RSV0_W;
    return d - RSV0_W - RSV1_W;
  endfunction

  // ---------------------------------------------------------------- prefetch entry
  // One fetched descriptor; bad marks a fetch that failed (its data are undefined). A failed
  // fetch with an error response (resp SLVERR or DECERR) completes with CPL_READ_ERROR on
  // stream RS_DESC; one whose beats all answered OKAY but one failed the reorder buffer's
  // parity check has resp = PF_RESP_PARITY and completes with CPL_PARITY (RAM PAR_ROB).
  typedef struct packed {
    logic [RING_W-1:0] sq_head;  // SQ head after this descriptor's acceptance
    logic [1:0]        resp;     // worst RRESP of the descriptor's beats
    logic              bad;
    logic [PFD_W-1:0]  desc;     // the descriptor without its reserved fields
  } pf_entry_t;
  localparam logic [1:0] PF_RESP_PARITY = AXI_RESP_OKAY;  // resp of a bad entry: parity
  // Positions of bad and of the SQ head's LSB in pf_entry_t (above the descriptor) and in
  // pf_meta_t (bad its LSB); ers_qm_fetch checks them against the structures.
  localparam int PF_BAD_BIT = PFD_W;
  localparam int PF_HEAD_LSB = PFD_W + 3;
  localparam int PF_META_BAD_BIT = 0;
  localparam int PF_META_HEAD_LSB = 3;

  // The entry's state alone (prefetch RAM of flip-flops, where the beats are kept apart).
  typedef struct packed {
    logic [RING_W-1:0] sq_head;
    logic [1:0]        resp;
    logic              bad;
  } pf_meta_t;

  // ---------------------------------------------------------------- command header
  // A passing job's command fields as the issuer keeps them per slot: the five descriptor
  // addresses of DESC_ADDR_W bits and their common extension (ADDR_EXT at the grant).
  typedef struct packed {
    opcode_e                 opcode;
    logic [1:0]              copies;
    logic                    bitmap;
    logic                    strict;
    logic [DESC_NLIST_W-1:0] n_list;  // rebuild: list entries (0 for the other opcodes)
    logic [PROF_W-1:0]       prof;
    logic [CW_IDX_W-1:0]     count;
    logic [EXT_W-1:0]        ext;
    logic [DESC_ADDR_W-1:0]  src0;
    logic [DESC_ADDR_W-1:0]  src1;
    logic [DESC_ADDR_W-1:0]  src2;
    logic [DESC_ADDR_W-1:0]  bmp;     // bitmap, or rebuild: position list
    logic [DESC_ADDR_W-1:0]  dst;
  } cmd_hdr_t;

  // ---------------------------------------------------------------- job facts at dispatch
  // Written into the job table when the dispatch checks resolve. traffic = 0 for a job that
  // failed a check, was aborted before its checks or came from a failed fetch: it issues no
  // command and completes with status as soon as its turn in the queue comes.
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [RING_W-1:0]   sq_head;
    logic                irq;      // descriptor asks for a completion interrupt
    logic                encode;
    logic [PROF_W-1:0]   prof;
    logic [CW_IDX_W-1:0] count;
    cpl_status_e         status;   // CPL_OK, or the failed check
    logic [1:0]          resp;     // response of a failed fetch
    par_ram_e            ram;      // RAM of a CPL_PARITY status
    logic                traffic;
    logic [RDP_W-1:0]    n_rd;     // read commands the job issues
    logic [WRP_W-1:0]    n_wr;     // write commands the job issues
    logic                recs;     // the job's codewords produce status records
  } jt_info_t;

  // ---------------------------------------------------------------- completion record
  // A finished job as taken by the completion writer.
  typedef struct packed {
    logic [CPL_W-1:0]   entry;   // the 16-byte completion entry, phase included
    logic [QUEUE_W-1:0] qidx;    // queue index
    logic [RING_W-1:0]  cq_idx;  // CQ index reserved at dispatch
    logic               irq;     // counts toward the queue's interrupt coalescing
    logic               err;     // status is not CPL_OK
  } cpl_info_t;

  // ---------------------------------------------------------------- helpers
  // Descriptor from the prefetch buffer's form, reserved fields zero.
  function automatic logic [DESC_W-1:0] desc_unpack(input logic [PFD_W-1:0] p);
    return {
      p[PFD_W-1:RSV1_LSB-RSV0_W],
      RSV1_W'(0),
      p[RSV1_LSB-RSV0_W-1:RSV0_LSB],
      RSV0_W'(0),
      p[RSV0_LSB-1:0]
    };
  endfunction

  // Flag of queue i in a per-queue vector (up to eight queues; the caller zero-extends).
  function automatic logic q_bit(input logic [7:0] v, input logic [QUEUE_W-1:0] i);
    return v[i];
  endfunction

endpackage
