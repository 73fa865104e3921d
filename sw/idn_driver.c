/*
 * idn_driver.c: polled driver for Idaho-NFC (see idn_driver.h). No locking: one caller.
 */
#include "idn_driver.h"

#include <string.h>

static inline void wr32(struct idn_dev *dev, uint32_t off, uint32_t v)
{
  dev->regs[off / 4u] = v;
}

static inline uint32_t rd32(struct idn_dev *dev, uint32_t off)
{
  return dev->regs[off / 4u];
}

int idn_init(struct idn_dev *dev)
{
  if (rd32(dev, IDN_REG_ID) != IDN_ID_VALUE) {
    return -1;
  }
  for (unsigned r = 0; r < 4u; r++) {
    struct idn_ring *ring = &dev->ring[r];
    wr32(dev, IDN_REG_RING_BASE_LO(r), (uint32_t)ring->phys);
    wr32(dev, IDN_REG_RING_BASE_HI(r), (uint32_t)(ring->phys >> 32));
    wr32(dev, IDN_REG_RING_SIZE(r), (1u << 8) | ring->log2_entries);
    ring->tail = 0;
  }
  memset(dev->cpl, 0, sizeof(struct idn_cpl) << dev->cpl_log2_entries);
  wr32(dev, IDN_REG_CPL_BASE_LO, (uint32_t)dev->cpl_phys);
  wr32(dev, IDN_REG_CPL_BASE_HI, (uint32_t)(dev->cpl_phys >> 32));
  wr32(dev, IDN_REG_CPL_SIZE, dev->cpl_log2_entries);
  wr32(dev, IDN_REG_CPL_HEAD, 0);
  dev->cpl_head = 0;
  dev->cpl_phase = 1;
  wr32(dev, IDN_REG_IRQ_ENABLE, IDN_IRQ_CPL | IDN_IRQ_ERR);
  wr32(dev, IDN_REG_CTRL, IDN_CTRL_ENABLE | IDN_CTRL_SCRAMBLE);
  return 0;
}

void idn_desc_set_segment(struct idn_desc *d, unsigned i, uint64_t addr, uint32_t bytes)
{
  uint64_t gran = (bytes / IDN_GRANULE_BYTES) & 0x3Fu; /* 64 granules encode as 0 */
  uint64_t v = ((addr >> 6) & ((1ull << 42) - 1u)) | (gran << 42);
  for (unsigned b = 0; b < 6u; b++) {
    d->seg[i][b] = (uint8_t)(v >> (8u * b));
  }
}

int idn_submit(struct idn_dev *dev, unsigned ring, const struct idn_desc *d)
{
  struct idn_ring *rg = &dev->ring[ring];
  uint16_t mask = (uint16_t)((1u << rg->log2_entries) - 1u);
  uint16_t next = (uint16_t)((rg->tail + 1u) & mask);
  if (next == (uint16_t)(rd32(dev, IDN_REG_RING_HEAD(ring)) & mask)) {
    return -1; /* ring full */
  }
  rg->desc[rg->tail] = *d;
  rg->tail = next;
  wr32(dev, IDN_REG_DOORBELL(ring), rg->tail);
  return 0;
}

int idn_poll(struct idn_dev *dev, struct idn_cpl *out)
{
  volatile struct idn_cpl *c = &dev->cpl[dev->cpl_head];
  if (((c->dw0 >> 31) & 1u) != dev->cpl_phase) {
    return 0;
  }
  *out = *(const struct idn_cpl *)c;
  dev->cpl_head = (uint16_t)((dev->cpl_head + 1u) & ((1u << dev->cpl_log2_entries) - 1u));
  if (dev->cpl_head == 0) {
    dev->cpl_phase ^= 1u;
  }
  wr32(dev, IDN_REG_CPL_HEAD, dev->cpl_head);
  return 1;
}
