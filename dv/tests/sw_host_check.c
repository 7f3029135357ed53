/*
 * sw_host_check.c: host build of the driver against a register model, run by
 * test_static_sw_driver.py. It prints, one item per line, what the Python side compares with the
 * reference model: the values the driver decoded from CONFIG0/1, every register write of a
 * queue set-up and a submission (offset and value), the packed descriptor, a completion
 * entry and a status record unpacked from bytes given on the command line, the writes of the
 * read-ahead allowance settings (fixed, a fixed value past the field refused, measured), the
 * allowance cap, and PACE_STATUS decoded from a value given on the command line.
 *
 * usage: sw_host_check CONFIG0 CONFIG1 CPL_HEX16 REC_HEX8 PACE_STATUS
 */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ers_drv.h"

static uint32_t regs[0x10000 / 4];

static uint32_t mock_rd(void *ctx, uint32_t off) {
  (void)ctx;
  if (off >= ERS_RANGE_PROF && off < ERS_RANGE_MON && (off & 0x1Fu) == ERS_P_STATE)
    return ERS_PS_VALID;
  return regs[off / 4];
}

static void mock_wr(void *ctx, uint32_t off, uint32_t v) {
  (void)ctx;
  regs[off / 4] = v;
  printf("W %04x %08x\n", (unsigned)off, (unsigned)v);
}

static void hex_bytes(const char *s, uint8_t *out, unsigned n) {
  unsigned i;
  for (i = 0; i < n; i++) {
    char b[3] = {s[2 * i], s[2 * i + 1], 0};
    out[i] = (uint8_t)strtoul(b, NULL, 16);
  }
}

int main(int argc, char **argv) {
  static uint8_t sq[4 * ERS_DESC_BYTES];
  static uint8_t cq[4 * ERS_CPL_BYTES];
  struct ers_dev dev;
  struct ers_ring ring;
  struct ers_desc d;
  struct ers_cpl cpl;
  struct ers_rec rec;
  uint8_t recb[ERS_REC_BYTES];
  unsigned i, allow, lat;
  int rc;
  if (argc != 6 || strlen(argv[3]) != 32 || strlen(argv[4]) != 16) return 2;
  regs[ERS_R_ID / 4] = ERS_ID_VALUE;
  regs[ERS_R_VERSION / 4] = ERS_VERSION_VALUE;
  regs[ERS_R_CONFIG0 / 4] = (uint32_t)strtoul(argv[1], NULL, 0);
  regs[ERS_R_CONFIG1 / 4] = (uint32_t)strtoul(argv[2], NULL, 0);
  regs[ERS_R_PACE_STATUS / 4] = (uint32_t)strtoul(argv[5], NULL, 0);
  memset(&dev, 0, sizeof dev);
  dev.rd32 = mock_rd;
  dev.wr32 = mock_wr;
  rc = ers_init(&dev, 10);
  printf("init %d p %u t_max %u queues %u profiles %u axi_bytes %u axi_max_rd %u\n", rc, dev.p,
         dev.t_max, dev.n_queues, dev.n_profiles, dev.axi_bytes, dev.axi_max_rd);
  memset(&ring, 0, sizeof ring);
  memset(cq, 0xEE, sizeof cq);
  ring.sq = sq;
  ring.sq_bus = 0x0000001234567840ull;
  ring.sq_size = 4;
  ring.cq = cq;
  ring.cq_bus = 0x0000000000ABC010ull;
  ring.cq_size = 4;
  ring.addr_ext = 0x00A5A5A5u;
  rc = ers_queue_setup(&dev, 1, &ring, 3, 0x00400002u);
  printf("setup %d cq_zero %d\n", rc, cq[0] == 0 && cq[sizeof cq - 1] == 0);
  memset(&d, 0, sizeof d);
  d.opcode = ERS_OP_COMBINE;
  d.copies = 3;
  d.bitmap = 1;
  d.irq = 1;
  d.strict = 1;
  d.prof = 5;
  d.count = 0xBEEF;
  d.tag = 0x1234;
  d.src[0] = 0x0102030405ull;
  d.src[1] = 0xA1A2A3A4A5ull;
  d.src[2] = 0xFFFFFFFFFFull;
  d.bmp = 0x0000000001ull;
  d.dst = 0x8000000000ull;
  rc = ers_submit(&dev, 1, &ring, &d);
  printf("submit %d\n", rc);
  printf("desc ");
  for (i = 0; i < ERS_DESC_BYTES; i++) printf("%02x", sq[i]);
  printf("\n");
  hex_bytes(argv[3], cq, ERS_CPL_BYTES);
  rc = ers_poll(&dev, 1, &ring, &cpl, 4);
  printf("poll %d tag %u status %u queue %u sq_head %u n_cw %u n_sym %lu n_unc %u resp %u "
         "stream %u wrside %u phase %u cq_head %u\n",
         rc, cpl.tag, cpl.status, cpl.queue, cpl.sq_head, cpl.n_codewords,
         (unsigned long)cpl.n_symbols, cpl.n_uncorrectable, cpl.resp, cpl.stream,
         cpl.write_side, cpl.phase, ring.cq_head);
  hex_bytes(argv[4], recb, ERS_REC_BYTES);
  ers_rec_unpack(recb, &rec);
  printf("rec cw_idx %u n_errors %u n_erasures %u unc %u reason %u\n", rec.cw_idx,
         rec.n_errors, rec.n_erasures, rec.uncorrectable, rec.reason);
  rc = ers_pace_fixed(&dev, 0x1234u);
  printf("pace_fixed %d\n", rc);
  rc = ers_pace_fixed(&dev, ERS_PACE_BYTES_MASK + 1u);
  printf("pace_too_big %d\n", rc);
  ers_pace_measured(&dev);
  allow = lat = 0xFFFFFFFFu;
  ers_pace_status(&dev, &allow, &lat);
  ers_pace_status(&dev, NULL, NULL);
  printf("pace_status 0 allow %u lat %u cap %u\n", allow, lat, ers_pace_cap(&dev));
  return 0;
}
