// idn_test_driver: the C driver (sw/idn_driver.c) against the RTL. The bench sets the
// board's registers (fw.board_init: flash timings and time-outs, with the block disabled),
// then runs the firmware program dv/top/idn_drv_prog.c, compiled in C99 with the driver,
// on the DPI-C platform of idn_drv_dpi.cpp: the driver's own functions bring the block up
// (idn_init), post descriptors on the four rings and ring the doorbells (idn_submit), and
// reap completions by phase bit (idn_poll), with every register access served here by the
// APB agent and the C program's memory served to the block's DMA by the host memory. The
// C program checks statuses, rings, indices and the data read back against the data it
// programmed, and returns its error count; this test fails on a count other than zero, on
// a program that never ends (the bench's watchdog), and on the end-of-test checks (no tag
// busy, every frame free).
class idn_test_driver extends idn_test_base;
  localparam longint unsigned DRV_MEM_BASE = 64'h0000_6000_0000;
  localparam int unsigned DRV_MEM_BYTES = 1 << 20;

  // The factory's constructor of this test.
  static function idn_test_base make(idn_env env_i);
    idn_test_driver t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "driver");
  endfunction

  virtual task run();
    int unsigned req;
    int unsigned addr;
    int unsigned data;
    int unsigned rdata;
    int unsigned n_req;
    setup();
    env.mem.ext_on = 1;
    env.mem.ext_lo = DRV_MEM_BASE;
    env.mem.ext_hi = DRV_MEM_BASE + DRV_MEM_BYTES;
    // The block writes completions and read data into the C program's memory.
    env.axi.allow_writes(DRV_MEM_BASE, DRV_MEM_BYTES);
    env.start();
    env.reset_block();
    env.fw.board_init();
    idn_drv_start($urandom, DRV_MEM_BASE, DRV_MEM_BYTES, NUM_DIES, PAGE_SECTORS, SECTOR_BYTES,
                  1 << BLOCK_BITS, (T_MAX >= 40) ? 40 : T_MAX, NUM_TAGS);
    rdata = 0;
    n_req = 0;
    forever begin
      logic [31:0] rd;
      req = idn_drv_next(rdata, addr, data);
      n_req++;
      rdata = 0;
      if (req == DRV_REQ_END) break;
      case (req)
        DRV_REQ_WRITE: env.fw.apb.write(12'(addr), data);
        DRV_REQ_READ: begin
          env.fw.apb.read(12'(addr), rd);
          rdata = rd;
        end
        DRV_REQ_WAIT:  repeat (data) @(negedge env.fw.apb.vif.clk);
        default: begin
          idn_dv_log::error($sformatf("driver: unknown request %0d from the C program", req));
          break;
        end
      endcase
    end
    if (req == DRV_REQ_END && data != 0)
      idn_dv_log::error($sformatf("driver: the C program reported %0d errors", data));
    idn_dv_log::info($sformatf("driver: C program ended after %0d requests", n_req));
    env.check_resources();
  endtask
endclass
