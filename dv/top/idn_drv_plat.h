/*
 * idn_drv_plat.h: the bench platform of the C driver (sw/idn_driver.c) in the top-level
 * test "driver". Register accesses go to the bench's APB agent through idn_drv_dpi.cpp,
 * which runs the C program in lock step with the simulation; the ring and data memory is
 * an array of idn_drv_dpi.cpp that the bench's AXI memory model serves. The driver is
 * compiled unchanged with this header included first (gcc -include).
 */
#ifndef IDN_DRV_PLAT_H
#define IDN_DRV_PLAT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* The configuration's geometry, from the bench. */
struct idn_drv_geom {
  uint32_t seed;
  uint32_t num_dies;
  uint32_t page_sectors;
  uint32_t sector_bytes;
  uint32_t blocks;
  uint32_t t;
  uint32_t tags;
};

void     idn_plat_wr32(uint32_t off, uint32_t v);
uint32_t idn_plat_rd32(uint32_t off);
void     idn_plat_wait(uint32_t host_cycles);

/* The firmware program (idn_drv_prog.c): returns its error count. */
int idn_drv_prog(const struct idn_drv_geom *g, volatile uint8_t *mem, uint64_t mem_phys,
                 uint32_t mem_bytes);

#ifdef __cplusplus
}
#endif

#define IDN_REG_WR32(dev, off, v) ((void)(dev), idn_plat_wr32((off), (v)))
#define IDN_REG_RD32(dev, off)    ((void)(dev), idn_plat_rd32(off))

#endif /* IDN_DRV_PLAT_H */
