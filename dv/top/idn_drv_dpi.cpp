// idn_drv_dpi.cpp: DPI-C bridge between the top-level bench and the C firmware program of
// the driver test (idn_drv_prog.c on sw/idn_driver.c). Verilator runs DPI-exported tasks
// without timing controls only, so the C program runs on a thread of its own and the two
// sides pass one turn between them: the simulation runs while the program waits for the
// answer to a request (a register access or a wait), and the program runs only inside
// idn_drv_next, while the simulation waits. Nothing runs concurrently, so a run is
// deterministic. The program's memory is one array here, at a host bus address the bench
// chooses; the bench's host memory serves the block's DMA from it (idn_drv_mem_rd8/wr8,
// called on the simulation's side of the turn only).
#include <condition_variable>
#include <cstdint>
#include <cstdio>
#include <mutex>
#include <thread>
#include <vector>

#include "idn_drv_plat.h"

namespace {

enum Request : unsigned { REQ_WRITE = 1, REQ_READ = 2, REQ_WAIT = 3, REQ_END = 4 };
enum class Turn { Sim, Program };

// Shared state, allocated once and never freed: a simulation that ends (for instance by
// its watchdog) while the program waits for its turn leaves the thread blocked, and no
// destructor of these objects must run under it.
struct Bridge {
  std::mutex              mu;
  std::condition_variable cv;
  Turn                    turn = Turn::Sim;
  unsigned                req = 0;
  uint32_t                req_addr = 0;
  uint32_t                req_data = 0;
  uint32_t                rsp = 0;
  bool                    running = false;
  idn_drv_geom            geom{};
  std::vector<uint8_t>    mem;
  uint64_t                base = 0;
};

Bridge &bridge()
{
  static Bridge *b = new Bridge;
  return *b;
}

// Program side: post a request, give the turn to the simulation and wait for the answer.
uint32_t call(unsigned req, uint32_t addr, uint32_t data)
{
  Bridge                      &b = bridge();
  std::unique_lock<std::mutex> lock(b.mu);
  b.req      = req;
  b.req_addr = addr;
  b.req_data = data;
  b.turn     = Turn::Sim;
  b.cv.notify_all();
  b.cv.wait(lock, [&b] { return b.turn == Turn::Program; });
  return b.rsp;
}

void program_main()
{
  Bridge &b = bridge();
  {
    std::unique_lock<std::mutex> lock(b.mu);
    b.cv.wait(lock, [&b] { return b.turn == Turn::Program; });
  }
  int errors = idn_drv_prog(&b.geom, b.mem.data(), b.base, static_cast<uint32_t>(b.mem.size()));
  std::fflush(stdout);
  std::unique_lock<std::mutex> lock(b.mu);
  b.req      = REQ_END;
  b.req_addr = 0;
  b.req_data = static_cast<uint32_t>(errors);
  b.running  = false;
  b.turn     = Turn::Sim;
  b.cv.notify_all();
}

}  // namespace

extern "C" {

void idn_plat_wr32(uint32_t off, uint32_t v) { call(REQ_WRITE, off, v); }

uint32_t idn_plat_rd32(uint32_t off) { return call(REQ_READ, off, 0); }

void idn_plat_wait(uint32_t host_cycles) { call(REQ_WAIT, 0, host_cycles); }

void idn_drv_start(unsigned seed, unsigned long long base, unsigned bytes, unsigned num_dies,
                   unsigned page_sectors, unsigned sector_bytes, unsigned blocks, unsigned t,
                   unsigned tags)
{
  Bridge &b = bridge();
  if (b.running) {
    std::printf("ERROR: drv: idn_drv_start called while the program runs\n");
    return;
  }
  b.geom = idn_drv_geom{seed, num_dies, page_sectors, sector_bytes, blocks, t, tags};
  b.mem.assign(bytes, 0);
  b.base    = base;
  b.turn    = Turn::Sim;
  b.running = true;
  std::thread(program_main).detach();
}

unsigned idn_drv_next(unsigned rdata, unsigned *addr, unsigned *data)
{
  Bridge                      &b = bridge();
  std::unique_lock<std::mutex> lock(b.mu);
  if (!b.running && b.req == REQ_END) {
    *addr = 0;
    *data = b.req_data;
    return REQ_END;
  }
  b.rsp  = rdata;
  b.turn = Turn::Program;
  b.cv.notify_all();
  b.cv.wait(lock, [&b] { return b.turn == Turn::Sim; });
  *addr = b.req_addr;
  *data = b.req_data;
  return b.req;
}

unsigned char idn_drv_mem_rd8(unsigned long long addr)
{
  Bridge &b = bridge();
  return (addr >= b.base && addr - b.base < b.mem.size()) ? b.mem[addr - b.base] : 0;
}

void idn_drv_mem_wr8(unsigned long long addr, unsigned char value)
{
  Bridge &b = bridge();
  if (addr >= b.base && addr - b.base < b.mem.size()) b.mem[addr - b.base] = value;
}

}  // extern "C"
