// idn_drv_dpi: the DPI-C functions of the C driver's bench platform (idn_drv_dpi.cpp). The
// driver test (idn_test_driver) starts the C firmware program (idn_drv_prog.c, built on
// sw/idn_driver.c) and serves its requests in lock step: the C program runs only inside
// idn_drv_next, so a run is as deterministic as the rest of the bench. The C program's
// memory (rings, completion ring, data buffers) is the host memory of [base, base + bytes):
// idn_host_mem reads and writes it through idn_drv_mem_rd8 and idn_drv_mem_wr8.

// Request codes of idn_drv_next.
localparam int unsigned DRV_REQ_WRITE = 1;  // APB write: addr, data
localparam int unsigned DRV_REQ_READ = 2;  // APB read: addr; the next call returns the data
localparam int unsigned DRV_REQ_WAIT = 3;  // let data host clock cycles pass
localparam int unsigned DRV_REQ_END = 4;  // the program ended; data: its error count

// Starts the C program on a thread of its own (it waits for the first idn_drv_next). The
// geometry is the configuration's; seed seeds the program's data.
import "DPI-C" function void idn_drv_start(
  input int unsigned seed,
  input longint unsigned base,
  input int unsigned bytes,
  input int unsigned num_dies,
  input int unsigned page_sectors,
  input int unsigned sector_bytes,
  input int unsigned blocks,
  input int unsigned t,
  input int unsigned tags
);
// Hands rdata (the answer to the previous request, if it was a read) to the C program, lets
// it run to its next request and returns that request's code, address and data.
import "DPI-C" function int unsigned idn_drv_next(
  input  int unsigned rdata,
  output int unsigned addr,
  output int unsigned data
);
import "DPI-C" function byte unsigned idn_drv_mem_rd8(input longint unsigned addr);
import "DPI-C" function void idn_drv_mem_wr8(
  input longint unsigned addr,
  input byte unsigned value
);
