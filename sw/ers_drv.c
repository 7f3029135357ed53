/*
 * ers_drv.c: the Etna-RS driver (see ers_drv.h).
 *
 * Ordering: a descriptor is complete in memory before the SQ tail doorbell that publishes it
 * (write fence); a completion entry is owned by software once its phase bit matches the pass,
 * and its other bytes are read only after that (read fence).
 */
#include "ers_drv.h"

#include <string.h>

#if defined(__GNUC__)
#define ERS_FENCE() __atomic_thread_fence(__ATOMIC_SEQ_CST)
#else
#define ERS_FENCE() ((void)0)
#endif

static uint32_t rd(struct ers_dev *dev, uint32_t off) { return dev->rd32(dev->ctx, off); }

static void wr(struct ers_dev *dev, uint32_t off, uint32_t v) { dev->wr32(dev->ctx, off, v); }

static void put_le(uint8_t *p, uint64_t v, unsigned bytes) {
  unsigned i;
  for (i = 0; i < bytes; i++) p[i] = (uint8_t)(v >> (8u * i));
}

static uint64_t get_le(const volatile uint8_t *p, unsigned bytes) {
  uint64_t v = 0;
  unsigned i;
  for (i = 0; i < bytes; i++) v |= (uint64_t)p[i] << (8u * i);
  return v;
}

int ers_init(struct ers_dev *dev, unsigned max_polls) {
  uint32_t c0, c1;
  unsigned p;
  if (rd(dev, ERS_R_ID) != ERS_ID_VALUE || rd(dev, ERS_R_VERSION) != ERS_VERSION_VALUE)
    return ERS_ERR_NODEV;
  c0 = rd(dev, ERS_R_CONFIG0);
  c1 = rd(dev, ERS_R_CONFIG1);
  dev->p = (c0 >> ERS_CONFIG0_P_SHIFT) & ERS_CONFIG0_P_MASK;
  dev->t_max = (c0 >> ERS_CONFIG0_T_MAX_SHIFT) & ERS_CONFIG0_T_MAX_MASK;
  dev->n_queues = (c0 >> ERS_CONFIG0_N_QUEUES_SHIFT) & ERS_CONFIG0_N_QUEUES_MASK;
  dev->n_profiles = (c0 >> ERS_CONFIG0_N_PROFILES_SHIFT) & ERS_CONFIG0_N_PROFILES_MASK;
  dev->axi_bytes = (c1 >> ERS_CONFIG1_AXI_BYTES_SHIFT) & ERS_CONFIG1_AXI_BYTES_MASK;
  dev->axi_max_rd = (c1 >> ERS_CONFIG1_AXI_MAX_RD_SHIFT) & ERS_CONFIG1_AXI_MAX_RD_MASK;
  /* The shipped profiles are computed after reset: wait until none is COMPUTING. */
  for (p = 0; p < dev->n_profiles; p++) {
    unsigned n = 0;
    while (((rd(dev, ERS_P_BASE(p) + ERS_P_STATE) >> ERS_P_STATE_SHIFT) & ERS_P_STATE_MASK) ==
           ERS_PS_COMPUTING) {
      if (++n > max_polls) return ERS_ERR_TIMEOUT;
    }
  }
  return ERS_OK;
}

int ers_profile_wait(struct ers_dev *dev, unsigned p, unsigned max_polls) {
  unsigned n = 0;
  for (;;) {
    uint32_t st = (rd(dev, ERS_P_BASE(p) + ERS_P_STATE) >> ERS_P_STATE_SHIFT) & ERS_P_STATE_MASK;
    if (st == ERS_PS_VALID) return ERS_OK;
    if (st != ERS_PS_COMPUTING) return ERS_ERR_INVAL;
    if (++n > max_polls) return ERS_ERR_TIMEOUT;
  }
}

int ers_profile_set(struct ers_dev *dev, unsigned p, const struct ers_profile *prof,
                    unsigned max_polls) {
  uint32_t base;
  if (p >= dev->n_profiles) return ERS_ERR_INVAL;
  base = ERS_P_BASE(p);
  wr(dev, base + ERS_P_FIELD, prof->field & ERS_P_FIELD_MASK);
  wr(dev, base + ERS_P_N, prof->n & ERS_P_NKF_MASK);
  wr(dev, base + ERS_P_K, prof->k & ERS_P_NKF_MASK);
  wr(dev, base + ERS_P_FCR, prof->fcr & ERS_P_NKF_MASK);
  wr(dev, base + ERS_P_PUNCT, prof->punct & ERS_P_PUNCT_MASK);
  wr(dev, base + ERS_P_COMMIT, 1u);
  return ers_profile_wait(dev, p, max_polls);
}

int ers_queue_setup(struct ers_dev *dev, unsigned q, struct ers_ring *ring, uint8_t weight,
                    uint32_t coal) {
  uint32_t base;
  unsigned i;
  if (q >= dev->n_queues || ring->sq_size < 2 || ring->cq_size < 2 || (ring->sq_bus & 31u) ||
      (ring->cq_bus & 15u))
    return ERS_ERR_INVAL;
  base = ERS_Q_BASE(q);
  for (i = 0; i < (unsigned)ring->cq_size * ERS_CPL_BYTES; i++) ring->cq[i] = 0;
  ring->sq_tail = 0;
  ring->sq_head = 0;
  ring->cq_head = 0;
  ring->phase = 1;
  ERS_FENCE();
  wr(dev, base + ERS_Q_SQ_BASE_LO, (uint32_t)ring->sq_bus);
  wr(dev, base + ERS_Q_SQ_BASE_HI, (uint32_t)(ring->sq_bus >> 32));
  wr(dev, base + ERS_Q_SQ_SIZE, ring->sq_size);
  wr(dev, base + ERS_Q_CQ_BASE_LO, (uint32_t)ring->cq_bus);
  wr(dev, base + ERS_Q_CQ_BASE_HI, (uint32_t)(ring->cq_bus >> 32));
  wr(dev, base + ERS_Q_CQ_SIZE, ring->cq_size);
  wr(dev, base + ERS_Q_WEIGHT, weight);
  wr(dev, base + ERS_Q_ADDR_EXT, ring->addr_ext & ERS_Q_ADDR_EXT_MASK);
  wr(dev, base + ERS_Q_COAL, coal);
  wr(dev, base + ERS_Q_CTRL, ERS_QCTRL_ENABLE);
  return ERS_OK;
}

void ers_enable(struct ers_dev *dev, int on) { wr(dev, ERS_R_CTRL, on ? ERS_CTRL_ENABLE : 0u); }

int ers_submit(struct ers_dev *dev, unsigned q, struct ers_ring *ring,
               const struct ers_desc *desc) {
  uint8_t buf[ERS_DESC_BYTES];
  uint16_t next = (uint16_t)((ring->sq_tail + 1u) % ring->sq_size);
  unsigned i;
  if (next == ring->sq_head) return ERS_ERR_FULL;
  ers_desc_pack(desc, buf);
  for (i = 0; i < ERS_DESC_BYTES; i++) {
    ring->sq[(size_t)ring->sq_tail * ERS_DESC_BYTES + i] = buf[i];
  }
  ring->sq_tail = next;
  ERS_FENCE();
  wr(dev, ERS_Q_BASE(q) + ERS_Q_SQ_TAIL, ring->sq_tail);
  return ERS_OK;
}

int ers_poll(struct ers_dev *dev, unsigned q, struct ers_ring *ring, struct ers_cpl *out,
             unsigned max) {
  unsigned n = 0;
  while (n < max) {
    const volatile uint8_t *e = ring->cq + (size_t)ring->cq_head * ERS_CPL_BYTES;
    if (((e[ERS_CPL_PHASE_BYTE] & ERS_CPL_PHASE) != 0) != (ring->phase != 0)) break;
    ERS_FENCE();
    ers_cpl_unpack(e, &out[n]);
    ring->sq_head = out[n].sq_head;
    ring->cq_head = (uint16_t)((ring->cq_head + 1u) % ring->cq_size);
    if (ring->cq_head == 0) ring->phase ^= 1u;
    n++;
  }
  if (n) wr(dev, ERS_Q_BASE(q) + ERS_Q_CQ_HEAD, ring->cq_head);
  return (int)n;
}

void ers_desc_pack(const struct ers_desc *d, uint8_t out[ERS_DESC_BYTES]) {
  memset(out, 0, ERS_DESC_BYTES);
  out[ERS_DESC_OPCODE_BYTE] = (uint8_t)((d->opcode & ERS_DESC_OPCODE_MASK) |
                                        ((d->copies & ERS_DESC_COPIES_MASK)
                                         << ERS_DESC_COPIES_SHIFT) |
                                        (d->bitmap ? ERS_DESC_FLAG_BITMAP : 0u) |
                                        (d->irq ? ERS_DESC_FLAG_IRQ : 0u));
  out[ERS_DESC_PROF_BYTE] = (uint8_t)((d->prof & ERS_DESC_PROF_MASK) |
                                      (d->strict ? ERS_DESC_FLAG_STRICT : 0u));
  put_le(out + ERS_DESC_COUNT_BYTE, d->count, 2);
  put_le(out + ERS_DESC_TAG_BYTE, d->tag, 2);
  out[ERS_DESC_NLIST_BYTE] = (uint8_t)(d->n_list & ERS_DESC_NLIST_MASK);
  put_le(out + ERS_DESC_SRC0_BYTE, d->src[0], ERS_DESC_ADDR_BYTES);
  put_le(out + ERS_DESC_SRC1_BYTE, d->src[1], ERS_DESC_ADDR_BYTES);
  put_le(out + ERS_DESC_SRC2_BYTE, d->src[2], ERS_DESC_ADDR_BYTES);
  put_le(out + ERS_DESC_BMP_BYTE, d->bmp, ERS_DESC_ADDR_BYTES);
  put_le(out + ERS_DESC_DST_BYTE, d->dst, ERS_DESC_ADDR_BYTES);
}

void ers_cpl_unpack(const volatile uint8_t in[ERS_CPL_BYTES], struct ers_cpl *c) {
  uint8_t err = in[ERS_CPL_ERR_BYTE];
  c->tag = (uint16_t)get_le(in + ERS_CPL_TAG_BYTE, 2);
  c->status = in[ERS_CPL_STATUS_BYTE];
  c->queue = (uint8_t)(in[ERS_CPL_QUEUE_BYTE] & ERS_CPL_QUEUE_MASK);
  c->sq_head = (uint16_t)get_le(in + ERS_CPL_SQHEAD_BYTE, 2);
  c->n_codewords = (uint16_t)get_le(in + ERS_CPL_NCW_BYTE, 2);
  c->n_symbols = (uint32_t)get_le(in + ERS_CPL_NSYM_BYTE, 4);
  c->n_uncorrectable = (uint16_t)get_le(in + ERS_CPL_NUNC_BYTE, 2);
  c->resp = (uint8_t)((err >> ERS_CPL_RESP_SHIFT) & ERS_CPL_RESP_MASK);
  c->stream = (uint8_t)((err >> ERS_CPL_STREAM_SHIFT) & ERS_CPL_STREAM_MASK);
  c->write_side = (uint8_t)((err & ERS_CPL_WRSIDE) != 0);
  c->phase = (uint8_t)((in[ERS_CPL_PHASE_BYTE] & ERS_CPL_PHASE) != 0);
}

void ers_rec_unpack(const uint8_t in[ERS_REC_BYTES], struct ers_rec *r) {
  uint8_t flags = in[ERS_REC_FLAGS_BYTE];
  r->cw_idx = (uint16_t)get_le(in + ERS_REC_CW_IDX_BYTE, 2);
  r->n_errors = in[ERS_REC_NERR_BYTE];
  r->n_erasures = in[ERS_REC_NERA_BYTE];
  r->uncorrectable = (uint8_t)((flags & ERS_REC_UNC) != 0);
  r->reason = (uint8_t)((flags >> ERS_REC_REASON_SHIFT) & ERS_REC_REASON_MASK);
  r->rebuilt = (uint8_t)((flags & ERS_REC_REBUILT) != 0);
  r->fallback = (uint8_t)((flags & ERS_REC_FALLBACK) != 0);
  r->unchecked = (uint8_t)((flags & ERS_REC_UNCHECKED) != 0);
}

size_t ers_rec_offset(const struct ers_profile *prof, unsigned count) {
  unsigned m = prof->field == ERS_FIELD_GF10 ? 10u : 8u;
  size_t cw_bytes = ((size_t)(prof->n - prof->punct) * m + 7u) / 8u;
  return (cw_bytes * count + 15u) & ~(size_t)15u;
}

void ers_mon_snapshot(struct ers_dev *dev) { wr(dev, ERS_R_MON_CTRL, 1u << ERS_MON_SNAP_BIT); }

uint64_t ers_mon_counter(struct ers_dev *dev, unsigned i) {
  uint64_t lo = rd(dev, ERS_CNT_SNAP_LO(i));
  uint64_t hi = rd(dev, ERS_CNT_SNAP_HI(i));
  return (hi << 32) | lo;
}

void ers_trace_read(struct ers_dev *dev, unsigned i, uint32_t out[4]) {
  unsigned w;
  for (w = 0; w < 4u; w++) out[w] = rd(dev, ERS_TRC_ENTRY(i, w));
}

int ers_halted(struct ers_dev *dev) {
  return (rd(dev, ERS_R_HALT_STATUS) & (1u << ERS_HALT_HALTED_BIT)) != 0;
}

void ers_halt_resume(struct ers_dev *dev) { wr(dev, ERS_R_HALT_RESUME, 1u << ERS_HALT_RESUME_BIT); }

int ers_par_inject(struct ers_dev *dev, unsigned ram, unsigned count, int all) {
  if (ram >= ERS_N_PAR_RAMS || count > 0xFFu) return ERS_ERR_INVAL;
  wr(dev, ERS_R_PAR_INJ,
     (1u << ERS_PINJ_ARM_BIT) | ((uint32_t)count << ERS_PINJ_COUNT_LSB) |
         ((all ? 1u : 0u) << ERS_PINJ_ALL_BIT) | ((uint32_t)ram << ERS_PINJ_RAM_LSB));
  return ERS_OK;
}

int ers_par_capture(struct ers_dev *dev, unsigned *ram, unsigned *addr) {
  uint32_t v = rd(dev, ERS_R_PAR_CAPTURE);
  if (!(v & (1u << ERS_PARCAP_VALID_BIT))) return 0;
  if (ram) *ram = (v >> ERS_PARCAP_RAM_LSB) & ERS_PARCAP_RAM_MASK;
  if (addr) *addr = (v >> ERS_PARCAP_ADDR_LSB) & ERS_PARCAP_ADDR_MASK;
  wr(dev, ERS_R_ERR_CAUSE, ERS_ERR_PARITY);
  return 1;
}

void ers_pace_measured(struct ers_dev *dev) { wr(dev, ERS_R_PACE_CTRL, 0u); }

int ers_pace_fixed(struct ers_dev *dev, unsigned bytes) {
  if (bytes > ERS_PACE_BYTES_MASK) return ERS_ERR_INVAL;
  wr(dev, ERS_R_PACE_CTRL, ERS_PACE_FIXED | ((uint32_t)bytes << ERS_PACE_BYTES_SHIFT));
  return ERS_OK;
}

/* AXI_MAX_RD bursts of 16 beats. */
unsigned ers_pace_cap(const struct ers_dev *dev) {
  return dev->axi_max_rd * 16u * dev->axi_bytes;
}

void ers_pace_status(struct ers_dev *dev, unsigned *allow, unsigned *lat) {
  uint32_t v = rd(dev, ERS_R_PACE_STATUS);
  if (allow) *allow = (v >> ERS_PACE_ALLOW_SHIFT) & ERS_PACE_ALLOW_MASK;
  if (lat) *lat = (v >> ERS_PACE_LAT_SHIFT) & ERS_PACE_LAT_MASK;
}
