// idn_test_prog_read_errors: for each t of the plan (t_min, middle values, t_max): program
// pages, then inject per sector: none, 1, t-1, t random, t+1 random, t in the parity only,
// t in the last bits of the codeword (the last partial PHY beat and lane word), t+1 in
// parity and last beat, and flips in the parity pad bits only (ignored on read). Each
// case is read as a one-sector command, then every page once with its full mask. The
// reference model predicts each: corrected count for up to t, UNCORRECTABLE or CRC_ERROR
// (never clean) for t+1, with the failed mask.
class idn_test_prog_read_errors extends idn_test_base;
  localparam int unsigned CASE_CLEAN = 0;
  localparam int unsigned CASE_ONE = 1;
  localparam int unsigned CASE_T_MINUS_1 = 2;
  localparam int unsigned CASE_T = 3;
  localparam int unsigned CASE_T_PLUS_1 = 4;
  localparam int unsigned CASE_T_PARITY = 5;
  localparam int unsigned CASE_T_LAST = 6;
  localparam int unsigned CASE_T1_PARLAST = 7;
  localparam int unsigned CASE_PAD = 8;
  localparam int unsigned NUM_CASES = 9;

  function new(idn_env env_i);
    super.new(env_i, "prog_read_errors");
  endfunction

  function void inject_case(int unsigned die, int unsigned row, int unsigned s, int unsigned t,
                            int unsigned kind);
    int unsigned n;
    int unsigned p;
    n = MSG_BITS + par_bits(t);
    p = par_bits(t);
    case (kind)
      CASE_ONE: env.inject_random(die, row, s, t, 1);
      CASE_T_MINUS_1: env.inject_random(die, row, s, t, t - 1);
      CASE_T: env.inject_random(die, row, s, t, t);
      CASE_T_PLUS_1: env.inject_random(die, row, s, t, t + 1);
      CASE_T_PARITY: begin
        bit used[int unsigned];
        while (used.size() < t) begin
          int unsigned idx;
          idx = MSG_BITS + $urandom % p;
          if (used.exists(idx)) continue;
          used[idx] = 1;
          env.inject_flip(die, row, s, idx);
        end
      end
      CASE_T_LAST: for (int unsigned k = 0; k < t; k++) env.inject_flip(die, row, s, n - 1 - k);
      CASE_T1_PARLAST: begin
        for (int unsigned k = 0; k < (t + 1) / 2; k++) env.inject_flip(die, row, s, n - 1 - k);
        for (int unsigned k = 0; k < t + 1 - (t + 1) / 2; k++)
        env.inject_flip(die, row, s, MSG_BITS + k);
      end
      CASE_PAD: begin
        for (int unsigned idx = n; idx < 8 * cw_bytes(t); idx++) env.inject_flip(die, row, s, idx);
      end
      default: ;
    endcase
  endfunction

  virtual task body();
    int unsigned ts[$];
    idn_cmd cmds[$];
    int unsigned die;
    t_list(ts);
    die = 0;
    foreach (ts[ti]) begin
      int unsigned t;
      int unsigned npages;
      int unsigned slot;
      t = ts[ti];
      npages = (NUM_CASES + PAGE_SECTORS - 1) / PAGE_SECTORS;
      die = (die + 3) % NUM_DIES;
      for (int unsigned pg = 0; pg < npages; pg++) begin
        idn_cmd p;
        p = env.new_program(die, 4 + 2 * ti, pg, t);
        env.fw.post(p, ti % 4);
        cmds.push_back(p);
      end
      env.fw.wait_idle(400000, "after the programs");
      slot = 0;
      for (int unsigned pg = 0; pg < npages; pg++) begin
        int unsigned row;
        row = idn_ref_model::row_of(4 + 2 * ti, pg);
        for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
          int unsigned kind;
          kind = slot % NUM_CASES;
          slot++;
          inject_case(die, row, s, t, kind);
        end
      end
      for (int unsigned pg = 0; pg < npages; pg++) begin
        for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
          idn_cmd r;
          r = env.new_read(die, 4 + 2 * ti, pg, 1 << s, t);
          env.fw.post(r, (ti + s) % 4);
        end
        begin
          idn_cmd r;
          r = env.new_read(die, 4 + 2 * ti, pg, full_mask(), t);
          env.fw.post(r, 3);
        end
      end
      env.fw.wait_idle(400000, "after the reads");
    end
  endtask
endclass
