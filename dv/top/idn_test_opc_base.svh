// idn_test_opc_base: common steps of the tests that clear opcode-table entries (the
// register map's opcode table, "Valid: the operation may be issued"): pages programmed
// through the block, reads with bit errors up to t on their sectors, the count of the
// command cycles of one byte the die models saw since a mark (the die models also refuse
// every opcode whose entry is not valid, as an ONFI rule error), the check that every
// command the model predicts SUCCESS completed SUCCESS, and the check that the bench's copy
// of the opcode table (idn_opc_table, kept by the environment's APB monitor) reads as the
// block's registers do.
class idn_test_opc_base extends idn_test_base;
  int unsigned cmd_mark[NUM_DIES];
  idn_cmd      reads   [       $];

  function new(idn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  function void mark_cmds();
    foreach (env.dies[d]) cmd_mark[d] = env.dies[d].cmd_log.size();
  endfunction

  // Command cycles with byte c that the die models saw since the mark, over every die.
  function int unsigned cmds_since_mark(byte unsigned c);
    int unsigned n;
    n = 0;
    foreach (env.dies[d]) n += env.dies[d].count_cmd(c, cmd_mark[d]);
    return n;
  endfunction

  // An error unless the die models saw no command cycle c since the mark.
  function void expect_no_cmd(byte unsigned c, string what);
    int unsigned n;
    n = cmds_since_mark(c);
    idn_dv_log::info($sformatf("%s: %0d command cycles %h on the buses %s", name, n, c, what));
    if (n != 0)
      idn_dv_log::error(
          $sformatf("%s: %0d command cycles %h on the buses %s, expected none", name, n, c, what));
  endfunction

  // A program of die d, block blk, page pg at t on ring d mod 4, its doorbell rung later.
  task post_program(int unsigned d, int unsigned blk, int unsigned pg, int unsigned t,
                    output idn_cmd c);
    c = env.new_program(d, blk, pg, t);
    env.fw.post(c, d % 4, 0);
  endtask

  // A read of die d, block blk, page pg (programmed at t) with mask, each sector of the mask
  // carrying a random number of bit errors from 0 to t (sector 0 of the mask exactly t).
  // Posted on ring ring without its doorbell when doorbell is clear.
  task post_read(int unsigned d, int unsigned blk, int unsigned pg, int unsigned mask,
                 int unsigned t, int unsigned ring, bit doorbell);
    idn_cmd c;
    bit first;
    first = 1;
    for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
      int unsigned n;
      if (!mask[s]) continue;
      n = first ? t : $urandom_range(t, 0);
      first = 0;
      if (n != 0) env.inject_random(d, idn_ref_model::row_of(blk, pg), s, t, n);
    end
    c = env.new_read(d, blk, pg, mask, t);
    env.fw.post(c, ring, doorbell);
    if (c.st_allowed.size() != 1 || c.st_allowed[0] != ST_SUCCESS)
      idn_dv_log::error(
          $sformatf(
          "%s: the model predicts %p for %s, not SUCCESS alone", name, c.st_allowed, c.describe()));
    reads.push_back(c);
  endtask

  task ring_all();
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
  endtask

  // Every read posted so far completed SUCCESS (its data is the scoreboard's check).
  function void expect_reads_success(string what);
    int unsigned ok;
    ok = 0;
    foreach (reads[i]) begin
      if (reads[i].done && reads[i].cpl.status == ST_SUCCESS) ok++;
      else
        idn_dv_log::error($sformatf(
                          "%s: %s %s, expected SUCCESS %s",
                          name,
                          reads[i].describe(),
                          reads[i].done ? $sformatf(
                              "completed with status %h", reads[i].cpl.status
                          ) : "did not complete",
                          what
                          ));
    end
    idn_dv_log::info($sformatf("%s: %0d of %0d reads SUCCESS %s", name, ok, reads.size(), what));
  endfunction

  // The opcode table as the block's registers read against the bench's copy.
  task check_opc_copy();
    for (int unsigned i = 0; i < idn_opc_table::ENTRIES; i++) begin
      logic [31:0] v;
      env.apb.read(REG_OPCODE + 12'(4 * i), v);
      if (v[8:0] != env.opc.word[i])
        idn_dv_log::error($sformatf(
                          "%s: %s reads %h, the bench's opcode table copy holds %h",
                          name,
                          idn_opc_table::entry_name(
                              i
                          ),
                          v[8:0],
                          env.opc.word[i]
                          ));
    end
  endtask
endclass
