// idn_test_recov_base: helpers of the directed tests of late aborts, command-memory check
// bits, AXI time-outs, read re-issue and the recovery reset: register reads, the wait for
// an error cause (cleared once seen), the commands a die logged since a cycle, the wait
// for a die's array to start an operation, and the bookkeeping of a descriptor the block
// dropped and reported in REG_DESC_ERR instead of completing it.
class idn_test_recov_base extends idn_test_base;
  function new(idn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  task read_reg(logic [11:0] addr, output logic [31:0] v);
    env.apb.read(addr, v);
  endtask

  // Polls REG_ERR_CAUSE until bit bitn is set or bound core cycles passed; clears it.
  task wait_cause(int unsigned bitn, int unsigned bound, output bit seen);
    logic [31:0] v;
    int unsigned n;
    n = 0;
    v = 0;
    env.apb.read(REG_ERR_CAUSE, v);
    while (!v[bitn] && n < bound) begin
      env.wait_cycles(200);
      env.apb.read(REG_ERR_CAUSE, v);
      n += 200;
    end
    seen = v[bitn];
    if (seen) env.apb.write(REG_ERR_CAUSE, 1 << bitn);
  endtask

  task clear_causes();
    env.apb.write(REG_ERR_CAUSE, 32'hFFFF_FFFF);
  endtask

  // Commands opc in die d's log from cycle at on.
  function int unsigned cmds_since(int unsigned d, byte unsigned opc, longint unsigned at);
    int unsigned n;
    n = 0;
    foreach (env.dies[d].cmd_log[i])
    if (env.dies[d].cmd_log[i].opc == opc && env.dies[d].cmd_log[i].at >= at) n++;
    return n;
  endfunction

  // Waits until die d's array runs op (bound core cycles); an error if it never does.
  task wait_die_op(int unsigned d, idn_nand_die::arr_op_e op, int unsigned bound, string what);
    int unsigned n;
    n = 0;
    while (env.dies[d].arr_op != op && n < bound) begin
      env.wait_cycles(1);
      n++;
    end
    if (env.dies[d].arr_op != op)
      idn_dv_log::error($sformatf("%s: %s: die %0d never started %s", name, what, d, op.name()));
  endtask

  // A descriptor the block must drop and report (no completion): REG_DESC_ERR names its
  // ring and index. It leaves the scoreboard, the firmware's ring count and the tag state.
  task expect_dropped(idn_cmd c, int unsigned cause, string what);
    logic [31:0] v;
    bit seen;
    wait_cause(cause, 40000, seen);
    env.apb.read(REG_DESC_ERR, v);
    if (!seen) idn_dv_log::error($sformatf("%s: %s: ERR_CAUSE bit %0d not set", name, what, cause));
    if (v[1:0] != 2'(c.ring) || v[31:16] != 16'(c.index))
      idn_dv_log::error(
          $sformatf(
          "%s: %s: REG_DESC_ERR %h, expected ring %0d index %0d", name, what, v, c.ring, c.index));
    if (c.done) begin
      idn_dv_log::error($sformatf(
                        "%s: %s: the dropped descriptor completed %h", name, what, c.cpl.status));
      return;
    end
    env.sb.pending.delete(idn_scoreboard::key(c.ring, c.index, c.tag));
    env.fw.tag_used.delete(c.tag);
    env.model.release_tag(c.tag);
    if (env.fw.ring_out[c.ring] > 0) env.fw.ring_out[c.ring]--;
    c.done = 1;
  endtask

  // A counter's growth from before to now against the expected count.
  task check_count(logic [11:0] addr, logic [31:0] v0, int unsigned want, string reg_name,
                   string what, bit at_least = 0);
    logic [31:0] v;
    env.apb.read(addr, v);
    if (at_least ? (v - v0 < want) : (v - v0 != want))
      idn_dv_log::error($sformatf(
                        "%s: %s: %s grew by %0d, expected %s%0d",
                        name,
                        what,
                        reg_name,
                        v - v0,
                        at_least ? "at least " : "",
                        want
                        ));
  endtask
endclass
