/*
 * ers_drv.h: a small driver of the Etna-RS engine: identification, profile set-up, queue
 * set-up, submission and completion polling, and the packing of the memory formats.
 *
 * Register access goes through two callbacks (32-bit read and write at a byte offset of the
 * AXI4-Lite window), so the driver runs on a memory-mapped system or against a model. Ring
 * memory is plain host memory that the engine reaches over its AXI4 port at the ring's bus
 * address; the caller allocates it (SQ 32-byte aligned, CQ 16-byte aligned).
 */
#ifndef ERS_DRV_H
#define ERS_DRV_H

#include <stddef.h>
#include <stdint.h>

#include "ers_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef uint32_t (*ers_rd32_fn)(void *ctx, uint32_t offset);
typedef void (*ers_wr32_fn)(void *ctx, uint32_t offset, uint32_t value);

struct ers_dev {
  void *ctx;
  ers_rd32_fn rd32;
  ers_wr32_fn wr32;
  /* filled by ers_init from CONFIG0 / CONFIG1 */
  unsigned p;
  unsigned t_max;
  unsigned n_queues;
  unsigned n_profiles;
  unsigned axi_bytes;
  unsigned axi_max_rd;
};

struct ers_ring {
  volatile uint8_t *sq; /* sq_size x 32 bytes */
  uint64_t sq_bus;      /* bus address of sq */
  uint16_t sq_size;
  uint16_t sq_tail;
  uint16_t sq_head; /* last SQ head reported by a completion */
  volatile uint8_t *cq; /* cq_size x 16 bytes */
  uint64_t cq_bus;
  uint16_t cq_size;
  uint16_t cq_head;
  uint8_t phase;     /* phase of the current pass over the CQ: 1 on the first */
  uint32_t addr_ext; /* bus address bits 63:40 of every buffer of this queue */
};

struct ers_desc {
  uint8_t opcode; /* ERS_OP_* */
  uint8_t copies; /* combine-and-decode: 2 or 3 */
  uint8_t bitmap; /* erasure bitmap present */
  uint8_t irq;    /* interrupt on completion */
  uint8_t strict; /* combine-and-decode: strict vote */
  uint8_t n_list; /* rebuild: entries of the position list at bmp (0..63) */
  uint8_t prof;
  uint16_t count;
  uint16_t tag;
  uint64_t src[3]; /* bits 39:0 used */
  uint64_t bmp; /* erasure bitmap, or rebuild: position list (even) */
  uint64_t dst;
};

struct ers_cpl {
  uint16_t tag;
  uint8_t status; /* ERS_CPL_* */
  uint8_t queue;
  uint16_t sq_head;
  uint16_t n_codewords;
  uint32_t n_symbols;
  uint16_t n_uncorrectable;
  uint8_t resp;
  uint8_t stream;
  uint8_t write_side;
  uint8_t phase;
};

struct ers_rec {
  uint16_t cw_idx;
  uint8_t n_errors;
  uint8_t n_erasures;
  uint8_t uncorrectable;
  uint8_t reason; /* ERS_UNC_* */
  uint8_t rebuilt;   /* rebuild job: values from the syndromes */
  uint8_t fallback;  /* rebuild job: decided by the errors-and-erasures path */
  uint8_t unchecked; /* rebuilt with e = n-k */
};

struct ers_profile {
  uint8_t field; /* ERS_FIELD_GF8 or ERS_FIELD_GF10 */
  uint16_t n;
  uint16_t k;
  uint16_t fcr;
  uint8_t punct;
};

enum {
  ERS_OK = 0,
  ERS_ERR_NODEV = -1,   /* ID or VERSION wrong */
  ERS_ERR_TIMEOUT = -2, /* a profile stayed COMPUTING */
  ERS_ERR_INVAL = -3,   /* argument out of range or profile refused */
  ERS_ERR_FULL = -4     /* submission ring full */
};

int ers_init(struct ers_dev *dev, unsigned max_polls);
int ers_profile_set(struct ers_dev *dev, unsigned p, const struct ers_profile *prof,
                    unsigned max_polls);
int ers_profile_wait(struct ers_dev *dev, unsigned p, unsigned max_polls);
int ers_queue_setup(struct ers_dev *dev, unsigned q, struct ers_ring *ring, uint8_t weight,
                    uint32_t coal);
void ers_enable(struct ers_dev *dev, int on);
int ers_submit(struct ers_dev *dev, unsigned q, struct ers_ring *ring,
               const struct ers_desc *desc);
int ers_poll(struct ers_dev *dev, unsigned q, struct ers_ring *ring, struct ers_cpl *out,
             unsigned max);

void ers_desc_pack(const struct ers_desc *desc, uint8_t out[ERS_DESC_BYTES]);
void ers_cpl_unpack(const volatile uint8_t in[ERS_CPL_BYTES], struct ers_cpl *cpl);
void ers_rec_unpack(const uint8_t in[ERS_REC_BYTES], struct ers_rec *rec);
size_t ers_rec_offset(const struct ers_profile *prof, unsigned count);

/* Debug and performance monitor. ers_mon_snapshot copies every counter into its snapshot
 * register and clears it in one cycle; ers_mon_counter reads snapshot i (48 bits at most).
 * ers_trace_read copies the four words of trace entry i (TRC_STATUS gives the write pointer
 * and the wrap flag). ers_halt_resume releases a halted codeword. */
void ers_mon_snapshot(struct ers_dev *dev);
uint64_t ers_mon_counter(struct ers_dev *dev, unsigned i);
void ers_trace_read(struct ers_dev *dev, unsigned i, uint32_t out[4]);
int ers_halted(struct ers_dev *dev);
void ers_halt_resume(struct ers_dev *dev);

/* RAM parity (architecture, "RAM parity"; register map, PAR_INJ and PAR_CAPTURE).
 * ers_par_inject arms an injection: the wrappers of RAM `ram` (ERS_PAR_*) invert the stored
 * parity of their next `count` writes (byte 0's bit, or every byte's with `all`), so those words
 * fail when they are read back; count 0 cancels the RAM's pending injection. A RAM number of
 * ERS_N_PAR_RAMS or more, or a count past 255, returns ERS_ERR_INVAL and writes nothing.
 * ers_par_capture reads PAR_CAPTURE; when it holds an error it stores the RAM and the word
 * address (either pointer may be NULL), clears ERR_CAUSE.PARITY (which clears the capture; a
 * report in the cycle of the clear is captured anew) and returns 1, else it returns 0 and
 * clears nothing. Errors after the first one of a capture are seen only in the PAR_ERR
 * counters (ERS_CNT_PAR + ram); IRQ_STATUS.ERROR is left to the caller. */
int ers_par_inject(struct ers_dev *dev, unsigned ram, unsigned count, int all);
int ers_par_capture(struct ers_dev *dev, unsigned *ram, unsigned *addr);

/* Read-ahead allowance of the read pacing (register map, PACE_CTRL and PACE_STATUS). After
 * reset the engine measures the memory's read latency on copy-0 bursts and allows the bytes
 * that the R port takes over it (ers_pace_measured returns to that mode). ers_pace_fixed sets
 * the allowance to `bytes` instead (0: no allowance, the pacing limit alone); the engine
 * caps it at ers_pace_cap bytes. A value past the 16-bit field returns ERS_ERR_INVAL and
 * writes nothing. ers_pace_status reads the allowance in use (bytes) and the measured read
 * latency (core cycles); either pointer may be NULL. */
void ers_pace_measured(struct ers_dev *dev);
int ers_pace_fixed(struct ers_dev *dev, unsigned bytes);
unsigned ers_pace_cap(const struct ers_dev *dev);
void ers_pace_status(struct ers_dev *dev, unsigned *allow, unsigned *lat);

#ifdef __cplusplus
}
#endif

#endif /* ERS_DRV_H */
