/*
 * idn_drv_prog.c: the firmware program of the top-level test "driver": the C driver
 * (sw/idn_driver.c) brings the block up (idn_init: rings, completion ring, interrupts,
 * enable), then this program erases a block on the first and the last die, programs four
 * pages of it with seeded data, reads them back and compares the data, in two rounds on
 * two blocks, posting through every submission ring with idn_submit and reaping by phase
 * bit with idn_poll. The completion ring is smaller than the number of commands, so the
 * phase bit flips. Each completion is checked: status SUCCESS, a tag in flight, the
 * descriptor's ring and index. The board's timing registers are set by the bench before
 * the program starts (platform code, not the driver's). Builds as C99.
 * Errors are printed as "ERROR: drv: ..." lines; the return value is their count.
 */
#include <stdio.h>
#include <string.h>

#include "idn_drv_plat.h"
#include "idn_driver.h"

#define PROG_RING_LOG2   4u   /* 16 descriptors per ring */
#define PROG_CPL_LOG2    4u   /* 16 completions: fewer than the program's commands */
#define PROG_PAGES       4u   /* pages programmed and read per block */
#define PROG_ROUNDS      2u
#define PROG_BLOCK0      2u   /* first block (plane 0); the second round takes BLOCK0 + 2 */
#define PROG_SEG_BYTES   4096u
#define PROG_POLL_WAIT   32u  /* host cycles between empty polls */
#define PROG_POLL_MAX    200000u
#define PROG_MAX_TAGS    256u
#define PROG_MAX_SEGS    IDN_SG_SEGMENTS

struct prog_cmd {
  int      busy;
  unsigned ring;
  unsigned index;
  unsigned op;
  uint64_t buf;     /* bus address of its data */
  unsigned bytes;
  unsigned page;    /* for a read: which page's data it must return */
};

struct prog {
  const struct idn_drv_geom *g;
  volatile uint8_t          *mem;
  uint64_t                   phys;
  uint32_t                   bytes;
  struct idn_dev             dev;
  struct prog_cmd            cmd[PROG_MAX_TAGS];
  unsigned                   in_flight;
  unsigned                   completed;
  unsigned                   next_ring;
  uint32_t                   rng;
  int                        errors;
};

static void fail(struct prog *p, const char *what, unsigned a, unsigned b)
{
  printf("ERROR: drv: %s (%u, %u)\n", what, a, b);
  p->errors++;
}

static uint32_t rng_next(struct prog *p)
{
  p->rng ^= p->rng << 13;
  p->rng ^= p->rng >> 17;
  p->rng ^= p->rng << 5;
  return p->rng;
}

static volatile uint8_t *at(struct prog *p, uint64_t bus)
{
  return p->mem + (bus - p->phys);
}

/* Expected byte i of page `page` of block `block` of die `die`, round independent. */
static uint8_t pattern(const struct prog *p, unsigned die, unsigned block, unsigned page,
                       uint32_t i)
{
  uint32_t x = p->g->seed * 2654435761u ^ (die << 24) ^ (block << 16) ^ (page << 8) ^ i;
  x ^= x >> 15;
  x *= 2246822519u;
  x ^= x >> 13;
  return (uint8_t)x;
}

/* Reap one completion if there is one; returns 1 if one was taken. */
static int reap_one(struct prog *p)
{
  struct idn_cpl c;
  if (idn_poll(&p->dev, &c) == 0) {
    return 0;
  }
  unsigned tag    = c.dw0 & 0xFFu;
  unsigned status = (c.dw0 >> 8) & 0xFFu;
  unsigned ring   = (c.dw0 >> 16) & 0x3u;
  unsigned index  = c.dw3 & 0xFFFFu;
  p->completed++;
  if (tag >= p->g->tags || !p->cmd[tag].busy) {
    fail(p, "completion for a tag not in flight (tag, status)", tag, status);
    return 1;
  }
  struct prog_cmd *k = &p->cmd[tag];
  if (status != IDN_ST_SUCCESS) {
    fail(p, "completion status is not SUCCESS (tag, status)", tag, status);
  }
  if (ring != k->ring || index != k->index) {
    fail(p, "completion ring or index differs from the descriptor's (tag, ring*65536+index)",
         tag, ring * 65536u + index);
  }
  k->busy = 0;
  p->in_flight--;
  return 1;
}

/* Poll until fewer than `limit` commands are in flight; bounded. */
static void drain_to(struct prog *p, unsigned limit)
{
  unsigned polls = 0;
  while (p->in_flight > limit) {
    if (reap_one(p)) {
      polls = 0;
      continue;
    }
    if (++polls > PROG_POLL_MAX) {
      fail(p, "no completion within the poll bound (in flight, completed)", p->in_flight,
           p->completed);
      p->in_flight = 0; /* give up: the bench's checks report what is left */
      return;
    }
    idn_plat_wait(PROG_POLL_WAIT);
  }
}

static unsigned alloc_tag(struct prog *p)
{
  unsigned slots = p->g->tags < PROG_MAX_TAGS ? p->g->tags : PROG_MAX_TAGS;
  for (;;) {
    for (unsigned t = 0; t < slots; t++) {
      if (!p->cmd[t].busy) {
        return t;
      }
    }
    drain_to(p, p->in_flight - 1u);
  }
}

/* Fill the descriptor, submit it on the next ring (retrying while the ring is full). */
static void post(struct prog *p, unsigned op, unsigned die, unsigned block, unsigned page,
                 uint64_t buf, unsigned bytes, unsigned read_page)
{
  struct idn_desc d;
  unsigned        tag = alloc_tag(p);
  unsigned        ring = p->next_ring;
  memset(&d, 0, sizeof(d));
  d.dw0 = op | ((p->g->t & 0x7Fu) << 5) | (tag << 16) | (die << 24);
  d.dw1 = (block & 0xFFFFu) | (page << 16);
  d.dw2 = (1u << p->g->page_sectors) - 1u; /* every sector (an erase too, as validation asks) */
  if (op != IDN_DESC_OP_ERASE) {
    unsigned segs = 0;
    for (unsigned off = 0; off < bytes; off += PROG_SEG_BYTES, segs++) {
      unsigned len = (bytes - off) < PROG_SEG_BYTES ? (bytes - off) : PROG_SEG_BYTES;
      if (segs >= PROG_MAX_SEGS || idn_desc_set_segment(&d, segs, buf + off, len) != 0) {
        fail(p, "scatter segment refused by the driver (segment, length)", segs, len);
      }
    }
    d.dw2 |= segs << IDN_DESC_DW2_SEG_COUNT_LSB;
  }
  p->next_ring = (p->next_ring + 1u) % IDN_NUM_RINGS;
  unsigned tries = 0;
  for (;;) {
    unsigned index = p->dev.ring[ring].tail;
    int      rc = idn_submit(&p->dev, ring, &d);
    if (rc == 0) {
      struct prog_cmd *k = &p->cmd[tag];
      k->busy  = 1;
      k->ring  = ring;
      k->index = index;
      k->op    = op;
      k->buf   = buf;
      k->bytes = bytes;
      k->page  = read_page;
      p->in_flight++;
      return;
    }
    if (rc != -IDN_ERR_FULL || ++tries > PROG_POLL_MAX) {
      fail(p, "idn_submit failed (ring, code)", ring, (unsigned)(-rc));
      return;
    }
    if (!reap_one(p)) {
      idn_plat_wait(PROG_POLL_WAIT);
    }
  }
}

static void check_read(struct prog *p, unsigned die, unsigned block, unsigned page,
                       uint64_t buf, unsigned bytes)
{
  volatile uint8_t *b = at(p, buf);
  unsigned          bad = 0;
  for (uint32_t i = 0; i < bytes; i++) {
    if (b[i] != pattern(p, die, block, page, i)) {
      if (bad++ == 0) {
        fail(p, "read data differs from the programmed data (die*65536+page, byte)",
             die * 65536u + page, i);
      }
    }
  }
}

int idn_drv_prog(const struct idn_drv_geom *g, volatile uint8_t *mem, uint64_t mem_phys,
                 uint32_t mem_bytes)
{
  static struct prog p;
  memset(&p, 0, sizeof(p));
  p.g     = g;
  p.mem   = mem;
  p.phys  = mem_phys;
  p.bytes = mem_bytes;
  p.rng   = g->seed | 1u;

  /* Memory: four rings, the completion ring, then 4 KiB aligned page buffers. */
  const unsigned page_bytes = g->page_sectors * g->sector_bytes;
  const unsigned page_span = (page_bytes + PROG_SEG_BYTES - 1u) / PROG_SEG_BYTES * PROG_SEG_BYTES;
  uint64_t       next = mem_phys;
  for (unsigned r = 0; r < IDN_NUM_RINGS; r++) {
    p.dev.ring[r].desc = (volatile struct idn_desc *)at(&p, next);
    p.dev.ring[r].phys = next;
    p.dev.ring[r].log2_entries = PROG_RING_LOG2;
    p.dev.ring[r].weight = (uint8_t)(1u + (rng_next(&p) % 3u));
    next += (uint64_t)sizeof(struct idn_desc) << PROG_RING_LOG2;
  }
  p.dev.cpl = (volatile struct idn_cpl *)at(&p, next);
  p.dev.cpl_phys = next;
  p.dev.cpl_log2_entries = PROG_CPL_LOG2;
  next += (uint64_t)sizeof(struct idn_cpl) << PROG_CPL_LOG2;
  next = (next + PROG_SEG_BYTES - 1u) / PROG_SEG_BYTES * PROG_SEG_BYTES;
  const unsigned dies[2] = {0u, g->num_dies - 1u};
  uint64_t       buf[2][2][PROG_PAGES]; /* [die][program, read][page] */
  for (unsigned d = 0; d < 2u; d++) {
    for (unsigned k = 0; k < 2u; k++) {
      for (unsigned pg = 0; pg < PROG_PAGES; pg++) {
        buf[d][k][pg] = next;
        next += page_span;
      }
    }
  }
  if (next - mem_phys > mem_bytes) {
    fail(&p, "program memory too small (needed, given)", (unsigned)(next - mem_phys),
         mem_bytes);
    return p.errors;
  }

  int rc = idn_init(&p.dev);
  if (rc != 0) {
    fail(&p, "idn_init failed (code, 0)", (unsigned)(-rc), 0u);
    return p.errors;
  }
  if (idn_dies_offline(&p.dev) != 0u) {
    fail(&p, "dies offline after bring-up (mask, 0)", idn_dies_offline(&p.dev), 0u);
  }

  for (unsigned round = 0; round < PROG_ROUNDS; round++) {
    const unsigned block = PROG_BLOCK0 + 2u * round;
    for (unsigned d = 0; d < 2u; d++) {
      post(&p, IDN_DESC_OP_ERASE, dies[d], block, 0u, 0u, 0u, 0u);
      for (unsigned pg = 0; pg < PROG_PAGES; pg++) {
        volatile uint8_t *b = at(&p, buf[d][0][pg]);
        for (uint32_t i = 0; i < page_bytes; i++) {
          b[i] = pattern(&p, dies[d], block, pg, i);
        }
        post(&p, IDN_DESC_OP_PROGRAM, dies[d], block, pg, buf[d][0][pg], page_bytes, pg);
      }
    }
    drain_to(&p, 0u);
    for (unsigned d = 0; d < 2u; d++) {
      for (unsigned pg = 0; pg < PROG_PAGES; pg++) {
        volatile uint8_t *b = at(&p, buf[d][1][pg]);
        for (uint32_t i = 0; i < page_bytes; i++) {
          b[i] = 0u;
        }
        post(&p, IDN_DESC_OP_READ, dies[d], block, pg, buf[d][1][pg], page_bytes, pg);
      }
    }
    drain_to(&p, 0u);
    for (unsigned d = 0; d < 2u; d++) {
      for (unsigned pg = 0; pg < PROG_PAGES; pg++) {
        check_read(&p, dies[d], block, pg, buf[d][1][pg], page_bytes);
      }
    }
  }
  const unsigned expected = PROG_ROUNDS * 2u * (1u + 2u * PROG_PAGES);
  if (p.completed != expected) {
    fail(&p, "completions reaped differ from commands posted (reaped, posted)", p.completed,
         expected);
  }
  printf("INFO: drv: %u commands posted and reaped by the C driver, %d errors\n", p.completed,
         p.errors);
  return p.errors;
}
