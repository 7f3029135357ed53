/*
 * ers_regs.h: register map and memory formats of the Etna-RS engine, as software sees them.
 *
 * Register offsets are byte offsets on the AXI4-Lite port (32-bit registers, 64 KB space); they
 * are the ones of the specification's "Register map" chapter (rtl/common/ers_reg_pkg.sv). The
 * memory formats (descriptor, completion entry, status record) are those of the "Memory
 * formats" chapter (bit positions of rtl/common/ers_pkg.sv), given here as byte offsets, shifts
 * and masks of little-endian fields. The test environment reads this file for its offsets.
 */
#ifndef ERS_REGS_H
#define ERS_REGS_H

/* ------------------------------------------------------------------ address ranges */
#define ERS_RANGE_GLOBAL 0x0000u
#define ERS_RANGE_QUEUE 0x1000u
#define ERS_RANGE_PROF 0x2000u
#define ERS_RANGE_MON 0x3000u
#define ERS_RANGE_WINDOW 0x8000u
#define ERS_RANGE_SIZE 0x1000u
#define ERS_WINDOW_SIZE 0x8000u

/* ------------------------------------------------------------------ global registers */
#define ERS_R_ID 0x0000u            /* RO */
#define ERS_R_VERSION 0x0004u       /* RO */
#define ERS_R_CONFIG0 0x0008u       /* RO */
#define ERS_R_CONFIG1 0x000Cu       /* RO */
#define ERS_R_CTRL 0x0010u          /* RW */
#define ERS_R_STATUS 0x0014u        /* RO */
#define ERS_R_PACE_CTRL 0x0018u     /* RW: read-ahead allowance */
#define ERS_R_PACE_STATUS 0x001Cu   /* RO: allowance in use, measured read latency */
#define ERS_R_IRQ_STATUS 0x0020u    /* W1C */
#define ERS_R_IRQ_ENABLE 0x0024u    /* RW */
#define ERS_R_ERR_CAUSE 0x0028u     /* W1C */
#define ERS_R_CQ_IRQ_STATUS 0x0030u /* W1C, bit q = queue q */
#define ERS_R_CQ_IRQ_ENABLE 0x0034u /* RW, bit q = queue q */
#define ERS_R_SCRATCH 0x0038u       /* RW */
#define ERS_R_PAR_CAPTURE 0x0040u   /* RO: first parity error since the clear */

#define ERS_ID_VALUE 0x45525331u /* "ERS1" */
#define ERS_VERSION_VALUE 0x00010000u

/* PACE_CTRL / PACE_STATUS: read-ahead allowance of the read pacing. */
#define ERS_PACE_BYTES_SHIFT 0
#define ERS_PACE_BYTES_MASK 0xFFFFu
#define ERS_PACE_FIXED (1u << 16)
#define ERS_PACE_ALLOW_SHIFT 0
#define ERS_PACE_ALLOW_MASK 0xFFFFu
#define ERS_PACE_LAT_SHIFT 16
#define ERS_PACE_LAT_MASK 0xFFFFu
/* The same fields as bit positions and widths (the register package's names). */
#define ERS_PACE_BYTES_LSB 0
#define ERS_PACE_BYTES_W 16
#define ERS_PACE_FIXED_BIT 16
#define ERS_PACE_ALLOW_LSB 0
#define ERS_PACE_LAT_LSB 16
#define ERS_PACE_LAT_W 16

/* CONFIG0 / CONFIG1: the build parameters (see the register map chapter). */
#define ERS_CONFIG0_P_SHIFT 0
#define ERS_CONFIG0_P_MASK 0xFFu
#define ERS_CONFIG0_T_MAX_SHIFT 8
#define ERS_CONFIG0_T_MAX_MASK 0xFFu
#define ERS_CONFIG0_N_QUEUES_SHIFT 16
#define ERS_CONFIG0_N_QUEUES_MASK 0xFu
#define ERS_CONFIG0_N_SOLVERS_SHIFT 20
#define ERS_CONFIG0_N_SOLVERS_MASK 0xFu
#define ERS_CONFIG0_N_SLOTS_SHIFT 24
#define ERS_CONFIG0_N_SLOTS_MASK 0xFu
#define ERS_CONFIG0_N_PROFILES_SHIFT 28
#define ERS_CONFIG0_N_PROFILES_MASK 0xFu
#define ERS_CONFIG1_AXI_BYTES_SHIFT 0 /* AXI_DW / 8 */
#define ERS_CONFIG1_AXI_BYTES_MASK 0xFFu
#define ERS_CONFIG1_AXI_MAX_RD_SHIFT 8
#define ERS_CONFIG1_AXI_MAX_RD_MASK 0xFFu
#define ERS_CONFIG1_AXI_MAX_WR_SHIFT 16
#define ERS_CONFIG1_AXI_MAX_WR_MASK 0xFFu
#define ERS_CONFIG1_TRACE_LOG2_SHIFT 24 /* log2(TRACE_DEPTH) */
#define ERS_CONFIG1_TRACE_LOG2_MASK 0xFFu

#define ERS_CTRL_ENABLE (1u << 0)
#define ERS_STATUS_IDLE (1u << 0)
#define ERS_STATUS_HALTED (1u << 1)
#define ERS_IRQ_ERROR (1u << 0)
#define ERS_IRQ_HALT (1u << 1)
#define ERS_N_ERR_CAUSES 5
#define ERS_ERR_PROF_LOCKED (1u << 0) /* write to a locked or computing profile refused */
#define ERS_ERR_PROF_BAD (1u << 1)    /* commit of a profile with invalid fields */
#define ERS_ERR_JOB (1u << 2)         /* a job completed with an error status */
#define ERS_ERR_TRACE_DROP (1u << 3)  /* a trace event was dropped */
#define ERS_ERR_PARITY (1u << 4)      /* a RAM word failed its parity check */

/* PAR_CAPTURE: 15:0 word address, 19:16 RAM (ERS_PAR_*), 31 VALID. */
#define ERS_PARCAP_ADDR_LSB 0
#define ERS_PARCAP_RAM_LSB 16
#define ERS_PARCAP_VALID_BIT 31
#define ERS_PARCAP_ADDR_MASK 0xFFFFu
#define ERS_PARCAP_RAM_MASK 0xFu

/* RAM numbers of the parity reports, the capture, the counters and the injection. */
#define ERS_PAR_ROB 0u       /* read reorder buffer */
#define ERS_PAR_WBUF_DATA 1u /* write burst buffer, codeword data channel */
#define ERS_PAR_WBUF_REC 2u  /* write burst buffer, status record channel */
#define ERS_PAR_WBUF_CPL 3u  /* write burst buffer, completion entry channel */
#define ERS_PAR_CBUF 4u      /* codeword buffer */
#define ERS_PAR_ERRATA 5u    /* errata store */
#define ERS_PAR_EFLAGS 6u    /* erasure-flag FIFO of the Chien search */
#define ERS_PAR_PREFETCH 7u  /* descriptor prefetch */
#define ERS_PAR_TRACE 8u     /* trace RAM */
#define ERS_N_PAR_RAMS 9u

/* ------------------------------------------------------------------ queue q */
#define ERS_QUEUE_STRIDE 0x40u
#define ERS_Q_BASE(q) (ERS_RANGE_QUEUE + (unsigned)(q) * ERS_QUEUE_STRIDE)
#define ERS_Q_SQ_BASE_LO 0x00u /* RW, bits 4:0 read as zero */
#define ERS_Q_SQ_BASE_HI 0x04u /* RW */
#define ERS_Q_SQ_SIZE 0x08u    /* RW, entries 2..65535 in bits 15:0 */
#define ERS_Q_SQ_TAIL 0x0Cu    /* RW doorbell */
#define ERS_Q_SQ_HEAD 0x10u    /* RO */
#define ERS_Q_CQ_BASE_LO 0x14u /* RW, bits 3:0 read as zero */
#define ERS_Q_CQ_BASE_HI 0x18u /* RW */
#define ERS_Q_CQ_SIZE 0x1Cu    /* RW, entries 2..65535 in bits 15:0 */
#define ERS_Q_CQ_HEAD 0x20u    /* RW doorbell */
#define ERS_Q_CQ_TAIL 0x24u    /* RO */
#define ERS_Q_CTRL 0x28u       /* RW: bit 0 enable, bit 1 abort (self-clearing) */
#define ERS_Q_STATUS 0x2Cu     /* bit 0 active (RO), bit 1 abort done (W1C) */
#define ERS_Q_WEIGHT 0x30u     /* RW, bits 7:0, reset 1 */
#define ERS_Q_ADDR_EXT 0x34u   /* RW, bits 23:0 = address bits 63:40 */
#define ERS_Q_COAL 0x38u       /* RW: 7:0 count, 31:16 timeout in core cycles */

#define ERS_QCTRL_ENABLE (1u << 0)
#define ERS_QCTRL_ABORT (1u << 1)
#define ERS_QSTATUS_ACTIVE (1u << 0)
#define ERS_QSTATUS_ABORT_DONE (1u << 1)
#define ERS_QSTATUS_CQ_ERROR (1u << 2)
#define ERS_Q_RING_MASK 0xFFFFu
#define ERS_Q_SQ_BASE_LO_MASK 0xFFFFFFE0u
#define ERS_Q_CQ_BASE_LO_MASK 0xFFFFFFF0u
#define ERS_Q_WEIGHT_MASK 0xFFu
#define ERS_Q_ADDR_EXT_MASK 0x00FFFFFFu
#define ERS_Q_COAL_COUNT_SHIFT 0
#define ERS_Q_COAL_COUNT_MASK 0xFFu
#define ERS_Q_COAL_TIMEOUT_SHIFT 16
#define ERS_Q_COAL_TIMEOUT_MASK 0xFFFFu

/* ------------------------------------------------------------------ profile p */
#define ERS_PROF_STRIDE 0x20u
#define ERS_P_BASE(p) (ERS_RANGE_PROF + (unsigned)(p) * ERS_PROF_STRIDE)
#define ERS_P_FIELD 0x00u  /* RW, bit 0: 0 GF(2^8), 1 GF(2^10) */
#define ERS_P_N 0x04u      /* RW, bits 9:0 */
#define ERS_P_K 0x08u      /* RW, bits 9:0 */
#define ERS_P_FCR 0x0Cu    /* RW, bits 9:0 */
#define ERS_P_PUNCT 0x10u  /* RW, bits 5:0 */
#define ERS_P_COMMIT 0x14u /* WO, write 1 to check and compute */
#define ERS_P_STATE 0x18u  /* RO: 1:0 state, 8 locked, 23:16 use count */

#define ERS_P_FIELD_MASK 0x1u
#define ERS_P_NKF_MASK 0x3FFu
#define ERS_P_PUNCT_MASK 0x3Fu
#define ERS_P_STATE_SHIFT 0
#define ERS_P_STATE_MASK 0x3u
#define ERS_P_STATE_LOCKED (1u << 8)
#define ERS_P_STATE_USE_SHIFT 16
#define ERS_P_STATE_USE_MASK 0xFFu
#define ERS_PS_INVALID 0u
#define ERS_PS_COMPUTING 1u
#define ERS_PS_VALID 2u
#define ERS_FIELD_GF8 0u
#define ERS_FIELD_GF10 1u

/* ------------------------------------------------------------------ descriptor (32 bytes) */
#define ERS_DESC_BYTES 32u
#define ERS_DESC_OPCODE_BYTE 0u /* bits 3:0 */
#define ERS_DESC_OPCODE_MASK 0x0Fu
#define ERS_DESC_COPIES_SHIFT 4 /* byte 0 bits 5:4 */
#define ERS_DESC_COPIES_MASK 0x3u
#define ERS_DESC_FLAG_BITMAP (1u << 6) /* byte 0 */
#define ERS_DESC_FLAG_IRQ (1u << 7)    /* byte 0 */
#define ERS_DESC_PROF_BYTE 1u          /* bits 2:0 */
#define ERS_DESC_PROF_MASK 0x7u
#define ERS_DESC_FLAG_STRICT (1u << 3) /* byte 1: strict vote of combine-and-decode */
#define ERS_DESC_COUNT_BYTE 2u /* 16 bits */
#define ERS_DESC_TAG_BYTE 4u   /* 16 bits */
#define ERS_DESC_NLIST_BYTE 6u /* bits 5:0: rebuild, entries of the position list */
#define ERS_DESC_NLIST_MASK 0x3Fu
#define ERS_DESC_SRC0_BYTE 7u  /* 40-bit addresses */
#define ERS_DESC_SRC1_BYTE 12u
#define ERS_DESC_SRC2_BYTE 17u
#define ERS_DESC_BMP_BYTE 22u /* bitmap, or rebuild: position list (even address) */
#define ERS_DESC_DST_BYTE 27u
#define ERS_DESC_ADDR_BYTES 5u

#define ERS_OP_ENCODE 1u
#define ERS_OP_DECODE 2u
#define ERS_OP_COMBINE 3u
#define ERS_OP_REBUILD 4u /* erasure-only rebuild of a job-wide position list */

/* ------------------------------------------------------------------ completion entry (16 B) */
#define ERS_CPL_BYTES 16u
#define ERS_CPL_TAG_BYTE 0u    /* 16 bits */
#define ERS_CPL_STATUS_BYTE 2u /* 8 bits */
#define ERS_CPL_QUEUE_BYTE 3u  /* bits 2:0 */
#define ERS_CPL_QUEUE_MASK 0x7u
#define ERS_CPL_SQHEAD_BYTE 4u /* 16 bits */
#define ERS_CPL_NCW_BYTE 6u    /* 16 bits: codewords processed */
#define ERS_CPL_NSYM_BYTE 8u   /* 32 bits: symbols corrected */
#define ERS_CPL_NUNC_BYTE 12u  /* 16 bits: uncorrectable codewords */
#define ERS_CPL_ERR_BYTE 14u   /* bits 1:0 resp, 4:2 stream, 5 write side */
#define ERS_CPL_RESP_SHIFT 0
#define ERS_CPL_RESP_MASK 0x3u
#define ERS_CPL_STREAM_SHIFT 2
#define ERS_CPL_STREAM_MASK 0x7u
#define ERS_CPL_WRSIDE (1u << 5)
#define ERS_CPL_PHASE_BYTE 15u
#define ERS_CPL_PHASE (1u << 7)

#define ERS_CPL_OK 0u
#define ERS_CPL_BAD_OPCODE 1u
#define ERS_CPL_BAD_COUNT 2u
#define ERS_CPL_BAD_COPIES 3u
#define ERS_CPL_BAD_PROFILE 4u
#define ERS_CPL_READ_ERROR 5u
#define ERS_CPL_WRITE_ERROR 6u
#define ERS_CPL_ABORTED 7u
#define ERS_CPL_PARITY 8u /* an internal RAM word of the job failed its parity check */
#define ERS_CPL_BAD_LIST 9u /* rebuild: position list too long, odd, out of range or repeated */
/* Parity error status: the RAM in bits 3:0 of the error byte (in place of resp and stream). */
#define ERS_CPL_PAR_RAM_SHIFT 0
#define ERS_CPL_PAR_RAM_MASK 0xFu

/* ------------------------------------------------------------------ status record (8 bytes) */
#define ERS_REC_BYTES 8u
#define ERS_REC_CW_IDX_BYTE 0u /* 16 bits */
#define ERS_REC_NERR_BYTE 2u
#define ERS_REC_NERA_BYTE 3u
#define ERS_REC_FLAGS_BYTE 4u /* bit 0 uncorrectable, bits 3:1 reason, 6:4 rebuild flags */
#define ERS_REC_UNC (1u << 0)
#define ERS_REC_REASON_SHIFT 1
#define ERS_REC_REASON_MASK 0x7u
#define ERS_REC_REBUILT (1u << 4)   /* rebuild job: decided by the rebuild unit */
#define ERS_REC_FALLBACK (1u << 5)  /* rebuild job: decided by the errors-and-erasures path */
#define ERS_REC_UNCHECKED (1u << 6) /* rebuilt with e = n-k: no redundancy left to check */

#define ERS_UNC_NONE 0u
#define ERS_UNC_ERASURE_OVF 1u
#define ERS_UNC_DEGREE_FAIL 2u
#define ERS_UNC_ROOT_COUNT 3u
#define ERS_UNC_DISCARDED 4u

/* ------------------------------------------------------------------ AXI identifiers */
#define ERS_RS_DESC 0u
#define ERS_RS_BITMAP 1u /* erasure bitmap, or the position list of a rebuild job */
#define ERS_RS_COPY0 2u
#define ERS_RS_COPY1 3u
#define ERS_RS_COPY2 4u
#define ERS_WC_DATA 0u
#define ERS_WC_STATUS 1u
#define ERS_WC_CPL 2u

/* ------------------------------------------------------------------ monitor and debug window */
/* Monitor registers (offsets), field bit positions (*_BIT, *_LSB), counter indices (CNT_*),
 * trace event types (TEV_*) and debug window bases (W_*); see the monitor unit's chapter. */
#define ERS_R_MON_CTRL 0x3000u /* WO: bit 0 snapshot-and-clear */
#define ERS_R_MON_SNAP_COUNT 0x3004u /* RO */
#define ERS_R_TIMESTAMP 0x3008u /* RO */
#define ERS_R_TRC_CTRL 0x3010u /* RW */
#define ERS_R_TRC_CLEAR 0x3014u /* WO */
#define ERS_R_TRC_POST 0x3018u /* RW, bits 15:0 */
#define ERS_R_TRC_STATUS 0x301Cu /* RO */
#define ERS_R_TRC_DROPS 0x3020u /* RO */
#define ERS_R_INJ_CTRL 0x3030u /* RW */
#define ERS_R_INJ_TAG 0x3034u /* RW, bits 15:0 */
#define ERS_R_INJ_INDEX 0x3038u /* RW, bits 15:0 */
#define ERS_R_INJ_BEAT 0x303Cu /* RW, bits 8:0 */
#define ERS_R_INJ_LANES 0x3040u /* RW, bits P-1:0 */
#define ERS_R_INJ_SYM 0x3044u /* RW, bits 9:0 */
#define ERS_R_HALT_CTRL 0x3050u /* RW */
#define ERS_R_HALT_RESUME 0x3054u /* WO */
#define ERS_R_HALT_STATUS 0x3058u /* RO */
#define ERS_R_HALT_CTX 0x305Cu /* RO */
#define ERS_R_HALT_TAG 0x3060u /* RO */
#define ERS_R_HALT_DEC 0x3064u /* RO */
#define ERS_R_HALT_ERA 0x3068u /* RO */
#define ERS_R_PAR_INJ 0x3070u /* RW: parity injection (ARM self-clears) */
#define ERS_R_CNT_SNAP 0x3400u /* RO: counter i at +8i (31:0), +8i+4 (47:32) */
#define ERS_CNT_STRIDE 8
#define ERS_N_CNT_SLOTS 112u
#define ERS_MON_SNAP_BIT 0
#define ERS_TRC_ENABLE_BIT 0
#define ERS_TRC_STOP_FULL_BIT 1
#define ERS_TRC_TRIG_UNC_BIT 2
#define ERS_TRC_MASK_LSB 16u /* 23:16 event mask, bit e = event type e */
#define ERS_TRC_CTRL_RESET 0x00FE0000u
#define ERS_TRC_CLEAR_BIT 0
#define ERS_TRC_WRAPPED_BIT 16u
#define ERS_TRC_STOPPED_BIT 17u
#define ERS_TRC_TRIGGERED_BIT 18u
#define ERS_INJ_ARM_BIT 0
#define ERS_INJ_EVERY_BIT 1
#define ERS_INJ_BY_TAG_BIT 2
#define ERS_INJ_BY_INDEX_BIT 3
#define ERS_INJ_ERASE_BIT 4
#define ERS_HALT_ARM_BIT 0
#define ERS_HALT_ANY_BIT 1
#define ERS_HALT_RESUME_BIT 0
#define ERS_HALT_HALTED_BIT 0
#define ERS_HALT_SNAP_VALID_BIT 1
#define ERS_HALT_SNAP_MATCH_BIT 2
#define ERS_PINJ_RAM_LSB 0     /* 3:0 RAM */
#define ERS_PINJ_ALL_BIT 8     /* every byte's parity bit, else byte 0's */
#define ERS_PINJ_COUNT_LSB 16u /* 23:16 writes to invert, 0 cancels */
#define ERS_PINJ_ARM_BIT 31u   /* write 1 to load; reads as 0 */
#define ERS_CNT_CYCLES 0
#define ERS_CNT_CW_DECODED 1
#define ERS_CNT_CW_ENCODED 2
#define ERS_CNT_CW_DISCARDED 3
#define ERS_CNT_SYM_CORRECTED 4
#define ERS_CNT_ERASURES 5
#define ERS_CNT_UNC_ERASURE_OVF 6
#define ERS_CNT_UNC_DEGREE_FAIL 7
#define ERS_CNT_UNC_ROOT_COUNT 8
#define ERS_CNT_CW_INJECTED 9
#define ERS_CNT_RD_BEATS 10u
#define ERS_CNT_WR_BEATS 11u
#define ERS_CNT_RD_ERR 12u
#define ERS_CNT_WR_ERR 13u
#define ERS_CNT_TRACE_DROPS 14u
#define ERS_CNT_STALL_PACK 16u
#define ERS_CNT_STALL_SYN 17u
#define ERS_CNT_STALL_ERA 18u
#define ERS_CNT_STALL_KES 19u
#define ERS_CNT_STALL_CSEE 20u
#define ERS_CNT_STALL_CBUF 21u
#define ERS_CNT_STALL_WRITE 22u
#define ERS_CNT_STALL_ENC 23u
#define ERS_CNT_HALT_CYCLES 24u
#define ERS_CNT_CW_REBUILT 25u   /* decisions of the rebuild unit */
#define ERS_CNT_CW_FALLBACK 26u  /* rebuild codewords decided by the Chien search */
#define ERS_CNT_CW_UNCHECKED 27u /* rebuilt with e = n-k: no errata syndrome left */
#define ERS_CNT_HIST 32u /* HIST[b] at 32+b, b = 0..T_MAX; HIST_UNC at 33+T_MAX */
#define ERS_CNT_OCC 64u /* queue q: 64+4q SQ sum, +1 SQ max, +2 CQ sum, +3 CQ max */
#define ERS_CNT_OCC_STRIDE 4
#define ERS_CNT_PAR 96u /* RAM r: parity errors at 96+r */
#define ERS_TEV_DESC_ACCEPTED 1
#define ERS_TEV_JOB_DISPATCHED 2
#define ERS_TEV_FIRST_READ 3
#define ERS_TEV_CW_DECISION 4
#define ERS_TEV_COMPLETION 5
#define ERS_TEV_AXI_ERROR 6
#define ERS_TEV_ABORT 7
#define ERS_TRC_ENTRY_BYTES 16u
#define ERS_TRC_PERR_BIT 15u /* entry word 1: the entry failed its parity check on read */
#define ERS_W_TRACE 0x8000u /* entry i at +16i, word w at +4w */
#define ERS_W_SYND 0xC000u /* S_j at +4j */
#define ERS_W_TSYN 0xC100u /* T_j at +4j */
#define ERS_W_GAMMA 0xC200u /* Gamma_j at +4j */
#define ERS_W_SIGMA 0xC300u /* error locator sigma_j at +4j (zero for j > T_MAX) */
#define ERS_W_OMEGA 0xC400u /* errata evaluator Omega_j at +4j, in the scale of sigma */
/* Profile constants of profile p at ERS_W_PCONST + p * ERS_PCONST_STRIDE, one word each
 * (symbols in bits 9:0); readable while the profile is VALID. */
#define ERS_W_PCONST 0xE000u
#define ERS_PCONST_STRIDE 0x400u
#define ERS_PC_NK 0x000u           /* n-k */
#define ERS_PC_PAD 0x004u          /* z = (-n) mod P front-pad symbols */
#define ERS_PC_BEATS 0x008u        /* (n+z)/P beats of a decode codeword */
#define ERS_PC_ENC_BEATS 0x00Cu    /* ceil(k/P) beats of an encode message */
#define ERS_PC_CW_BYTES 0x010u     /* ceil(m(n-p)/8) bytes of a stored codeword */
#define ERS_PC_MSG_BYTES 0x014u    /* ceil(mk/8) bytes of an encode message */
#define ERS_PC_BMP_BYTES 0x018u    /* ceil((n-p)/8) bytes of a codeword's erasure bitmap */
#define ERS_PC_SYN_STEP 0x01Cu     /* alpha^(-fcr*P) */
#define ERS_PC_POS_TOP 0x020u      /* alpha^(n+z-1) */
#define ERS_PC_FORNEY_STEP 0x024u  /* alpha^((fcr+n-k)*P) */
#define ERS_PC_SYN_SCALE0 0x100u   /* lane l at +4l: alpha^(fcr*(n+z-1-l)) */
#define ERS_PC_FORNEY0 0x180u      /* lane l at +4l: alpha^(-(fcr+n-k)*(n+z-1-l)) */
#define ERS_PC_CHIEN_OFF 0x200u    /* j at +4j, j <= 2*T_MAX: alpha^(-j*(n+z-1)) */
#define ERS_PC_GEN 0x300u          /* j at +4j, j <= 2*T_MAX: generator coefficient j */

#define ERS_CNT_SNAP_LO(i) (ERS_R_CNT_SNAP + (unsigned)(i) * ERS_CNT_STRIDE)
#define ERS_CNT_SNAP_HI(i) (ERS_R_CNT_SNAP + (unsigned)(i) * ERS_CNT_STRIDE + 4u)
#define ERS_TRC_ENTRY(i, w) (ERS_W_TRACE + (unsigned)(i) * ERS_TRC_ENTRY_BYTES + 4u * (w))
#define ERS_PCONST(p, off) (ERS_W_PCONST + (unsigned)(p) * ERS_PCONST_STRIDE + (off))
#define ERS_TRC_PTR_MASK 0xFFFFu
#define ERS_TRC_EVENT_MASK_BITS 0xFFu
#define ERS_WIN_SYM_MASK 0x3FFu

#endif /* ERS_REGS_H */
