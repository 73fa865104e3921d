// idn_test_order_chain_collide: block-order chains of many blocks built while other chains
// change. Every die of a round gets two fresh blocks; each block gets the chain "program
// page 0, read page 0, program page 1, read page 1, read page 2 (erased), erase, read page
// 3", every operation kind on a row of its own (the scoreboard counts each command's array
// operations on its row between posting and completion), posted step by step across all
// blocks (step s of every block before step s + 1 of any), one doorbell per step, so that
// the front end accepts a command behind the pending youngest command of its block in the
// same cycles in which a command of another block leaves its chain (a program or erase at
// its link, a read at its release) or a read of the same block is linked. The predecessor
// a new command is queued behind must be the youngest pending command of its own block in
// every such cycle; a wrong one either never releases it (the wait for idle times out) or
// releases it out of acceptance order. The reference model predicts every command in
// acceptance order: the scoreboard checks each read's data and status, and the die model's
// log of array operations on each block must equal the model's acceptance order. Three
// rounds with growing AXI latency (the programs' data fetch slows, so links and releases
// spread over more of the acceptances). Sized by configuration: a round uses CH_DIES dies
// of every channel, so one step's pages on a channel stay within CH_STEP_SECTORS sectors:
// every die in boot (2 x 2 dies, 4-sector pages: 8 blocks a round), one die per channel in
// datacenter (8 x 1 dies, 16-sector pages: 16 blocks a round; the position in the channel
// moves by one each round); each die of a round gets the same chains in both.
class idn_test_order_chain_collide extends idn_test_base;
  typedef struct {
    int unsigned die;
    int unsigned block;
  } blk_t;

  localparam int unsigned STEPS = 7;
  // Blocks per die and round, and the sectors of one step's pages a channel may carry.
  localparam int unsigned DIE_BLOCKS = 2;
  localparam int unsigned CH_STEP_SECTORS = 16;
  localparam int unsigned CH_DIES_FIT = CH_STEP_SECTORS / (DIE_BLOCKS * PAGE_SECTORS);
  localparam int unsigned CH_DIES = (CH_DIES_FIT == 0) ? 1 :
      (CH_DIES_FIT > DIES_PER_CH) ? DIES_PER_CH : CH_DIES_FIT;

  blk_t used[$];

  function new(idn_env env_i);
    super.new(env_i, "order_chain_collide");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_order_chain_collide t;
    t = new(env_i);
    return t;
  endfunction

  local function idn_cmd step_cmd(int unsigned s, int unsigned d, int unsigned b);
    case (s)
      0: return env.new_program(d, b, 0, T_MIN);
      1: return env.new_read(d, b, 0, full_mask(), T_MIN);
      2: return env.new_program(d, b, 1, T_MIN);
      3: return env.new_read(d, b, 1, full_mask(), T_MIN);
      4: return env.new_read(d, b, 2, full_mask(), T_MIN);
      5: return env.new_erase(d, b);
      default: return env.new_read(d, b, 3, full_mask(), T_MIN);
    endcase
  endfunction

  local task round(int unsigned r);
    blk_t blks[$];
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      // Die positions r .. r + CH_DIES - 1 (modulo the channel's dies) of every channel.
      if ((d % DIES_PER_CH + DIES_PER_CH - r % DIES_PER_CH) % DIES_PER_CH >= CH_DIES) continue;
      for (int unsigned k = 0; k < DIE_BLOCKS; k++) begin
        blk_t x;
        x.die   = d;
        x.block = 300 + 8 * r + 2 * k;
        blks.push_back(x);
        used.push_back(x);
      end
    end
    for (int unsigned s = 0; s < STEPS; s++) begin
      foreach (blks[i]) env.fw.post(step_cmd(s, blks[i].die, blks[i].block), r % 2, 0);
      env.fw.ring_doorbell(r % 2);
    end
    env.fw.wait_idle(800000, $sformatf("after round %0d", r));
  endtask

  local function void check_order();
    int unsigned n;
    n = 0;
    foreach (used[i]) begin
      string want;
      string got;
      longint unsigned k;
      k = idn_ref_model::block_key(used[i].die, used[i].block);
      want = env.model.exp_block_ops.exists(k) ? env.model.exp_block_ops[k] : "";
      got = env.dies[used[i].die].block_ops(used[i].block);
      if (want.len() == 0)
        idn_dv_log::error("order_chain_collide: the model predicted nothing for a block");
      if (got != want)
        idn_dv_log::error($sformatf(
                          "order_chain_collide: die %0d block %0d ran \"%s\", model order \"%s\"",
                          used[i].die,
                          used[i].block,
                          got,
                          want
                          ));
      else n++;
    end
    idn_dv_log::info($sformatf(
                     "order_chain_collide: %0d of %0d blocks in acceptance order", n, used.size()));
  endfunction

  virtual task body();
    env.sb.check_op_count = 1;
    for (int unsigned r = 0; r < 3; r++) begin
      env.axi.lat_min = 4 + 100 * r;
      env.axi.lat_max = 60 + 200 * r;
      round(r);
    end
    env.axi.lat_min = 4;
    env.axi.lat_max = 60;
    check_order();
    if (env.sb.n_op_count_checked == 0)
      idn_dv_log::error("order_chain_collide: no command's array operations were counted");
    foreach (env.dies[i])
      if (env.dies[i].n_prog_not_erased != 0)
        idn_dv_log::error($sformatf(
                          "order_chain_collide: die %0d programmed %0d pages not erased",
                          i,
                          env.dies[i].n_prog_not_erased
                          ));
  endtask
endclass
