// idn_test_block_walk: one block of one die end to end, as a first run shows it: an erase,
// a program of every page of the block in page order, then a read of every page, each
// command waited for before the next is posted (a page program must follow the one before
// it in its block). Data and statuses are checked by the scoreboard against the reference
// model; make run-boot runs it with +IDN_VERBOSE=1, which prints every command, NAND array
// operation and completion.
class idn_test_block_walk extends idn_test_base;
  localparam int unsigned DIE = 0;
  localparam int unsigned BLOCK = 3;
  localparam int unsigned CMD_CYCLES = 400000;

  // The factory's constructor of this test.
  static function idn_test_base make(idn_env env_i);
    idn_test_block_walk t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "block_walk");
  endfunction

  virtual task body();
    idn_cmd c;
    c = env.new_erase(DIE, BLOCK);
    env.fw.post(c, 0);
    env.fw.wait_cmd(c, CMD_CYCLES);
    for (int unsigned pg = 0; pg < CFG.pages_per_block; pg++) begin
      c = env.new_program(DIE, BLOCK, pg, T_MIN);
      env.fw.post(c, 0);
      env.fw.wait_cmd(c, CMD_CYCLES);
    end
    for (int unsigned pg = 0; pg < CFG.pages_per_block; pg++) begin
      c = env.new_read(DIE, BLOCK, pg, full_mask(), T_MIN);
      env.fw.post(c, 0);
      env.fw.wait_cmd(c, CMD_CYCLES);
    end
    idn_dv_log::info($sformatf(
                     "block_walk: die %0d block %0d, %0d pages programmed and read",
                     DIE,
                     BLOCK,
                     CFG.pages_per_block
                     ));
  endtask
endclass
