// ers_reg_pkg: register map of the Etna-RS engine (byte offsets on the AXI4-Lite port).
// The map is the one of the specification's "Register map" chapter; the C header in sw/ and the
// test environment's register driver carry the same offsets. Address space: 64 KB.
//   0x0000-0x0FFF global registers (ers_regs)      0x1000-0x1FFF queues (ers_qm), 0x40 each
//   0x2000-0x2FFF profiles (ers_prof), 0x20 each   0x3000-0x3FFF monitor (ers_dbg)
//   0x8000-0xFFFF debug window (ers_dbg)           other addresses: SLVERR
// The monitor registers and the debug window layout follow the same chapter.
package ers_reg_pkg;

  localparam int REG_AW = 16;

  // ---------------------------------------------------------------- unit ranges
  localparam logic [15:0] RANGE_GLOBAL = 16'h0000;
  localparam logic [15:0] RANGE_QUEUE = 16'h1000;
  localparam logic [15:0] RANGE_PROF = 16'h2000;
  localparam logic [15:0] RANGE_MON = 16'h3000;
  localparam logic [15:0] RANGE_WINDOW = 16'h8000;

  // ---------------------------------------------------------------- global
  localparam logic [15:0] R_ID = 16'h0000;  // RO
  localparam logic [15:0] R_VERSION = 16'h0004;  // RO
  localparam logic [15:0] R_CONFIG0 = 16'h0008;  // RO
  localparam logic [15:0] R_CONFIG1 = 16'h000C;  // RO
  localparam logic [15:0] R_CTRL = 16'h0010;  // RW
  localparam logic [15:0] R_STATUS = 16'h0014;  // RO
  localparam logic [15:0] R_PACE_CTRL = 16'h0018;  // RW: read-ahead allowance mode and bytes
  localparam logic [15:0] R_PACE_STATUS = 16'h001C;  // RO: allowance in use, measured latency
  localparam logic [15:0] R_IRQ_STATUS = 16'h0020;  // W1C
  localparam logic [15:0] R_IRQ_ENABLE = 16'h0024;  // RW
  localparam logic [15:0] R_ERR_CAUSE = 16'h0028;  // W1C
  localparam logic [15:0] R_CQ_IRQ_STATUS = 16'h0030;  // W1C
  localparam logic [15:0] R_CQ_IRQ_ENABLE = 16'h0034;  // RW
  localparam logic [15:0] R_SCRATCH = 16'h0038;  // RW
  localparam logic [15:0] R_PAR_CAPTURE = 16'h0040;  // RO: first parity error since the clear

  localparam logic [31:0] ID_VALUE = 32'h4552_5331;  // "ERS1"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam int CTRL_ENABLE = 0;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_HALTED = 1;
  // PACE_CTRL: 15:0 fixed allowance in bytes, 16 FIXED (1: the fixed allowance replaces the
  // measured one). PACE_STATUS: 15:0 allowance in use in bytes, 31:16 measured read latency in
  // core cycles.
  localparam int PACE_BYTES_LSB = 0;
  localparam int PACE_BYTES_W = 16;
  localparam int PACE_FIXED_BIT = 16;
  localparam int PACE_ALLOW_LSB = 0;
  localparam int PACE_LAT_LSB = 16;
  localparam int PACE_LAT_W = 16;
  localparam int IRQ_ERROR = 0;
  localparam int IRQ_HALT = 1;
  localparam int N_ERR_CAUSES = 5;
  localparam int ERR_PROF_LOCKED = 0;  // write to a locked or computing profile refused
  localparam int ERR_PROF_BAD = 1;  // commit of a profile with invalid fields
  localparam int ERR_JOB = 2;  // a job completed with an error status
  localparam int ERR_TRACE_DROP = 3;  // a trace event was dropped
  localparam int ERR_PARITY = 4;  // a RAM word failed its parity check
  // PAR_CAPTURE: 15:0 word address, 19:16 RAM (ers_pkg::par_ram_e), 31 VALID. Holds the first
  // error after reset or after the last clear of ERR_CAUSE.PARITY; the lowest RAM number wins
  // among errors of one cycle.
  localparam int PARCAP_ADDR_LSB = 0;
  localparam int PARCAP_RAM_LSB = 16;
  localparam int PARCAP_VALID_BIT = 31;

  // ---------------------------------------------------------------- queue q: RANGE_QUEUE + q*0x40
  localparam int QUEUE_STRIDE = 'h40;
  localparam logic [5:0] Q_SQ_BASE_LO = 6'h00;  // RW, bits 4:0 read as zero
  localparam logic [5:0] Q_SQ_BASE_HI = 6'h04;  // RW
  localparam logic [5:0] Q_SQ_SIZE = 6'h08;  // RW, entries 2..65535 in bits 15:0
  localparam logic [5:0] Q_SQ_TAIL = 6'h0C;  // RW doorbell
  localparam logic [5:0] Q_SQ_HEAD = 6'h10;  // RO
  localparam logic [5:0] Q_CQ_BASE_LO = 6'h14;  // RW, bits 3:0 read as zero
  localparam logic [5:0] Q_CQ_BASE_HI = 6'h18;  // RW
  localparam logic [5:0] Q_CQ_SIZE = 6'h1C;  // RW, entries 2..65535
  localparam logic [5:0] Q_CQ_HEAD = 6'h20;  // RW doorbell
  localparam logic [5:0] Q_CQ_TAIL = 6'h24;  // RO
  localparam logic [5:0] Q_CTRL = 6'h28;  // RW: bit 0 enable, bit 1 abort (self-clearing)
  localparam logic [5:0] Q_STATUS = 6'h2C;  // bit 0 active (RO), bit 1 abort done (W1C)
  localparam logic [5:0] Q_WEIGHT = 6'h30;  // RW, bits 7:0, reset 1
  localparam logic [5:0] Q_ADDR_EXT = 6'h34;  // RW, bits 23:0 = address bits 63:40
  localparam logic [5:0] Q_COAL = 6'h38;  // RW: 7:0 count, 31:16 timeout in core cycles

  localparam int QCTRL_ENABLE = 0;
  localparam int QCTRL_ABORT = 1;
  localparam int QSTATUS_ACTIVE = 0;
  localparam int QSTATUS_ABORT_DONE = 1;
  // A completion entry's own write was answered SLVERR or DECERR (W1C); while it is set the
  // queue's enable is held clear.
  localparam int QSTATUS_CQ_ERROR = 2;

  // ---------------------------------------------------------------- profile p: RANGE_PROF + p*0x20
  localparam int PROF_STRIDE = 'h20;
  localparam logic [4:0] P_FIELD = 5'h00;  // RW, bit 0: 0 GF(2^8), 1 GF(2^10)
  localparam logic [4:0] P_N = 5'h04;  // RW, bits 9:0
  localparam logic [4:0] P_K = 5'h08;  // RW, bits 9:0
  localparam logic [4:0] P_FCR = 5'h0C;  // RW, bits 9:0
  localparam logic [4:0] P_PUNCT = 5'h10;  // RW, bits 5:0
  localparam logic [4:0] P_COMMIT = 5'h14;  // WO, write 1 to check and compute
  localparam logic [4:0] P_STATE = 5'h18;  // RO: 1:0 state, 8 locked, 23:16 use count

  // ---------------------------------------------------------------- monitor (RANGE_MON)
  localparam logic [15:0] R_MON_CTRL = 16'h3000;  // WO: bit 0 snapshot-and-clear
  localparam logic [15:0] R_MON_SNAP_COUNT = 16'h3004;  // RO
  localparam logic [15:0] R_TIMESTAMP = 16'h3008;  // RO
  localparam logic [15:0] R_TRC_CTRL = 16'h3010;  // RW
  localparam logic [15:0] R_TRC_CLEAR = 16'h3014;  // WO
  localparam logic [15:0] R_TRC_POST = 16'h3018;  // RW, bits 15:0
  localparam logic [15:0] R_TRC_STATUS = 16'h301C;  // RO
  localparam logic [15:0] R_TRC_DROPS = 16'h3020;  // RO
  localparam logic [15:0] R_INJ_CTRL = 16'h3030;  // RW
  localparam logic [15:0] R_INJ_TAG = 16'h3034;  // RW, bits 15:0
  localparam logic [15:0] R_INJ_INDEX = 16'h3038;  // RW, bits 15:0
  localparam logic [15:0] R_INJ_BEAT = 16'h303C;  // RW, bits 8:0
  localparam logic [15:0] R_INJ_LANES = 16'h3040;  // RW, bits P-1:0
  localparam logic [15:0] R_INJ_SYM = 16'h3044;  // RW, bits 9:0
  localparam logic [15:0] R_HALT_CTRL = 16'h3050;  // RW
  localparam logic [15:0] R_HALT_RESUME = 16'h3054;  // WO
  localparam logic [15:0] R_HALT_STATUS = 16'h3058;  // RO
  localparam logic [15:0] R_HALT_CTX = 16'h305C;  // RO
  localparam logic [15:0] R_HALT_TAG = 16'h3060;  // RO
  localparam logic [15:0] R_HALT_DEC = 16'h3064;  // RO
  localparam logic [15:0] R_HALT_ERA = 16'h3068;  // RO
  localparam logic [15:0] R_PAR_INJ = 16'h3070;  // RW: parity injection (ARM self-clears)
  localparam logic [15:0] R_CNT_SNAP = 16'h3400;  // RO: counter i at +8i (31:0), +8i+4 (47:32)
  localparam int CNT_STRIDE = 8;
  localparam int N_CNT_SLOTS = 112;

  // Register fields: bit positions.
  localparam int MON_SNAP_BIT = 0;
  localparam int TRC_ENABLE_BIT = 0;
  localparam int TRC_STOP_FULL_BIT = 1;
  localparam int TRC_TRIG_UNC_BIT = 2;
  localparam int TRC_MASK_LSB = 16;  // 23:16 event mask, bit e = event type e
  localparam logic [31:0] TRC_CTRL_RESET = 32'h00FE_0000;
  localparam int TRC_CLEAR_BIT = 0;
  localparam int TRC_WRAPPED_BIT = 16;
  localparam int TRC_STOPPED_BIT = 17;
  localparam int TRC_TRIGGERED_BIT = 18;
  localparam int INJ_ARM_BIT = 0;
  localparam int INJ_EVERY_BIT = 1;
  localparam int INJ_BY_TAG_BIT = 2;
  localparam int INJ_BY_INDEX_BIT = 3;
  localparam int INJ_ERASE_BIT = 4;
  localparam int HALT_ARM_BIT = 0;
  localparam int HALT_ANY_BIT = 1;
  localparam int HALT_RESUME_BIT = 0;
  localparam int HALT_HALTED_BIT = 0;
  localparam int HALT_SNAP_VALID_BIT = 1;
  localparam int HALT_SNAP_MATCH_BIT = 2;
  // PAR_INJ: 3:0 RAM, 8 ALL (every byte's parity bit, else byte 0's), 23:16 COUNT (writes to
  // invert, 0 cancels a pending injection of that RAM), 31 ARM (write 1 to load the RAM's
  // injection; reads as 0).
  localparam int PINJ_RAM_LSB = 0;
  localparam int PINJ_ALL_BIT = 8;
  localparam int PINJ_COUNT_LSB = 16;
  localparam int PINJ_ARM_BIT = 31;

  // Counter indices (snapshot at R_CNT_SNAP + CNT_STRIDE * index).
  localparam int CNT_CYCLES = 0;
  localparam int CNT_CW_DECODED = 1;
  localparam int CNT_CW_ENCODED = 2;
  localparam int CNT_CW_DISCARDED = 3;
  localparam int CNT_SYM_CORRECTED = 4;
  localparam int CNT_ERASURES = 5;
  localparam int CNT_UNC_ERASURE_OVF = 6;
  localparam int CNT_UNC_DEGREE_FAIL = 7;
  localparam int CNT_UNC_ROOT_COUNT = 8;
  localparam int CNT_CW_INJECTED = 9;
  localparam int CNT_RD_BEATS = 10;
  localparam int CNT_WR_BEATS = 11;
  localparam int CNT_RD_ERR = 12;
  localparam int CNT_WR_ERR = 13;
  localparam int CNT_TRACE_DROPS = 14;
  localparam int CNT_STALL_PACK = 16;
  localparam int CNT_STALL_SYN = 17;
  localparam int CNT_STALL_ERA = 18;
  localparam int CNT_STALL_KES = 19;
  localparam int CNT_STALL_CSEE = 20;
  localparam int CNT_STALL_CBUF = 21;
  localparam int CNT_STALL_WRITE = 22;
  localparam int CNT_STALL_ENC = 23;
  localparam int CNT_HALT_CYCLES = 24;
  localparam int CNT_CW_REBUILT = 25;  // decisions of the rebuild unit (dec.rbd)
  localparam int CNT_CW_FALLBACK = 26;  // rebuild codewords decided by the Chien search
  localparam int CNT_CW_UNCHECKED = 27;  // rebuilt with e = n-k (dec.unchecked)
  localparam int CNT_HIST = 32;  // HIST[b] at 32+b, b = 0..T_MAX; HIST_UNC at 33+T_MAX
  localparam int CNT_OCC = 64;  // queue q: 64+4q SQ sum, +1 SQ max, +2 CQ sum, +3 CQ max
  localparam int CNT_OCC_STRIDE = 4;
  localparam int CNT_PAR = 96;  // RAM r (ers_pkg::par_ram_e): parity errors at 96+r

  // Trace event types (entry word 1 bits 3:0).
  localparam int TEV_DESC_ACCEPTED = 1;
  localparam int TEV_JOB_DISPATCHED = 2;
  localparam int TEV_FIRST_READ = 3;
  localparam int TEV_CW_DECISION = 4;
  localparam int TEV_COMPLETION = 5;
  localparam int TEV_AXI_ERROR = 6;
  localparam int TEV_ABORT = 7;
  localparam int TRC_ENTRY_BYTES = 16;
  localparam int TRC_PERR_BIT = 15;  // entry word 1: the entry failed its parity check on read

  // ---------------------------------------------------------------- debug window (RANGE_WINDOW)
  localparam logic [15:0] W_TRACE = 16'h8000;  // entry i at +16i, word w at +4w
  localparam logic [15:0] W_SYND = 16'hC000;  // S_j at +4j
  localparam logic [15:0] W_TSYN = 16'hC100;  // T_j at +4j
  localparam logic [15:0] W_GAMMA = 16'hC200;  // Gamma_j at +4j
  localparam logic [15:0] W_SIGMA = 16'hC300;  // error locator sigma_j at +4j
  localparam logic [15:0] W_OMEGA = 16'hC400;  // Omega_j at +4j
  // Profile constants: profile p at W_PCONST + p*PCONST_STRIDE, one word per constant.
  localparam logic [15:0] W_PCONST = 16'hE000;
  localparam int PCONST_STRIDE = 'h400;
  localparam logic [9:0] PC_NK = 10'h000;  // n-k
  localparam logic [9:0] PC_PAD = 10'h004;  // z = (-n) mod P
  localparam logic [9:0] PC_BEATS = 10'h008;  // (n+z)/P
  localparam logic [9:0] PC_ENC_BEATS = 10'h00C;  // ceil(k/P)
  localparam logic [9:0] PC_CW_BYTES = 10'h010;  // ceil(m(n-p)/8)
  localparam logic [9:0] PC_MSG_BYTES = 10'h014;  // ceil(mk/8)
  localparam logic [9:0] PC_BMP_BYTES = 10'h018;  // ceil((n-p)/8)
  localparam logic [9:0] PC_SYN_STEP = 10'h01C;  // alpha^(-fcr*P)
  localparam logic [9:0] PC_POS_TOP = 10'h020;  // alpha^(n+z-1)
  localparam logic [9:0] PC_FORNEY_STEP = 10'h024;  // alpha^((fcr+n-k)*P)
  localparam logic [9:0] PC_SYN_SCALE0 = 10'h100;  // lane l at +4l, l < P
  localparam logic [9:0] PC_FORNEY0 = 10'h180;  // lane l at +4l, l < P
  localparam logic [9:0] PC_CHIEN_OFF = 10'h200;  // coefficient j at +4j, j <= 2*T_MAX
  localparam logic [9:0] PC_GEN = 10'h300;  // coefficient j at +4j, j <= 2*T_MAX

endpackage
