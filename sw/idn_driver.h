/*
 * idn_driver.h: a small polled driver for Idaho-NFC: ring set-up, descriptor submission,
 * completion reaping by phase bit. The platform supplies register access and
 * host-physical addresses of the rings.
 */
#ifndef IDN_DRIVER_H
#define IDN_DRIVER_H

#include <stddef.h>
#include <stdint.h>

#include "idn_regs.h"

struct idn_ring {
  struct idn_desc *desc;   /* ring memory, 64-byte aligned */
  uint64_t         phys;   /* its bus address */
  uint16_t         log2_entries;
  uint16_t         tail;
};

struct idn_dev {
  volatile uint32_t *regs;          /* APB window */
  struct idn_ring    ring[4];
  struct idn_cpl    *cpl;           /* completion ring, 64-byte aligned */
  uint64_t           cpl_phys;
  uint16_t           cpl_log2_entries;
  uint16_t           cpl_head;
  uint8_t            cpl_phase;     /* phase expected of the next valid entry */
};

int  idn_init(struct idn_dev *dev);
int  idn_submit(struct idn_dev *dev, unsigned ring, const struct idn_desc *d);
int  idn_poll(struct idn_dev *dev, struct idn_cpl *out);
void idn_desc_set_segment(struct idn_desc *d, unsigned i, uint64_t addr, uint32_t bytes);

#endif /* IDN_DRIVER_H */
