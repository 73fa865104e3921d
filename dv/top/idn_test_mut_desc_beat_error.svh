// idn_test_mut_desc_beat_error: an AXI error response on one beat of a descriptor fetch,
// the other beats of the burst OKAY. The memory model answers per burst, so this test sets
// SLVERR on the one R beat itself, after the model has driven the cycle's response. Cases:
// the first beat of a one-descriptor fetch and, where a descriptor takes several bus beats
// (64-bit AXI), a middle beat. The descriptor must be dropped and reported (ERR_DESC_AXI in
// REG_ERR_CAUSE, ring and index in REG_DESC_ERR) with no completion for it; a read posted on
// the same ring afterwards must complete normally. The test fails when the error beat was
// never presented (the case was not run).
class idn_test_mut_desc_beat_error extends idn_test_base;
  localparam int unsigned RING = 2;
  localparam int unsigned DESC_BEATS = DESC_BYTES / BUS_BYTES;

  bit              err_armed;
  longint unsigned err_addr;
  int unsigned     err_cycles;  // host cycles in which the error beat was presented

  // The factory's constructor of this test.
  static function idn_test_base make(idn_env env_i);
    idn_test_mut_desc_beat_error t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "mut_desc_beat_error");
  endfunction

  // The memory model drives its response at the falling edge of the host clock; the
  // block samples it at the next rising edge. The beat at err_addr gets SLVERR in between.
  task beat_errors();
    forever begin
      @(negedge env.axi_vif.clk);
      #2;
      if (err_armed && env.axi_vif.rsp.r_valid && env.axi.rcur_valid && env.axi.beat_addr(
              env.axi.rcur, env.axi.rcur.beat
          ) == err_addr) begin
        env.axi_vif.rsp.r.resp = AXI_RESP_SLVERR;
        err_cycles++;
      end
    end
  endtask

  task wait_desc_error(output bit seen);
    logic [31:0] v;
    int unsigned n;
    n = 0;
    v = 0;
    while (!v[ERR_DESC_AXI] && n < 40000) begin
      env.wait_cycles(200);
      env.apb.read(REG_ERR_CAUSE, v);
      n += 200;
    end
    seen = v[ERR_DESC_AXI];
    if (seen) env.apb.write(REG_ERR_CAUSE, 1 << ERR_DESC_AXI);
  endtask

  // One read whose descriptor fetch fails on beat `beat`; checks the report and drops it.
  task one_case(int unsigned beat, int unsigned d, int unsigned blk);
    idn_cmd c;
    bit seen;
    logic [31:0] v;
    env.preload_page(d, blk, 0, T_MIN);
    c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    err_addr = env.fw.ring_base(RING) + DESC_BYTES * env.fw.ring_tail[RING] + beat * BUS_BYTES;
    err_cycles = 0;
    err_armed = 1;
    env.fw.post(c, RING);
    // The block never learns this descriptor's tag: any completion for it is an error.
    c.st_allowed.delete();
    wait_desc_error(seen);
    err_armed = 0;
    if (err_cycles == 0)
      idn_dv_log::error(
          $sformatf(
          "mut_desc_beat_error: beat %0d of the fetch of %s was never presented", beat, c.describe()
          ));
    if (!seen) begin
      idn_dv_log::error($sformatf(
                        "mut_desc_beat_error: SLVERR on beat %0d of %0d: no descriptor fetch %s",
                        beat,
                        DESC_BEATS,
                        "error reported"
                        ));
      return;
    end
    env.apb.read(REG_DESC_ERR, v);
    if (v[1:0] != 2'(c.ring) || v[31:16] != 16'(c.index))
      idn_dv_log::error(
          $sformatf(
          "mut_desc_beat_error: REG_DESC_ERR %h, expected ring %0d index %0d", v, c.ring, c.index));
    // Dropped and reported: the ring head moved past it and its tag was never taken.
    if (!c.done) begin
      env.sb.pending.delete(idn_scoreboard::key(c.ring, c.index, c.tag));
      env.fw.tag_used.delete(c.tag);
      env.model.release_tag(c.tag);
      if (env.fw.ring_out[c.ring] > 0) env.fw.ring_out[c.ring]--;
      c.done = 1;
    end
    // The ring goes on.
    env.preload_page(d, blk, 1, T_MIN);
    env.fw.post(env.new_read(d, blk, 1, full_mask(), T_MIN), RING);
    env.fw.wait_idle(200000, "after the read that follows the failed fetch");
  endtask

  virtual task body();
    fork
      beat_errors();
    join_none
    one_case(0, 1 % NUM_DIES, 50);
    if (DESC_BEATS > 1) one_case(DESC_BEATS / 2, 2 % NUM_DIES, 52);
  endtask
endclass
