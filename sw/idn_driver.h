/*
 * idn_driver.h: a small polled driver for Idaho-NFC: ring set-up, descriptor submission,
 * completion reaping by phase bit. The platform supplies the register window, the ring
 * memory and its bus addresses, and may override the barriers below.
 */
#ifndef IDN_DRIVER_H
#define IDN_DRIVER_H

#include <stddef.h>
#include <stdint.h>

#include "idn_desc.h"
#include "idn_regs.h"

/*
 * Ordering between ring memory and the register window. IDN_WMB: the descriptor stores
 * before the doorbell write (a device register store) that publishes them. IDN_RMB: the
 * phase-bit load of a completion before the loads of the rest of it (all in DMA-coherent
 * memory). A C11 fence orders normal memory only, not a store to a device register, so the
 * defaults are the architectures' own barriers for these two cases:
 *   Arm A64  WMB: DSB ST (stores complete before the device store); RMB: DMB OSHLD
 *   RISC-V   WMB: FENCE W,O (memory stores before device output); RMB: FENCE R,R
 *   x86-64   WMB: SFENCE; RMB: a compiler barrier (x86 keeps loads in program order)
 * A platform whose ring memory is not coherent with the block's DMA, or another
 * architecture, defines both (with its cache maintenance) before including this header;
 * an architecture without a default and without a definition does not build.
 */
#if !defined(IDN_WMB) || !defined(IDN_RMB)
#if defined(__aarch64__)
#define IDN_WMB_DEFAULT() __asm__ __volatile__("dsb st" ::: "memory")
#define IDN_RMB_DEFAULT() __asm__ __volatile__("dmb oshld" ::: "memory")
#elif defined(__riscv)
#define IDN_WMB_DEFAULT() __asm__ __volatile__("fence w,o" ::: "memory")
#define IDN_RMB_DEFAULT() __asm__ __volatile__("fence r,r" ::: "memory")
#elif defined(__x86_64__) || defined(__i386__)
#define IDN_WMB_DEFAULT() __asm__ __volatile__("sfence" ::: "memory")
#define IDN_RMB_DEFAULT() __asm__ __volatile__("" ::: "memory")
#else
#error "idn_driver.h: define IDN_WMB and IDN_RMB for this architecture"
#endif
#endif
#ifndef IDN_WMB
#define IDN_WMB() IDN_WMB_DEFAULT()
#endif
#ifndef IDN_RMB
#define IDN_RMB() IDN_RMB_DEFAULT()
#endif

/*
 * Register access: whole 32-bit words at byte offset `off` of the register window. The
 * defaults are volatile accesses through dev->regs; a platform that reaches the registers
 * another way (a bus bridge, a simulator) defines both before including this header.
 */
#ifndef IDN_REG_WR32
#define IDN_REG_WR32(dev, off, v) ((dev)->regs[(off) / 4u] = (v))
#endif
#ifndef IDN_REG_RD32
#define IDN_REG_RD32(dev, off) ((dev)->regs[(off) / 4u])
#endif

/* Error codes (negative returns). */
#define IDN_ERR_ID      1 /* the ID register does not read IDN_REGS__ID__VALUE_reset */
#define IDN_ERR_ARG     2 /* an argument outside its range (ring, size, alignment, length) */
#define IDN_ERR_FULL    3 /* the submission ring is full */
#define IDN_ERR_OFFLINE 4 /* the die is still offline after the polls allowed */

struct idn_ring {
  volatile struct idn_desc *desc; /* ring memory, 64-byte aligned, shared with the block */
  uint64_t                  phys; /* its bus address */
  uint16_t                  log2_entries;
  uint8_t                   weight; /* descriptors fetched per turn (0 counts as 1) */
  uint16_t                  tail;
};

struct idn_dev {
  volatile uint32_t       *regs; /* APB window, laid out as idn_regs_t */
  struct idn_ring          ring[IDN_NUM_RINGS];
  volatile struct idn_cpl *cpl;  /* completion ring, 64-byte aligned, written by the block */
  uint64_t                 cpl_phys;
  uint16_t                 cpl_log2_entries;
  uint16_t                 cpl_head;
  uint8_t                  cpl_phase; /* phase expected of the next valid entry */
};

int idn_init(struct idn_dev *dev);
int idn_submit(struct idn_dev *dev, unsigned ring, const struct idn_desc *d);
int idn_poll(struct idn_dev *dev, struct idn_cpl *out);
int idn_desc_set_segment(struct idn_desc *d, unsigned i, uint64_t addr, uint32_t bytes);
/*
 * Dies taken offline (their recovery reset did not become ready): DIE_OFFLINE, bit d for
 * global die d (channel * dies per channel + die). idn_die_online asks the block to reset
 * offline die `die` (FFh, tRST, a ready poll bounded by TIMEOUT_MISC) and reads
 * DIE_OFFLINE up to `polls` times: 0 once the die is back in service, -IDN_ERR_OFFLINE if
 * it is still offline (the reset failed, or `polls` reads took less than tRST plus
 * TIMEOUT_MISC), -IDN_ERR_ARG for a die the block does not have. ERR_CAUSE.DIE_OFFLINE is
 * the caller's to clear.
 */
uint32_t idn_dies_offline(struct idn_dev *dev);
int idn_die_online(struct idn_dev *dev, unsigned die, unsigned polls);

#endif /* IDN_DRIVER_H */
