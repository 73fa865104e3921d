// idn_test_reset_lun: the recovery reset command (interface contract, "Recovery reset
// command"). With REG_RECOV_CTRL.reset_lun set, a die whose operation stays busy past its
// time-out (the die model's stuck-busy fault, under a read, a program and an erase in
// turn, on each die position of channel 0) is reset with RESET LUN: FAh and three
// row-address cycles of its own LUN (the die model checks the cycles and logs the reset),
// no FFh; the operation completes TIMEOUT; every other die of the channel, running a
// program, an erase and a read across the time-out, gets neither FAh nor FFh and
// completes as the reference model predicts; the reset die then serves a read. A last
// round with reset_lun clear checks that the recovery reset is FFh again.
class idn_test_reset_lun extends idn_test_recov_base;
  localparam int unsigned TMO_READ = 3000;
  int unsigned blk_next = 900;

  function new(idn_env env_i);
    super.new(env_i, "reset_lun");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_reset_lun t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(300, 7000, 9000);
    env.fw.timeout_read = TMO_READ;
    env.fw.timeout_prog = 12000;
    env.fw.timeout_erase = 12000;
    env.fw.timeout_misc = 20000;
    env.max_cycles = 3000000;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  task round(int unsigned d, int unsigned op, bit lun, string what);
    idn_cmd victim;
    idn_cmd c;
    longint unsigned t0;
    int unsigned blk;
    int unsigned lun0;
    int unsigned ch;
    env.fw.wait_idle(400000, {what, ": before"});
    env.apb.write(REG_RECOV_CTRL, 32'(RST_REISSUE_MAX) | (32'(lun) << 8));
    blk  = next_block();
    ch   = d / DIES_PER_CH;
    t0   = env.dies[d].now;
    lun0 = env.dies[d].n_reset_lun;
    for (int unsigned k = 0; k < DIES_PER_CH; k++) begin
      int unsigned o;
      o = ch * DIES_PER_CH + k;
      if (o == d) continue;
      env.fw.post(env.new_program(o, blk, 0, T_MIN), 1);
      env.fw.post(env.new_erase(o, blk + 2), 2);
      env.preload_page(o, blk + 1, 0, T_MAX);
      env.fw.post(env.new_read(o, blk + 1, 0, full_mask(), T_MAX), 3);
    end
    env.preload_page(d, blk, 0, T_MIN);
    env.inject_stuck(d);
    case (op)
      0: victim = env.new_read(d, blk, 0, full_mask(), T_MIN);
      1: victim = env.new_program(d, blk, 1, T_MIN);
      default: victim = env.new_erase(d, blk + 2);
    endcase
    env.fw.post(victim, 0);
    if (op == 1) env.model.forget_page(d, idn_ref_model::row_of(blk, 1));
    env.fw.wait_idle(600000, what);
    if (lun) begin
      if (env.dies[d].n_reset_lun != lun0 + 1 || cmds_since(d, 8'hFA, t0) != 1)
        idn_dv_log::error($sformatf(
                          "reset_lun: %s: die %0d took %0d RESET LUN (%0d FAh), expected 1",
                          what,
                          d,
                          env.dies[d].n_reset_lun - lun0,
                          cmds_since(
                              d, 8'hFA, t0
                          )
                          ));
      if (cmds_since(d, 8'hFF, t0) != 0)
        idn_dv_log::error($sformatf(
                          "reset_lun: %s: die %0d got %0d FFh", what, d, cmds_since(d, 8'hFF, t0)));
    end else begin
      if (cmds_since(d, 8'hFF, t0) != 1 || cmds_since(d, 8'hFA, t0) != 0)
        idn_dv_log::error($sformatf(
                          "reset_lun: %s: die %0d got %0d FFh and %0d FAh, expected one FFh",
                          what,
                          d,
                          cmds_since(
                              d, 8'hFF, t0
                          ),
                          cmds_since(
                              d, 8'hFA, t0
                          )
                          ));
    end
    for (int unsigned k = 0; k < DIES_PER_CH; k++) begin
      int unsigned o;
      o = ch * DIES_PER_CH + k;
      if (o == d) continue;
      if (cmds_since(o, 8'hFF, t0) != 0 || cmds_since(o, 8'hFA, t0) != 0)
        idn_dv_log::error($sformatf(
                          "reset_lun: %s: healthy die %0d got %0d FFh and %0d FAh",
                          what,
                          o,
                          cmds_since(
                              o, 8'hFF, t0
                          ),
                          cmds_since(
                              o, 8'hFA, t0
                          )
                          ));
    end
    // The reset die serves a read.
    env.preload_page(d, blk + 3, 0, T_MIN);
    c = env.new_read(d, blk + 3, 0, full_mask(), T_MIN);
    env.fw.post(c, 0);
    env.fw.wait_idle(200000, {what, ": read after the reset"});
    idn_dv_log::info(
        $sformatf(
        "reset_lun: %s: victim completed %h", what, victim.done ? victim.cpl.status : 8'hFF));
  endtask

  virtual task body();
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned d;
      d = k % DIES_PER_CH;
      round(d, k, 1, $sformatf("die %0d stuck under op %0d, reset_lun", d, k));
    end
    if (NUM_CH > 1) round(DIES_PER_CH + 1 % DIES_PER_CH, 0, 1, "a die of channel 1, reset_lun");
    round(0, 0, 0, "die 0 stuck under a read, reset_lun clear");
  endtask
endclass
