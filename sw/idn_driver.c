/*
 * idn_driver.c: polled driver for Idaho-NFC (see idn_driver.h). No locking: one caller.
 * Registers are accessed as whole 32-bit words at the offsets of idn_regs_t, through
 * IDN_REG_WR32 and IDN_REG_RD32 (idn_driver.h). Builds as C99 and as C11.
 */
#include "idn_driver.h"

#define IDN_WORD_BYTES    4u
#define IDN_ALIGN_MASK    ((uint64_t)IDN_GRANULE_BYTES - 1u)
#define IDN_CPL_PHASE_BIT 31u
#define IDN_SEG_GRAN_LSB  42u
#define IDN_SEG_GRAN_MASK 0x3Fu
#define IDN_SEG_BYTES     6u

/* Byte offsets of registers in the window. */
#define IDN_OFF(field) ((uint32_t)offsetof(idn_regs_t, field))
#define IDN_RING_OFF(r, field)                                                    \
  ((uint32_t)(offsetof(idn_regs_t, RING) + (r) * sizeof(idn_regs__RING_t) +     \
              offsetof(idn_regs__RING_t, field)))
#define IDN_RING_HEAD_OFF(r) \
  ((uint32_t)(offsetof(idn_regs_t, RING_HEAD) + (r) * sizeof(uint32_t)))

static inline void wr32(struct idn_dev *dev, uint32_t off, uint32_t v)
{
  IDN_REG_WR32(dev, off, v);
}

static inline uint32_t rd32(struct idn_dev *dev, uint32_t off)
{
  return IDN_REG_RD32(dev, off);
}

static int log2_in_range(uint16_t log2_entries)
{
  return log2_entries >= IDN_RING_LOG2_MIN && log2_entries <= IDN_RING_LOG2_MAX;
}

int idn_init(struct idn_dev *dev)
{
  if (rd32(dev, IDN_OFF(ID)) != IDN_REGS__ID__VALUE_reset) {
    return -IDN_ERR_ID;
  }
  if (!log2_in_range(dev->cpl_log2_entries) || (dev->cpl_phys & IDN_ALIGN_MASK) != 0u) {
    return -IDN_ERR_ARG;
  }
  for (unsigned r = 0; r < IDN_NUM_RINGS; r++) {
    const struct idn_ring *ring = &dev->ring[r];
    if (!log2_in_range(ring->log2_entries) || (ring->phys & IDN_ALIGN_MASK) != 0u) {
      return -IDN_ERR_ARG;
    }
  }
  for (unsigned r = 0; r < IDN_NUM_RINGS; r++) {
    struct idn_ring *ring = &dev->ring[r];
    uint32_t size = ((uint32_t)ring->weight << IDN_REGS__RING__SIZE__WEIGHT_bp) |
                    ((uint32_t)ring->log2_entries << IDN_REGS__RING__SIZE__LOG2_ENTRIES_bp);
    wr32(dev, IDN_RING_OFF(r, BASE_LO), (uint32_t)ring->phys);
    wr32(dev, IDN_RING_OFF(r, BASE_HI), (uint32_t)(ring->phys >> 32));
    wr32(dev, IDN_RING_OFF(r, SIZE), size);
    ring->tail = 0;
  }
  /* Clear the completion ring through its volatile pointer: no phase bit may look valid. */
  for (uint32_t i = 0; i < (1u << dev->cpl_log2_entries); i++) {
    dev->cpl[i].dw0 = 0u;
    dev->cpl[i].dw1 = 0u;
    dev->cpl[i].dw2 = 0u;
    dev->cpl[i].dw3 = 0u;
  }
  IDN_WMB();
  wr32(dev, IDN_OFF(CPL_BASE_LO), (uint32_t)dev->cpl_phys);
  wr32(dev, IDN_OFF(CPL_BASE_HI), (uint32_t)(dev->cpl_phys >> 32));
  wr32(dev, IDN_OFF(CPL_SIZE), dev->cpl_log2_entries);
  wr32(dev, IDN_OFF(CPL_HEAD), 0u);
  dev->cpl_head = 0;
  dev->cpl_phase = 1;
  wr32(dev, IDN_OFF(IRQ_ENABLE), IDN_REGS__IRQ_ENABLE__CPL_bm | IDN_REGS__IRQ_ENABLE__ERR_bm);
  wr32(dev, IDN_OFF(CTRL), IDN_REGS__CTRL__ENABLE_bm | IDN_REGS__CTRL__SCRAMBLE_bm);
  return 0;
}

/*
 * One scatter segment: a 64-byte aligned address and a length of 64 bytes to 4 KiB in
 * whole granules that does not cross a 4 KiB boundary. Anything else is reported, never
 * truncated.
 */
int idn_desc_set_segment(struct idn_desc *d, unsigned i, uint64_t addr, uint32_t bytes)
{
  const uint64_t page = (uint64_t)IDN_SEG_MAX_GRANULES * IDN_GRANULE_BYTES;
  if (i >= IDN_SG_SEGMENTS || bytes == 0u || (bytes % IDN_GRANULE_BYTES) != 0u ||
      bytes > page || (addr & IDN_ALIGN_MASK) != 0u || (addr >> IDN_SEG_ADDR_BITS) != 0u ||
      (addr / page) != ((addr + bytes - 1u) / page)) {
    return -IDN_ERR_ARG;
  }
  uint64_t gran = (uint64_t)(bytes / IDN_GRANULE_BYTES) & IDN_SEG_GRAN_MASK; /* 64 as 0 */
  uint64_t v = (addr >> 6) | (gran << IDN_SEG_GRAN_LSB);
  for (unsigned b = 0; b < IDN_SEG_BYTES; b++) {
    d->seg[i][b] = (uint8_t)(v >> (8u * b));
  }
  return 0;
}

int idn_submit(struct idn_dev *dev, unsigned ring, const struct idn_desc *d)
{
  if (ring >= IDN_NUM_RINGS) {
    return -IDN_ERR_ARG;
  }
  struct idn_ring *rg = &dev->ring[ring];
  uint16_t mask = (uint16_t)((1u << rg->log2_entries) - 1u);
  uint16_t next = (uint16_t)((rg->tail + 1u) & mask);
  if (next == (uint16_t)(rd32(dev, IDN_RING_HEAD_OFF(ring)) & mask)) {
    return -IDN_ERR_FULL;
  }
  volatile struct idn_desc *slot = &rg->desc[rg->tail];
  slot->dw0 = d->dw0;
  slot->dw1 = d->dw1;
  slot->dw2 = d->dw2;
  slot->user_meta = d->user_meta;
  for (unsigned s = 0; s < IDN_SG_SEGMENTS; s++) {
    for (unsigned b = 0; b < IDN_SEG_BYTES; b++) {
      slot->seg[s][b] = d->seg[s][b];
    }
  }
  rg->tail = next;
  /* The descriptor must be in memory before the doorbell lets the block fetch it. */
  IDN_WMB();
  wr32(dev, IDN_RING_OFF(ring, DOORBELL), rg->tail);
  return 0;
}

int idn_poll(struct idn_dev *dev, struct idn_cpl *out)
{
  volatile struct idn_cpl *c = &dev->cpl[dev->cpl_head];
  uint32_t dw0 = c->dw0;
  if (((dw0 >> IDN_CPL_PHASE_BIT) & 1u) != dev->cpl_phase) {
    return 0;
  }
  /* The rest of the entry is read only after its phase bit was seen valid. */
  IDN_RMB();
  out->dw0 = dw0;
  out->dw1 = c->dw1;
  out->dw2 = c->dw2;
  out->dw3 = c->dw3;
  dev->cpl_head = (uint16_t)((dev->cpl_head + 1u) & ((1u << dev->cpl_log2_entries) - 1u));
  if (dev->cpl_head == 0) {
    dev->cpl_phase ^= 1u;
  }
  wr32(dev, IDN_OFF(CPL_HEAD), dev->cpl_head);
  return 1;
}

uint32_t idn_dies_offline(struct idn_dev *dev)
{
  return rd32(dev, IDN_OFF(DIE_OFFLINE));
}

int idn_die_online(struct idn_dev *dev, unsigned die, unsigned polls)
{
  uint32_t info = rd32(dev, IDN_OFF(CFG_INFO));
  unsigned chans = (info & IDN_REGS__CFG_INFO__CHANNELS_bm) >> IDN_REGS__CFG_INFO__CHANNELS_bp;
  unsigned dies = (info & IDN_REGS__CFG_INFO__DIES_bm) >> IDN_REGS__CFG_INFO__DIES_bp;
  if (die >= chans * dies || die >= 32u) {
    return -IDN_ERR_ARG;
  }
  uint32_t bit = 1u << die;
  if ((idn_dies_offline(dev) & bit) == 0u) {
    return 0;
  }
  wr32(dev, IDN_OFF(DIE_ONLINE), bit);
  for (unsigned n = 0; n < polls; n++) {
    if ((idn_dies_offline(dev) & bit) == 0u) {
      return 0;
    }
  }
  return -IDN_ERR_OFFLINE;
}
