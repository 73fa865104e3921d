// idn_test_order_same_block: block order from acceptance. In one doorbell per round, on
// fresh blocks of dies spread over the channels: (a) a program then a read of the same
// page, (b) a program then an erase of the same block, (c) a read of an erased page then a
// program of it. The reference model predicts each command in acceptance order, so the
// later command must see the earlier one's effect: (a) the read returns the programmed
// data, (b) the page reads back ERASED afterwards, (c) the read completes ERASED and the
// page then reads back as programmed. The die model's log of array operations on each
// block must equal the model's acceptance order ("P0 R0", "P0 E", "R0 P0"); the die also
// flags a program of a page that is not erased, and every command's array operations are
// counted against the model (check_op_count). Two rounds, the second with the program's
// host data slowed by AXI latency.
class idn_test_order_same_block extends idn_test_base;
  typedef struct {
    int unsigned die;
    int unsigned block;
  } blk_t;

  blk_t used[$];

  function new(idn_env env_i);
    super.new(env_i, "order_same_block");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_order_same_block t;
    t = new(env_i);
    return t;
  endfunction

  local function int unsigned die_of(int unsigned k);
    // Spread over channels: die k of channel k % channels.
    return ((k % NUM_CH) * DIES_PER_CH + (k / NUM_CH) % DIES_PER_CH) % NUM_DIES;
  endfunction

  local function void note_block(int unsigned d, int unsigned b);
    blk_t x;
    x.die   = d;
    x.block = b;
    used.push_back(x);
  endfunction

  local task round(int unsigned r, int unsigned ring);
    int unsigned cases;
    cases = (NUM_DIES < 6) ? NUM_DIES : 6;
    for (int unsigned k = 0; k < cases; k++) begin
      int unsigned d;
      int unsigned b;
      d = die_of(k);
      b = 200 + 4 * r + 2 * (k % 2);
      case (k % 3)
        0: begin
          env.fw.post(env.new_program(d, b, 0, T_MIN), ring, 0);
          env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), ring, 0);
        end
        1: begin
          env.fw.post(env.new_program(d, b, 0, T_MAX), ring, 0);
          env.fw.post(env.new_erase(d, b), ring, 0);
        end
        default: begin
          env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), ring, 0);
          env.fw.post(env.new_program(d, b, 0, T_MIN), ring, 0);
        end
      endcase
      note_block(d, b);
    end
    env.fw.ring_doorbell(ring);
    env.fw.wait_idle(400000, $sformatf("after round %0d", r));
    // The later command's effect, read back in a doorbell of its own.
    for (int unsigned k = 0; k < cases; k++) begin
      int unsigned d;
      int unsigned b;
      d = die_of(k);
      b = 200 + 4 * r + 2 * (k % 2);
      env.fw.post(env.new_read(d, b, 0, full_mask(), (k % 3 == 1) ? T_MAX : T_MIN), ring);
    end
    env.fw.wait_idle(400000, $sformatf("after the read-back of round %0d", r));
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
      if (want.len() == 0) idn_dv_log::error("order_same_block: the model predicted nothing");
      if (got != want)
        idn_dv_log::error($sformatf(
                          "order_same_block: die %0d block %0d ran \"%s\", acceptance order \"%s\"",
                          used[i].die,
                          used[i].block,
                          got,
                          want
                          ));
      else n++;
    end
    idn_dv_log::info($sformatf(
                     "order_same_block: %0d of %0d blocks in acceptance order", n, used.size()));
  endfunction

  virtual task body();
    env.sb.check_op_count = 1;
    round(0, 0);
    // Round 1: the program's data fetch slowed, so a younger command of its block that
    // went to the die on acceptance would run first.
    env.axi.lat_min = 200;
    env.axi.lat_max = 400;
    round(1, 1);
    env.axi.lat_min = 4;
    env.axi.lat_max = 60;
    check_order();
    if (env.sb.n_op_count_checked == 0)
      idn_dv_log::error("order_same_block: no command's array operations were counted");
    foreach (env.dies[i])
      if (env.dies[i].n_prog_not_erased != 0)
        idn_dv_log::error($sformatf(
                          "order_same_block: die %0d programmed %0d pages not erased",
                          i,
                          env.dies[i].n_prog_not_erased
                          ));
  endtask
endclass
