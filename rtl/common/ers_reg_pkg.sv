// ers_reg_pkg: register map of the Etna-RS engine (byte offsets on the AXI4-Lite port).
// The map is the one of the specification's "Register map" chapter; the C header in sw/ and the
// test environment's register driver carry the same offsets. Address space: 64 KB.
//   0x0000-0x0FFF global registers (ers_regs)      0x1000-0x1FFF queues (ers_qm), 0x40 each
//   0x2000-0x2FFF profiles (ers_prof), 0x20 each   0x3000-0x3FFF monitor (ers_dbg)
//   0x8000-0xFFFF debug window (ers_dbg)           other addresses: SLVERR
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
  localparam logic [15:0] R_IRQ_STATUS = 16'h0020;  // W1C
  localparam logic [15:0] R_IRQ_ENABLE = 16'h0024;  // RW
  localparam logic [15:0] R_ERR_CAUSE = 16'h0028;  // W1C
  localparam logic [15:0] R_CQ_IRQ_STATUS = 16'h0030;  // W1C
  localparam logic [15:0] R_CQ_IRQ_ENABLE = 16'h0034;  // RW
  localparam logic [15:0] R_SCRATCH = 16'h0038;  // RW

  localparam logic [31:0] ID_VALUE = 32'h4552_5331;  // "ERS1"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam int CTRL_ENABLE = 0;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_HALTED = 1;
  localparam int IRQ_ERROR = 0;
  localparam int IRQ_HALT = 1;
  localparam int N_ERR_CAUSES = 4;
  localparam int ERR_PROF_LOCKED = 0;  // write to a locked or computing profile refused
  localparam int ERR_PROF_BAD = 1;  // commit of a profile with invalid fields
  localparam int ERR_JOB = 2;  // a job completed with an error status
  localparam int ERR_TRACE_DROP = 3;  // a trace event was dropped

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

  // ---------------------------------------------------------------- profile p: RANGE_PROF + p*0x20
  localparam int PROF_STRIDE = 'h20;
  localparam logic [4:0] P_FIELD = 5'h00;  // RW, bit 0: 0 GF(2^8), 1 GF(2^10)
  localparam logic [4:0] P_N = 5'h04;  // RW, bits 9:0
  localparam logic [4:0] P_K = 5'h08;  // RW, bits 9:0
  localparam logic [4:0] P_FCR = 5'h0C;  // RW, bits 9:0
  localparam logic [4:0] P_PUNCT = 5'h10;  // RW, bits 5:0
  localparam logic [4:0] P_COMMIT = 5'h14;  // WO, write 1 to check and compute
  localparam logic [4:0] P_STATE = 5'h18;  // RO: 1:0 state, 8 locked, 23:16 use count

endpackage
