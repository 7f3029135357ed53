// ers_pkg: shared definitions of the Etna-RS engine.
// Field constants (primitive polynomials of GF(2^8) and GF(2^10)), widths, opcodes, completion
// status and uncorrectable reason codes, read stream and write channel numbers, the codeword
// context carried with every symbol beat, and the dual-field GF(2^m) arithmetic functions.
// The memory formats (descriptor, completion entry, status record) are given as bit positions;
// their layout is the one of the specification's "Memory formats" chapter.
// No logic, no state: functions are combinational and fold to constant multipliers when one
// operand is a constant.
package ers_pkg;

  // ---------------------------------------------------------------- field
  localparam int SYM_W = 10;  // datapath symbol width; GF(2^8) uses the low 8 bits
  localparam int GF8_M = 8;
  localparam int GF10_M = 10;
  // Primitive polynomials, bit i = coefficient of x^i. GF(2^8): 285 = x^8+x^4+x^3+x^2+1.
  // GF(2^10): x^10+x^3+1. The Python reference model reads these two lines.
  localparam logic [10:0] GF8_POLY = 11'd285;
  localparam logic [10:0] GF10_POLY = 11'd1033;
  localparam int GF8_ORDER = 255;  // multiplicative group order 2^m-1
  localparam int GF10_ORDER = 1023;

  typedef enum logic {
    FIELD_GF8  = 1'b0,
    FIELD_GF10 = 1'b1
  } field_e;

  typedef logic [SYM_W-1:0] sym_t;

  // ---------------------------------------------------------------- sizes
  localparam int N_JOBS = 4;  // job slots in flight (both configurations)
  localparam int JOB_W = 2;
  localparam int PROF_W = 3;  // profile index width (up to 8 profiles)
  localparam int QUEUE_W = 3;  // queue index width (up to 8 queues)
  localparam int CW_IDX_W = 16;  // codeword index / count width
  localparam int TAG_W = 16;
  localparam int N_W = 10;  // n, k, first consecutive root
  localparam int CNT_W = 6;  // counts up to 2*T_MAX = 32: n-k, erasures, errors, punctured
  localparam int ADDR_W = 64;  // AXI address
  localparam int DESC_ADDR_W = 40;  // addresses held in a descriptor
  localparam int LEN_W = 32;  // byte length of a read or write command
  localparam int CWB_W = 11;  // bytes of one stored codeword (up to 1279)
  localparam int BEAT_W = 9;  // beats of one codeword at P symbols per beat (up to 256)
  localparam int AXI_ID_W = 4;
  localparam int BUF_SLOT_W = 3;  // codeword buffer slot index (up to 8 slots)
  localparam int LIST_W = 16;  // one entry of a rebuild job's erasure position list

  // ---------------------------------------------------------------- descriptor
  localparam int DESC_BYTES = 32;
  localparam int DESC_W = 8 * DESC_BYTES;
  // Bit positions inside the 256-bit little-endian descriptor.
  localparam int DESC_OPCODE_LSB = 0;  // [3:0]
  localparam int DESC_COPIES_LSB = 4;  // [5:4] copies for combine-and-decode (2 or 3)
  localparam int DESC_FLAG_BITMAP = 6;  // erasure bitmap present
  localparam int DESC_FLAG_IRQ = 7;  // interrupt on completion
  localparam int DESC_PROF_LSB = 8;  // [10:8]
  localparam int DESC_FLAG_STRICT = 11;  // combine-and-decode: every disagreement an erasure
  localparam int DESC_COUNT_LSB = 16;  // [31:16] codeword count, 0 is invalid
  localparam int DESC_TAG_LSB = 32;  // [47:32]
  localparam int DESC_NLIST_LSB = 48;  // [53:48] rebuild: entries of the erasure position list
  localparam int DESC_NLIST_W = 6;
  localparam int DESC_SRC0_LSB = 56;  // [95:56]
  localparam int DESC_SRC1_LSB = 96;  // [135:96]
  localparam int DESC_SRC2_LSB = 136;  // [175:136]
  localparam int DESC_BMP_LSB = 176;  // [215:176] bitmap, or rebuild: position list
  localparam int DESC_DST_LSB = 216;  // [255:216]

  typedef enum logic [3:0] {
    OP_ENCODE  = 4'd1,
    OP_DECODE  = 4'd2,
    OP_COMBINE = 4'd3,
    OP_REBUILD = 4'd4   // erasure-only rebuild of a job-wide position list
  } opcode_e;

  // ---------------------------------------------------------------- completion entry
  localparam int CPL_BYTES = 16;
  localparam int CPL_W = 8 * CPL_BYTES;
  localparam int CPL_TAG_LSB = 0;  // [15:0]
  localparam int CPL_STATUS_LSB = 16;  // [23:16]
  localparam int CPL_QUEUE_LSB = 24;  // [26:24]
  localparam int CPL_SQHEAD_LSB = 32;  // [47:32]
  localparam int CPL_NCW_LSB = 48;  // [63:48] codewords processed
  localparam int CPL_NSYM_LSB = 64;  // [95:64] symbols corrected
  localparam int CPL_NUNC_LSB = 96;  // [111:96] uncorrectable codewords
  localparam int CPL_RESP_LSB = 112;  // [113:112] AXI response of the failing transfer
  localparam int CPL_STREAM_LSB = 114;  // [116:114] read stream of the failing transfer
  localparam int CPL_WRSIDE = 117;  // failing transfer was a write
  localparam int CPL_PHASE = 127;  // phase bit

  typedef enum logic [7:0] {
    CPL_OK          = 8'd0,
    CPL_BAD_OPCODE  = 8'd1,
    CPL_BAD_COUNT   = 8'd2,
    CPL_BAD_COPIES  = 8'd3,
    CPL_BAD_PROFILE = 8'd4,
    CPL_READ_ERROR  = 8'd5,
    CPL_WRITE_ERROR = 8'd6,
    CPL_ABORTED     = 8'd7,
    CPL_PARITY      = 8'd8,  // internal parity error: a RAM word of the job failed its check
    CPL_BAD_LIST    = 8'd9   // rebuild: position list too long, odd, out of range or repeated
  } cpl_status_e;
  // Parity error status: the RAM (par_ram_e) in the bits of resp and stream.
  localparam int CPL_PAR_RAM_LSB = 112;  // [115:112]

  // ---------------------------------------------------------------- status record
  localparam int REC_BYTES = 8;
  localparam int REC_W = 8 * REC_BYTES;

  typedef enum logic [2:0] {
    UNC_NONE        = 3'd0,
    UNC_ERASURE_OVF = 3'd1,  // more erasures than n-k
    UNC_DEGREE_FAIL = 3'd2,  // solver: locator degree differs from L, or 2L-e > n-k
    UNC_ROOT_COUNT  = 3'd3,  // roots found in the valid positions differ from the degree
    UNC_DISCARDED   = 3'd4   // codeword of a failed or aborted job
  } unc_reason_e;

  typedef struct packed {
    logic [23:0] reserved;  // bytes 5-7, written as zero
    logic reserved_flag;  // byte 4 [7], written as zero
    logic unchecked;  // byte 4 [6]: rebuilt with e = n-k, no errata syndrome left to check
    logic fallback;  // byte 4 [5]: rebuild codeword decided by the errors-and-erasures path
    logic rebuilt;  // byte 4 [4]: decided by the rebuild path (values from the syndromes)
    unc_reason_e reason;  // byte 4 [3:1]
    logic uncorrectable;  // byte 4 [0]
    logic [7:0] n_erasures;  // byte 3: erasures used
    logic [7:0] n_errors;  // byte 2: errors corrected (changed symbols that were not erasures)
    logic [15:0] cw_idx;  // bytes 0-1: codeword index in the job
  } status_rec_t;

  // ---------------------------------------------------------------- read streams, write channels
  localparam int N_RD_STREAMS = 5;
  localparam int STREAM_W = 3;
  typedef enum logic [STREAM_W-1:0] {
    RS_DESC   = 3'd0,
    RS_BITMAP = 3'd1,  // erasure bitmap, or the position list of a rebuild job
    RS_COPY0  = 3'd2,
    RS_COPY1  = 3'd3,
    RS_COPY2  = 3'd4
  } rd_stream_e;

  localparam int N_WR_CHANS = 3;
  localparam int WCHAN_W = 2;
  typedef enum logic [WCHAN_W-1:0] {
    WC_DATA   = 2'd0,
    WC_STATUS = 2'd1,
    WC_CPL    = 2'd2
  } wr_chan_e;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam int AXI_MAX_BURST = 16;  // beats
  localparam int AXI_4K = 4096;

  // ---------------------------------------------------------------- profiles
  typedef enum logic [1:0] {
    PS_INVALID   = 2'd0,
    PS_COMPUTING = 2'd1,
    PS_VALID     = 2'd2
  } prof_state_e;

  typedef struct packed {
    field_e field;
    logic [N_W-1:0] n;
    logic [N_W-1:0] k;
    logic [N_W-1:0] fcr;
    logic [CNT_W-1:0] punct;
  } prof_cfg_t;

  // ---------------------------------------------------------------- codeword context
  // Travels with every beat of the symbol stream and with every per-codeword hand-off.
  typedef struct packed {
    logic [JOB_W-1:0] slot;  // job slot
    logic [CW_IDX_W-1:0] cw_idx;  // codeword index within the job
    logic [PROF_W-1:0] prof;  // profile index
    logic discard;  // codeword of a failed or aborted job: no output, no record
    logic last_cw;  // last codeword of the job
    logic rebuild;  // codeword of a rebuild job
    logic [BUF_SLOT_W-1:0] buf_slot;  // codeword buffer slot: decode codeword count mod N_SLOTS
  } cw_ctx_t;

  // Job handed from the queue manager to the packer and the output side at dispatch.
  typedef struct packed {
    logic [JOB_W-1:0] slot;
    opcode_e opcode;
    logic [1:0] copies;  // 1 for encode and decode, 2 or 3 for combine-and-decode
    logic bitmap;  // erasure bitmap present
    logic strict;  // combine-and-decode: strict vote (every disagreement an erasure)
    logic [DESC_NLIST_W-1:0] n_list;  // rebuild: entries of the position list (at bmp)
    logic [PROF_W-1:0] prof;
    logic [CW_IDX_W-1:0] count;
    logic [ADDR_W-1:0] src0;
    logic [ADDR_W-1:0] src1;
    logic [ADDR_W-1:0] src2;
    logic [ADDR_W-1:0] bmp;
    logic [ADDR_W-1:0] dst;
  } job_t;

  // ---------------------------------------------------------------- GF(2^m) arithmetic
  // Carry-less product of two 10-bit operands, reduced by the selected field polynomial.
  // GF(2^8) operands must have bits 9:8 at zero; the result then has them at zero too.
  // Depth: one AND level and an XOR tree of at most 10 inputs, then the reduction XOR tree.
  // Written as AND masks rather than bit tests, so that it describes the same gates with no
  // data-dependent branch.
  function automatic sym_t gf_mul(input sym_t a, input sym_t b, input field_e fld);
    logic [2*SYM_W-2:0] a_wide;
    logic [2*SYM_W-2:0] poly8_wide;
    logic [2*SYM_W-2:0] poly10_wide;
    logic [2*SYM_W-2:0] prod;
    logic [2*SYM_W-2:0] red8;
    logic [2*SYM_W-2:0] red10;
    a_wide      = {{(SYM_W - 1) {1'b0}}, a};
    poly8_wide  = {{(2 * SYM_W - 2 - 10) {1'b0}}, GF8_POLY};
    poly10_wide = {{(2 * SYM_W - 2 - 10) {1'b0}}, GF10_POLY};
    prod        = '0;
    for (int i = 0; i < SYM_W; i++) begin
      prod = prod ^ ((a_wide << i) & {(2 * SYM_W - 1) {b[i]}});
    end
    red8 = prod;
    for (int i = 2 * GF8_M - 2; i >= GF8_M; i--) begin
      red8 = red8 ^ ((poly8_wide << (i - GF8_M)) & {(2 * SYM_W - 1) {red8[i]}});
    end
    red10 = prod;
    for (int i = 2 * GF10_M - 2; i >= GF10_M; i--) begin
      red10 = red10 ^ ((poly10_wide << (i - GF10_M)) & {(2 * SYM_W - 1) {red10[i]}});
    end
    return (fld == FIELD_GF10) ? red10[SYM_W-1:0] : {2'b00, red8[GF8_M-1:0]};
  endfunction

  // alpha^e for a constant exponent (elaboration-time use: constant multipliers, ROM contents),
  // by square-and-multiply after e is brought into 0..order-1 by adding or subtracting the
  // order. It runs only at elaboration, so it is left out of line coverage.
  // verilator coverage_off
  function automatic sym_t gf_alpha_pow(input int e, input field_e fld);
    int   ord;
    int   ee;
    sym_t acc;
    sym_t base;
    ord = (fld == FIELD_GF10) ? GF10_ORDER : GF8_ORDER;
    ee  = e;
    while (ee < 0) ee = ee + ord;
    while (ee >= ord) ee = ee - ord;
    acc  = sym_t'(1);
    base = sym_t'(2);
    while (ee > 0) begin
      if (ee[0]) acc = gf_mul(acc, base, fld);
      base = gf_mul(base, base, fld);
      ee   = ee >>> 1;
    end
    return acc;
  endfunction
  // verilator coverage_on

  // ---------------------------------------------------------------- RAM parity
  // Every ers_ram wrapper stores one even-parity bit per byte of its word (bits 8g+7:8g, the
  // last byte partial when the width is not a multiple of 8), checks it on read and flags each
  // failing byte with the read data. Specification: "RAM parity" in the architecture chapter.
  localparam int PAR_GRAIN = 8;  // data bits covered by one parity bit
  localparam int PAR_RAM_W = 4;
  localparam int PAR_ADDR_W = 16;  // word address in a parity error report
  localparam int PAR_CNT_W = 8;  // writes of one injection
  typedef enum logic [PAR_RAM_W-1:0] {
    PAR_ROB       = 4'd0,  // read reorder buffer (data mover)
    PAR_WBUF_DATA = 4'd1,  // write burst buffer of the codeword data channel
    PAR_WBUF_REC  = 4'd2,  // write burst buffer of the status record channel
    PAR_WBUF_CPL  = 4'd3,  // write burst buffer of the completion entry channel
    PAR_CBUF      = 4'd4,  // codeword buffer
    PAR_ERRATA    = 4'd5,  // errata store of the codeword buffer
    PAR_EFLAGS    = 4'd6,  // erasure-flag FIFO of the Chien search
    PAR_PREFETCH  = 4'd7,  // descriptor prefetch (queue manager)
    PAR_TRACE     = 4'd8   // trace RAM (monitor)
  } par_ram_e;
  localparam int N_PAR_RAMS = 9;

  // Parity injection, broadcast by the monitor to every wrapper: in a cycle with load, the
  // wrapper of RAM ram takes count (writes whose parity it inverts, 0 cancels) and all (invert
  // every parity bit of the word, else the bit of byte 0).
  typedef struct packed {
    logic load;
    par_ram_e ram;
    logic [PAR_CNT_W-1:0] count;
    logic all;
  } par_inj_t;

  // ---------------------------------------------------------------- debug and performance monitor
  localparam int DBG_CNT_W = 32;  // event counters
  localparam int DBG_SUM_W = 48;  // cycle count and occupancy sums
  localparam int DBG_MAX_W = 16;  // occupancy maxima
  localparam int DBG_TS_W = 32;  // trace timestamp
  localparam int DBG_TRC_W = 128;  // trace entry, four 32-bit words
  localparam int DBG_SEQ_W = 8;  // wrapping decision and release counts of the release gate

endpackage
