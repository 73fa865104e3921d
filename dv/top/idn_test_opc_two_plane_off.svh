// idn_test_opc_two_plane_off: programs and erases of both planes of a die with the two-plane
// program and erase confirms and read status enhanced not valid in the opcode table (a
// one-plane part). Bring-up writes OPC_PROG_2PLANE = 011h, OPC_ERASE_2PLANE = 0D1h and
// OPC_READ_STATUS_ENH = 078h (valid clear) with the other opcode entries. On two dies (of
// two channels where there are two): erases of blocks B and B+1 (the two planes) posted
// together, one pair with an erase FAIL injected on plane 1; then programs of both planes of
// three pages posted together, page 1 with a program FAIL on plane 1, page 2 on plane 0;
// then the passed pages are read back. Every command completes with the status the model
// predicts: SUCCESS, or PROGRAM_FAIL / ERASE_FAIL for the failed command alone, whose
// plane_fail is bit 0 as for any one-plane operation (the interface contract; the
// scoreboard's check_plane_fail against the operation each die ran) while its partner on
// the other plane is SUCCESS with plane_fail 0. The die models must see no 11h, D1h or 78h
// command cycle: they refuse each of them as an ONFI rule error while its entry is not
// valid.
class idn_test_opc_two_plane_off extends idn_test_opc_base;
  localparam int unsigned BLOCK = 40;

  typedef struct {
    idn_cmd c;
    bit     fail;
  } chk_t;
  chk_t checks[$];

  function new(idn_env env_i);
    super.new(env_i, "opc_two_plane_off");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_opc_two_plane_off t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.sb.check_plane_fail = 1;
    env.set_die_times(300, 1200, 1500);
    env.fw.opc_entries[OPC_PROG_2PLANE] = 32'h011;
    env.fw.opc_entries[OPC_ERASE_2PLANE] = 32'h0D1;
    env.fw.opc_entries[OPC_READ_STATUS_ENH] = 32'h078;
  endfunction

  task post_check(idn_cmd c, bit fail);
    chk_t k;
    env.fw.post(c, c.die % 4, 0);
    k.c = c;
    k.fail = fail;
    checks.push_back(k);
  endtask

  // The erase pair of blocks blk, blk+1 of die d, the erase of blk+fail_plane failing when
  // fail_plane is 0 or 1.
  task erase_pair(int unsigned d, int unsigned blk, int fail_plane);
    for (int unsigned p = 0; p < 2; p++) begin
      if (fail_plane == int'(p)) env.inject_erase_fail(d, blk + p);
      post_check(env.new_erase(d, blk + p), fail_plane == int'(p));
    end
  endtask

  task program_pair(int unsigned d, int unsigned blk, int unsigned pg, int fail_plane);
    for (int unsigned p = 0; p < 2; p++) begin
      if (fail_plane == int'(p)) env.inject_prog_fail(d, idn_ref_model::row_of(blk + p, pg));
      post_check(env.new_program(d, blk + p, pg, (d % 2 == 0) ? T_MAX : T_MIN),
                 fail_plane == int'(p));
    end
  endtask

  // Each command's completion: SUCCESS with plane_fail 0, or its failure status with
  // plane_fail bit 0 (a one-plane operation); the scoreboard checks it against the model.
  function void expect_results();
    foreach (checks[i]) begin
      idn_cmd c;
      byte unsigned want;
      bit [1:0] want_pf;
      c = checks[i].c;
      want = !checks[i].fail ? ST_SUCCESS :
          (c.opcode == DESC_OP_ERASE) ? ST_ERASE_FAIL : ST_PROGRAM_FAIL;
      want_pf = checks[i].fail ? 2'b01 : 2'b00;
      if (!c.done) begin
        idn_dv_log::error($sformatf("%s: %s did not complete", name, c.describe()));
      end else if (c.cpl.status != want || c.cpl.plane_fail != want_pf) begin
        idn_dv_log::error($sformatf(
                          "%s: %s completed with status %h plane_fail %b, expected %h %b",
                          name,
                          c.describe(),
                          c.cpl.status,
                          c.cpl.plane_fail,
                          want,
                          want_pf
                          ));
      end
    end
  endfunction

  virtual task body();
    int unsigned tdies[$];
    tdies = '{1 % NUM_DIES, (DIES_PER_CH + 1) % NUM_DIES};
    if (tdies[1] == tdies[0]) tdies.pop_back();
    mark_cmds();
    foreach (tdies[i]) begin
      erase_pair(tdies[i], BLOCK, -1);
      erase_pair(tdies[i], BLOCK + 2, 1);
    end
    ring_all();
    env.fw.wait_idle(drain_cycles, "after the erases");
    foreach (tdies[i]) begin
      program_pair(tdies[i], BLOCK, 0, -1);
      program_pair(tdies[i], BLOCK, 1, 1);
      program_pair(tdies[i], BLOCK, 2, 0);
    end
    ring_all();
    env.fw.wait_idle(drain_cycles, "after the programs");
    expect_results();
    // The pages that passed, read back.
    foreach (tdies[i]) begin
      int unsigned t;
      t = (tdies[i] % 2 == 0) ? T_MAX : T_MIN;
      post_read(tdies[i], BLOCK, 0, full_mask(), t, 0, 0);
      post_read(tdies[i], BLOCK + 1, 0, full_mask(), t, 1, 0);
      post_read(tdies[i], BLOCK, 1, full_mask(), t, 2, 0);
      post_read(tdies[i], BLOCK + 1, 2, full_mask(), t, 3, 0);
    end
    ring_all();
    env.fw.wait_idle(drain_cycles, "after the reads");
    expect_reads_success("of the pages that passed");
    expect_no_cmd(8'h11, "with OPC_PROG_2PLANE not valid");
    expect_no_cmd(8'hD1, "with OPC_ERASE_2PLANE not valid");
    expect_no_cmd(8'h78, "with OPC_READ_STATUS_ENH not valid");
    check_opc_copy();
  endtask
endclass
