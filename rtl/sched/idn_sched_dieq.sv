// idn_sched_dieq: command queue of one die, with its in-flight block CAM. Entries are kept
// in age order (entry 0 oldest) and collapse when entries leave. Each cycle the queue
// proposes the next dispatch: the oldest read if nothing older blocks it (no older read
// or reset, no older command or in-flight command to its block), else the oldest entry if
// it is a program, erase or reset and the die has nothing in flight. A second queued
// command with the same op and page to the other plane of the block joins it as a
// two-plane operation while its kind pairs (*_two_ok_i). A read proposed while the die runs
// a program or erase (and suspend is usable) goes as a preempting read. Ageing: at
// read_pass_max_i younger reads no read passes a queued program or erase. An entry alone at
// an idle die waits for its partner up to merge_wait_i or read_merge_wait_i cycles.
// Chains: after a read without retry index or a program leaves, the die's next proposal is
// its continuation (same kind and plane count, the next page of the block) whenever it
// reaches the head while the op is in flight, into the CAM's second class; the sequencer
// decides at the confirm whether it chains. prop_cache_o (cache_next): the continuation
// was queued as the op left (then any read, of its plane without rd_plane_ok_i). A queued
// read closes a program chain without a continuation, so that it may preempt; no read
// preempts a chain that has one. pg_chain_o: an open program chain may still take one.
// Latency: the proposal is registered, withdrawn for one cycle after any removal (a pick
// never uses stale entry positions); a push is seen the next cycle.
// Handshakes: push valid/ready (ready with a free payload slot); pick, abort, done pulses.
module idn_sched_dieq #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           DIE         = 0,
    parameter type                   sched_cmd_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // Suspend usable (enabled, SUSPEND and RESUME opcodes valid)
    input logic susp_ok_i,
    // Younger reads that may pass a queued program or erase
    input logic [7:0] read_pass_max_i,
    // Cycles a lone program or erase at an idle die waits for its other-plane partner
    input logic [15:0] merge_wait_i,
    // Cycles a lone read at an idle die waits for its other-plane partner
    input logic [15:0] read_merge_wait_i,
    // Reads pair into two-plane reads (32h and 06h valid)
    input logic rd_two_ok_i,
    // A read continuation may be in the other plane than its predecessor (06h valid)
    input logic rd_plane_ok_i,
    // Programs pair into two-plane programs (11h and 78h valid)
    input logic pg_two_ok_i,
    // Erases pair into two-plane erases (D1h and 78h valid)
    input logic er_two_ok_i,
    // Commands in
    input logic push_valid_i,
    output logic push_ready_o,
    input sched_cmd_t push_cmd_i,
    output logic [$clog2(CFG.die_queue_depth)-1:0] push_slot_o,
    // Proposal and pick
    output logic prop_valid_o,
    output logic prop_read_o,
    output logic prop_two_o,
    output logic prop_preempt_o,
    output logic prop_cache_o,
    output sched_cmd_t [1:0] prop_cmd_o,
    output logic [1:0][$clog2(CFG.die_queue_depth)-1:0] prop_slot_o,
    input logic pick_i,
    // Payload slot released after the dispatch read it
    input logic slot_free_valid_i,
    input logic [$clog2(CFG.die_queue_depth)-1:0] slot_free_i,
    // Abort by tag: a search launched now runs in the next cycle (registered here)
    input logic abort_launch_i,
    input logic [idn_cfg_pkg::tag_bits(CFG)-1:0] abort_launch_tag_i,
    output logic abort_hit_o,
    output sched_cmd_t abort_cmd_o,
    // Done of a dispatched command of this die
    input logic done_valid_i,
    input logic [idn_cfg_pkg::tag_bits(CFG)-1:0] done_tag_i,
    // A one-plane read of this die is in flight
    output logic rd_one_o,
    // Cache-program confirm wait: the die's open program chain can still take a
    // continuation (a free CAM class, nothing but programs queued, the head, if any, its
    // next page); a program is queued
    output logic pg_chain_o,
    output logic pg_queued_o
);

  import idn_enc_pkg::*;

  localparam int unsigned DEPTH = CFG.die_queue_depth;
  localparam int unsigned IDX_BITS = $clog2(DEPTH);
  localparam int unsigned CNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned TAG_BITS = idn_cfg_pkg::tag_bits(CFG);
  localparam int unsigned BLK_BITS = idn_cfg_pkg::block_bits(CFG);
  localparam int unsigned PG_BITS = idn_cfg_pkg::page_bits(CFG);
  localparam int unsigned DIE_BITS = idn_cfg_pkg::die_bits(CFG);
  localparam int unsigned RTY_BITS = 5;
  localparam int unsigned MAX_RM = 2;  // entries leaving in one cycle at most
  localparam int unsigned PASS_BITS = 8;  // width of read_pass_max_i and the pass counts
  localparam int unsigned MERGE_W = 16;  // width of merge_wait_i and the window count

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_sched_dieq: invalid configuration");
  end
  if ($bits(sched_cmd_t) <= 1) begin : gen_type_check
    $error("idn_sched_dieq: sched_cmd_t must be overridden");
  end

  // Search fields of an entry; the payload (mask, t, raw, frame) sits in the channel's
  // payload RAM at the entry's slot.
  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    nand_op_e            op;
    logic [BLK_BITS-1:0] block;
    logic [PG_BITS-1:0]  page;
    logic [RTY_BITS-1:0] retry;
  } key_t;

  typedef struct packed {
    key_t                 key;
    logic [IDX_BITS-1:0]  slot;
    logic [PASS_BITS-1:0] passed;  // younger reads dispatched before this program or erase
  } entry_t;

  entry_t                ent_q       [DEPTH];
  entry_t                ent_d       [DEPTH];
  logic   [CNT_BITS-1:0] count_q;
  logic   [CNT_BITS-1:0] count_d;
  logic   [   DEPTH-1:0] slot_used_q;
  logic   [   DEPTH-1:0] valid;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      valid[i] = (CNT_BITS'(i) < count_q);
    end
  end

  // Index of a one-hot vector as an AND-OR of the positions (zero for an empty vector).
  function automatic logic [IDX_BITS-1:0] onehot_idx(input logic [DEPTH-1:0] vec);
    logic [IDX_BITS-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      idx = idx | (IDX_BITS'(i) & {IDX_BITS{vec[i]}});
    end
    return idx;
  endfunction

  // One-hot AND-OR select of an entry (zero for an empty vector).
  function automatic entry_t sel_entry(input entry_t ents[DEPTH], input logic [DEPTH-1:0] vec);
    entry_t e;
    e = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      e = e | (ents[i] & {$bits(entry_t) {vec[i]}});
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Payload slots: the lowest free slot goes to a push.
  // ---------------------------------------------------------------------------------------
  logic [IDX_BITS-1:0] free_slot;
  logic                push;

  // Lowest free slot: isolate the lowest clear bit, then encode the one-hot vector.
  logic [   DEPTH-1:0] free_vec;
  logic [   DEPTH-1:0] free_first;

  assign free_vec     = ~slot_used_q;
  assign free_first   = free_vec & (~free_vec + 1'b1);
  assign free_slot    = onehot_idx(free_first);

  assign push_ready_o = !(&slot_used_q);
  assign push_slot_o  = free_slot;
  assign push         = push_valid_i && push_ready_o;

  // ---------------------------------------------------------------------------------------
  // In-flight CAM.
  // ---------------------------------------------------------------------------------------
  logic [DEPTH-1:0][BLK_BITS-1:0] lk_block;
  logic [DEPTH-1:0]               cam_hit;
  logic                           cam_empty;
  logic                           cam_main_pe;
  logic                           cam_pre_busy;
  logic                           ins_valid;
  logic                           ins_pre;
  logic                           ins_pe;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      lk_block[i] = ent_q[i].key.block;
    end
  end

  idn_sched_cam #(
      .CFG    (CFG),
      .LOOKUPS(DEPTH)
  ) u_cam (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ins_valid_i(ins_valid),
      .ins_pre_i  (ins_pre),
      .ins_two_i  (prop_two_o),
      .ins_pe_i   (ins_pe),
      .ins_tag_i  ({prop_cmd_o[1].tag, prop_cmd_o[0].tag}),
      .ins_block_i({prop_cmd_o[1].block, prop_cmd_o[0].block}),
      .del_valid_i(done_valid_i),
      .del_tag_i  (done_tag_i),
      .lk_block_i (lk_block),
      .lk_hit_o   (cam_hit),
      .empty_o    (cam_empty),
      .main_pe_o  (cam_main_pe),
      .pre_busy_o (cam_pre_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Chain state: the chain is open (chain_q) after a read without retry index or a program
  // left for an idle die, or after a continuation: its continuation is offered whenever it
  // reaches the head, with the key and plane count of the last op. seq_q: a continuation
  // went, or was announced (the last op's cache_next, cache_last_q); the die then runs a
  // cache sequence that no read preempts. A queued read closes a program chain whose next
  // page was not announced (the read would wait for the whole chain). The CAM has two
  // classes of two entries; a chain puts each op into the free one, so a continuation goes
  // while at most one op of the die is in flight. main_busy follows the main class from the
  // dones (the CAM reports the preempting class and emptiness only).
  // ---------------------------------------------------------------------------------------
  // The fields of an entry that decide whether it continues a chain.
  typedef struct packed {
    nand_op_e            op;
    logic [BLK_BITS-1:0] block;
    logic [PG_BITS-1:0]  page;
    logic [RTY_BITS-1:0] retry;
  } ord_t;

  ord_t                     ord                                                        [DEPTH];
  logic                     chain_q;
  logic                     seq_q;
  logic                     cache_last_q;
  logic                     chain_two_q;
  ord_t                     chain_key_q;
  logic                     chain_slot;  // a continuation may go now
  logic                     head_follows;  // entry 0 continues the chain
  logic                     chain_pg;  // the open chain is a program chain
  logic                     any_rd;  // a read is queued
  logic [1:0]               main_left_q;  // planes of the main-class op without a done
  logic [1:0][TAG_BITS-1:0] main_tag_q;
  logic                     main_busy;
  logic                     cam_full;

  // next continues prev: a read after a read, neither with a retry index (a cache read has
  // no retry feature writes), in the same plane (block bit 0) unless plane_ok (the prior
  // op's data out names its plane with 06h), or a program of the next page of the same
  // block (the same block pair for two planes). seq: a read too must be the next page of the
  // block (a continuation offered after the op left: see head_key).
  function automatic logic follows(input ord_t prev, input ord_t next, input logic two,
                                   input logic seq, input logic plane_ok);
    logic same_blk;
    logic next_pg;
    same_blk = two ? (prev.block[BLK_BITS-1:1] == next.block[BLK_BITS-1:1]) :
                     (prev.block == next.block);
    next_pg = ({1'b0, next.page} == ({1'b0, prev.page} + 1'b1));
    if (prev.op == NOP_READ) begin
      return (next.op == NOP_READ) && (next.retry == '0) && (prev.retry == '0) &&
             (plane_ok || (next.block[0] == prev.block[0])) &&
             (!seq || (same_blk && next_pg));
    end
    return (prev.op == NOP_PROGRAM) && (next.op == NOP_PROGRAM) && same_blk && next_pg;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      ord[i] = '{
          op: ent_q[i].key.op,
          block: ent_q[i].key.block,
          page: ent_q[i].key.page,
          retry: ent_q[i].key.retry
      };
    end
  end

  assign main_busy  = (main_left_q != '0);
  assign cam_full   = main_busy && cam_pre_busy;
  assign chain_slot = chain_q && !cam_empty && !cam_full;

  // ---------------------------------------------------------------------------------------
  // Ordering conditions per entry (all on registered entries).
  // ---------------------------------------------------------------------------------------
  logic [DEPTH-1:0] is_rd;
  logic [DEPTH-1:0] is_rst;
  logic [DEPTH-1:0] older_same_block;
  logic [DEPTH-1:0] older_rst;
  logic [DEPTH-1:0] older_rd_none;
  logic [DEPTH-1:0] older_rd_one;
  logic [DEPTH-1:0] is_pe;
  logic [DEPTH-1:0] pass_full;  // no further younger read may pass this program or erase
  logic [DEPTH-1:0] pass_full2;  // no two further younger reads may pass it
  logic [DEPTH-1:0] older_aged;
  logic [DEPTH-1:0] older_aged2;
  logic [DEPTH-1:0][DEPTH-1:0] other_plane;  // [i][j]: i pairs with j as the other plane
  logic [DEPTH-1:0] pair_ok;  // entry i's kind may pair into a two-plane op

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      is_rd[i] = valid[i] && (ent_q[i].key.op == NOP_READ);
      is_rst[i] = valid[i] && (ent_q[i].key.op == NOP_RESET);
      is_pe[i] = valid[i] && ((ent_q[i].key.op == NOP_PROGRAM) || (ent_q[i].key.op == NOP_ERASE));
      pass_full[i] = is_pe[i] && (ent_q[i].passed >= read_pass_max_i);
      pass_full2[i] = is_pe[i] && (ent_q[i].passed + PASS_BITS'(1) >= read_pass_max_i);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic [CNT_BITS-1:0] n_rd;
      older_same_block[i] = 1'b0;
      older_rst[i]        = 1'b0;
      older_aged[i]       = 1'b0;
      older_aged2[i]      = 1'b0;
      n_rd                = '0;
      for (int unsigned j = 0; j < i; j++) begin
        older_same_block[i] |= valid[j] && (ent_q[j].key.block == ent_q[i].key.block);
        older_rst[i] |= is_rst[j];
        older_aged[i] |= pass_full[j];
        older_aged2[i] |= pass_full2[j];
        n_rd = n_rd + CNT_BITS'(is_rd[j]);
      end
      older_rd_none[i] = (n_rd == CNT_BITS'(0));
      older_rd_one[i]  = (n_rd == CNT_BITS'(1));
    end
  end

  // Pairing per kind follows the opcode table (static registers, registered once in the
  // scheduler): a term of the pair match that arrives early, so no longer path.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      unique case (ent_q[i].key.op)
        NOP_READ:    pair_ok[i] = rd_two_ok_i;
        NOP_PROGRAM: pair_ok[i] = pg_two_ok_i;
        NOP_ERASE:   pair_ok[i] = er_two_ok_i;
        default:     pair_ok[i] = 1'b0;
      endcase
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = 0; j < DEPTH; j++) begin
        other_plane[i][j] = valid[i] && valid[j] && (ent_q[i].key.op == ent_q[j].key.op) &&
                            (ent_q[i].key.page == ent_q[j].key.page) &&
                            (ent_q[i].key.retry == ent_q[j].key.retry) &&
                            (ent_q[i].key.block == (ent_q[j].key.block ^ BLK_BITS'(1))) &&
                            pair_ok[i];
      end
    end
  end

  // A continuation that the last op announced (cache_next) is any read of the die, or the
  // next page's program; one offered later only the next page of the block (a read queued
  // behind a read of another block or page stays in the queue, where an abort still finds
  // it). A one-plane chain does not take an entry 0 that pairs with entry 1: the pair goes
  // two-plane once the chain has ended. A program continuation that was not announced does
  // not pass a queued read.
  logic head_key;  // entry 0 continues the chain's last op

  assign chain_pg = (chain_key_q.op == NOP_PROGRAM);
  assign any_rd = (is_rd != '0);
  assign head_key = cache_last_q ? follows(
      chain_key_q, ord[0], chain_two_q, 1'b0, rd_plane_ok_i
  ) : follows(
      chain_key_q, ord[0], chain_two_q, 1'b1, rd_plane_ok_i
  );
  assign head_follows = valid[0] && head_key && (chain_two_q || !other_plane[1][0]) &&
                        (!chain_pg || cache_last_q || !any_rd);

  // ---------------------------------------------------------------------------------------
  // Proposal: the read candidate is unique (the oldest read); its partner is the second
  // read. The head candidate's partner is entry 1.
  // ---------------------------------------------------------------------------------------
  logic             rd_slot_ok;
  logic [DEPTH-1:0] elig_rd;
  logic [DEPTH-1:0] partner_rd;
  logic             elig_head;
  logic             partner_head;

  // A read goes to an idle die, beside a program or erase it suspends (not inside a program
  // chain), or as the continuation of a read chain (entry 0, following the chain's last
  // read). While a chain runs, the CAM holds only the chain's own operations, so its hits
  // do not hold the continuation back (a read may pass a read of its block). A lone read at
  // an idle die waits for its partner first (read merge window, below).
  logic             rd_waiting;

  assign rd_slot_ok = cam_empty || (cam_main_pe && susp_ok_i && !chain_q && !seq_q) || chain_slot;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      elig_rd[i] = is_rd[i] && older_rd_none[i] && !older_rst[i] && !older_same_block[i] &&
                   !older_aged[i] && !(cam_hit[i] && !chain_q) && rd_slot_ok && !rd_waiting &&
                   (!chain_slot || ((i == 0) && head_follows));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic pairs;
      pairs = 1'b0;
      for (int unsigned j = 0; j < i; j++) begin
        pairs |= elig_rd[j] && other_plane[i][j];
      end
      // A program or erase older than the pair is passed by both reads of it.
      partner_rd[i] = is_rd[i] && older_rd_one[i] && !older_rst[i] && !older_same_block[i] &&
                      !older_aged2[i] && !(cam_hit[i] && !chain_q) && pairs;
    end
  end

  // Merge window: a program or erase alone in the queue of an idle die waits up to
  // merge_wait_i cycles for a command to the other plane of its page, while its kind pairs
  // (the front end sends the two halves of a two-plane write one after the other, each after
  // its host copy and encoding). Any other command ends the wait: it is merged or the entry
  // goes alone.
  logic               lone_pe;
  logic [MERGE_W-1:0] merge_wait_q;
  logic               merge_waiting;

  assign lone_pe = is_pe[0] && (count_q == CNT_BITS'(1)) && cam_empty;
  assign merge_waiting = lone_pe && pair_ok[0] && (merge_wait_q < merge_wait_i);

  // Read merge window: a read alone in the queue of an idle die waits up to
  // read_merge_wait_i cycles for a read of the other plane of its page, while reads pair
  // (rd_two_ok_i). A read queued behind it (its partner or not) or any other command ends
  // the wait at once; the entry waits at most once (the count restarts when the head
  // leaves). The window counts from the cycle the read is alone in the queue, while the die
  // is busy too: a read that waited that long behind the die's operation goes as soon as
  // the die is idle.
  logic               lone_rd;
  logic               rd_win_open;
  logic [MERGE_W-1:0] rd_wait_q;

  assign lone_rd = is_rd[0] && (count_q == CNT_BITS'(1));
  assign rd_win_open = lone_rd && rd_two_ok_i && (rd_wait_q < read_merge_wait_i);
  assign rd_waiting = rd_win_open && cam_empty;

  assign elig_head = valid[0] && !is_rd[0] && !merge_waiting &&
                     (cam_empty || (chain_slot && head_follows && (!chain_two_q || partner_head)));
  assign partner_head = !is_rst[0] && other_plane[1][0];

  logic                prop_valid_d;
  logic                prop_read_d;
  logic                prop_two_d;
  logic                prop_cache_d;
  logic [IDX_BITS-1:0] prop_i0_d;
  logic [IDX_BITS-1:0] prop_i1_d;
  logic [   DEPTH-1:0] prop_v0_d;  // the same positions one-hot, for the AND-OR selects
  logic [   DEPTH-1:0] prop_v1_d;
  logic                prop_valid_q;
  logic                prop_read_q;
  logic                prop_two_q;
  logic                prop_cache_q;
  logic [IDX_BITS-1:0] prop_i0_q;
  logic [IDX_BITS-1:0] prop_i1_q;
  logic [   DEPTH-1:0] prop_v0_q;
  logic [   DEPTH-1:0] prop_v1_q;

  // Merge window count of the head entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_wait_q <= '0;
    end else if ((count_q == '0) || (pick_i && !prop_read_q)) begin
      // The entry at the head left: the next one has its own window. An entry that waited
      // and then let a read go first does not wait again.
      merge_wait_q <= '0;
    end else if (merge_waiting) begin
      merge_wait_q <= merge_wait_q + 1'b1;
    end
  end

  // Read merge window count of the head entry (rm: the entries leaving, below).
  logic [DEPTH-1:0] rm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_q <= '0;
    end else if ((count_q == '0) || rm[0]) begin
      rd_wait_q <= '0;
    end else if (rd_win_open) begin
      rd_wait_q <= rd_wait_q + 1'b1;
    end
  end

  // A continuation keeps the plane count of its chain: a two-plane chain needs the partner,
  // a one-plane chain leaves a partner for later.
  always_comb begin
    prop_read_d  = (elig_rd != '0) && !(chain_slot && chain_two_q && (partner_rd == '0));
    prop_valid_d = prop_read_d || elig_head;
    if (prop_read_d) begin
      prop_v0_d  = elig_rd;
      prop_v1_d  = partner_rd;
      prop_two_d = chain_slot ? chain_two_q : (partner_rd != '0);
    end else begin
      prop_v0_d  = DEPTH'(1);
      prop_v1_d  = DEPTH'(2);
      prop_two_d = chain_slot ? chain_two_q : partner_head;
    end
    prop_i0_d = onehot_idx(prop_v0_d);
    prop_i1_d = onehot_idx(prop_v1_d);
  end

  // The op chains (cache_next) when it starts at the head of an idle die or continues a
  // chain, and the queue holds its continuation right behind it: entry 1 for one plane,
  // entries 2 and 3 (a pair) for two planes, behind a pair at entries 0 and 1. A one-plane
  // op does not chain to an entry 1 that pairs with entry 2: that pair goes two-plane, at
  // the head of a sequence of its own. Nothing else sits between, so a chain passes no
  // queued command. A program chain does not grow while a read is queued (the read would
  // wait for the whole chain: no read preempts a chain).
  always_comb begin
    logic cont_one;
    logic cont_two;
    cont_one = valid[1] && follows(ord[0], ord[1], 1'b0, 1'b0, rd_plane_ok_i) && !other_plane[2][1];
    cont_two = valid[2] && valid[3] && other_plane[3][2] && (prop_i1_d == IDX_BITS'(1)) &&
        follows(ord[0], ord[2], 1'b1, 1'b0, rd_plane_ok_i);
    prop_cache_d = prop_valid_d && (prop_i0_d == IDX_BITS'(0)) && (cam_empty || chain_slot) &&
                   (prop_two_d ? cont_two : cont_one) && (prop_read_d || (is_rd == '0));
  end

  // ---------------------------------------------------------------------------------------
  // The abort search, one cycle after its launch: this queue's own copy of the scheduler's
  // abort register, so that the search of every queue is not one net from one flop.
  logic                abort_q;
  logic [TAG_BITS-1:0] abort_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_launch_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_launch_i) begin
      abort_tag_q <= abort_launch_tag_i;
    end
  end

  // Removal (pick or abort) and the collapsed next queue.
  // ---------------------------------------------------------------------------------------
  logic [DEPTH-1:0] abort_hit;
  logic             removing;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      abort_hit[i] = abort_q && valid[i] && (ent_q[i].key.tag == abort_tag_q);
    end
  end

  always_comb begin
    rm = abort_hit;
    if (pick_i) begin
      rm = rm | prop_v0_q | (prop_v1_q & {DEPTH{prop_two_q}});
    end
  end

  assign removing = (rm != '0);

  // Ageing: a picked read (or pair) adds to the pass count of every queued program or
  // erase older than it. The counts saturate.
  entry_t             ent_aged                                                       [DEPTH];
  logic   [DEPTH-1:0] passed_now;  // passed by the read or pair picked in this cycle

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic [1:0] inc;
      inc = '0;
      if (pick_i && prop_read_q && is_pe[i]) begin
        inc = 2'(CNT_BITS'(i) < CNT_BITS'(prop_i0_q)) +
              2'(prop_two_q && (CNT_BITS'(i) < CNT_BITS'(prop_i1_q)));
      end
      passed_now[i] = (inc != '0);
      ent_aged[i]   = ent_q[i];
      if (32'(ent_q[i].passed) + 32'(inc) > 32'((1 << PASS_BITS) - 1)) begin
        ent_aged[i].passed = '1;
      end else begin
        ent_aged[i].passed = ent_q[i].passed + PASS_BITS'(inc);
      end
    end
  end

  // Entry i moves down by the number of removed entries below it (0, 1 or 2), so new
  // position j takes the first kept entry among j, j+1, j+2 with that distance.
  logic [DEPTH-1:0][1:0] rm_below;
  logic [CNT_BITS-1:0] n_rm;

  always_comb begin
    logic [1:0] acc;
    acc  = '0;
    n_rm = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      rm_below[i] = acc;
      acc         = acc + 2'(rm[i]);
      n_rm        = n_rm + CNT_BITS'(rm[i]);
    end
  end

  // The kept entry that lands at j is unique, so its select is a one-hot AND-OR; a position
  // that no kept entry reaches is past the count and reads zero.
  always_comb begin
    for (int unsigned j = 0; j < DEPTH; j++) begin
      ent_d[j] = '0;
      for (int unsigned k = 0; k <= MAX_RM; k++) begin
        if (j + k < DEPTH) begin
          ent_d[j] = ent_d[j] |
              (ent_aged[(j+k)%DEPTH] &
               {$bits(entry_t) {!rm[(j+k)%DEPTH] && (32'(rm_below[(j+k)%DEPTH]) == k)}});
        end
      end
    end
    count_d = count_q - n_rm;
    if (push) begin
      ent_d[count_d[IDX_BITS-1:0]].key = '{
          tag: push_cmd_i.tag,
          op: push_cmd_i.op,
          block: push_cmd_i.block,
          page: push_cmd_i.page,
          retry: push_cmd_i.retry_idx
      };
      ent_d[count_d[IDX_BITS-1:0]].slot = free_slot;
      ent_d[count_d[IDX_BITS-1:0]].passed = '0;
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      ent_q[i] <= ent_d[i];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Slots, count and proposal registers.
  // ---------------------------------------------------------------------------------------
  logic [DEPTH-1:0] slot_set;
  logic [DEPTH-1:0] slot_clr;

  always_comb begin
    slot_set = '0;
    slot_clr = '0;
    if (push) begin
      slot_set[free_slot] = 1'b1;
    end
    if (slot_free_valid_i) begin
      slot_clr[slot_free_i] = 1'b1;
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (abort_hit[i]) begin
        slot_clr[ent_q[i].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      slot_used_q  <= '0;
      prop_valid_q <= 1'b0;
      prop_read_q  <= 1'b0;
      prop_two_q   <= 1'b0;
      prop_cache_q <= 1'b0;
      prop_i0_q    <= '0;
      prop_i1_q    <= '0;
      prop_v0_q    <= '0;
      prop_v1_q    <= '0;
    end else begin
      count_q      <= count_d;
      slot_used_q  <= (slot_used_q & ~slot_clr) | slot_set;
      // A removal moves entries: the proposal made this cycle names old positions.
      prop_valid_q <= prop_valid_d && !removing;
      prop_read_q  <= prop_read_d;
      prop_two_q   <= prop_two_d;
      prop_cache_q <= prop_cache_d;
      prop_i0_q    <= prop_i0_d;
      prop_i1_q    <= prop_i1_d;
      prop_v0_q    <= prop_v0_d;
      prop_v1_q    <= prop_v1_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Proposal outputs: plane 0 carries the command whose block has bit 0 clear.
  // ---------------------------------------------------------------------------------------
  entry_t e0;
  entry_t e1;
  logic   swap;

  assign e0   = sel_entry(ent_q, prop_v0_q);
  assign e1   = prop_two_q ? sel_entry(ent_q, prop_v1_q) : e0;
  assign swap = prop_two_q && e0.key.block[0];

  function automatic sched_cmd_t to_cmd(input key_t e);
    sched_cmd_t c;
    c           = '0;
    c.tag       = e.tag;
    c.op        = e.op;
    c.die       = DIE_BITS'(DIE);
    c.block     = e.block;
    c.page      = e.page;
    c.retry_idx = e.retry;
    return c;
  endfunction

  assign prop_valid_o   = prop_valid_q;
  assign prop_read_o    = prop_read_q;
  assign prop_two_o     = prop_two_q;
  assign prop_preempt_o = prop_read_q && cam_main_pe && !chain_q && !seq_q;
  assign prop_cache_o   = prop_cache_q;
  assign prop_cmd_o[0]  = to_cmd(swap ? e1.key : e0.key);
  assign prop_cmd_o[1]  = to_cmd(swap ? e0.key : e1.key);
  assign prop_slot_o[0] = swap ? e1.slot : e0.slot;
  assign prop_slot_o[1] = swap ? e0.slot : e1.slot;

  assign ins_valid      = pick_i;
  assign ins_pre        = main_busy;
  assign ins_pe         = (e0.key.op == NOP_PROGRAM) || (e0.key.op == NOP_ERASE);

  // Chain and main-class registers. A pick of a read without retry index or of a program
  // (not a preempting read) opens the chain, a program only while no read is queued; any
  // other pick ends it, and so does an empty CAM without a pick (a continuation that comes
  // later goes as a plain op). A continuation, or an op that announced one, makes the die's
  // operations a cache sequence until the CAM empties.
  logic chain_opens;

  assign chain_opens = !prop_preempt_o && (((e0.key.op == NOP_READ) && (e0.key.retry == '0)) ||
                                           ((e0.key.op == NOP_PROGRAM) && !any_rd));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q      <= 1'b0;
      seq_q        <= 1'b0;
      cache_last_q <= 1'b0;
      chain_two_q  <= 1'b0;
    end else if (pick_i) begin
      chain_q      <= chain_opens;
      // A pick beside an op of the die that is not a preempting read is a continuation.
      seq_q        <= prop_cache_q || (!cam_empty && !prop_preempt_o);
      cache_last_q <= prop_cache_q;
      chain_two_q  <= prop_two_q;
    end else if (cam_empty) begin
      chain_q      <= 1'b0;
      seq_q        <= 1'b0;
      cache_last_q <= 1'b0;
    end else if (chain_q && chain_pg && !cache_last_q && any_rd) begin
      chain_q <= 1'b0;
    end
  end

  // Confirm wait of the sequencer (doc/units/die_sched.rst, "Cache sequences"): a program
  // chain that a queued read, erase or reset, or a head that does not continue it, has
  // stopped gives no continuation, so its program's confirm need not wait. Registered
  // entries and chain state only.
  logic [DEPTH-1:0] is_pg;
  logic             other_queued;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      is_pg[i] = valid[i] && (ent_q[i].key.op == NOP_PROGRAM);
    end
  end

  assign other_queued = (valid & ~is_pg) != '0;
  assign pg_chain_o   = chain_slot && chain_pg && !other_queued && (!valid[0] || head_follows);
  assign pg_queued_o  = (is_pg != '0);

  always_ff @(posedge clk_i) begin
    if (pick_i) begin
      chain_key_q <= '{
          op: e0.key.op,
          block: e0.key.block,
          page: e0.key.page,
          retry: e0.key.retry
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_left_q <= '0;
    end else if (pick_i && !main_busy) begin
      main_left_q <= {prop_two_q, 1'b1};
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (done_valid_i && (done_tag_i == main_tag_q[p])) begin
          main_left_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_i && !main_busy) begin
      main_tag_q <= {prop_cmd_o[1].tag, prop_cmd_o[0].tag};
    end
  end

  // One-plane reads in flight, for the frame credits: the main class and the second class
  // (a preempting read or a continuation) each record at their pick whether they hold a
  // read and follow their planes to the dones, as the CAM does. A class with a read whose
  // plane 0 alone has no done counts (a two-plane read whose plane 1 done came first too).
  logic                     main_rd_q;
  logic [1:0]               pre_left_q;  // planes of the second-class op without a done
  logic [1:0][TAG_BITS-1:0] pre_tag_q;
  logic                     pre_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_rd_q  <= 1'b0;
      pre_left_q <= '0;
      pre_rd_q   <= 1'b0;
    end else begin
      if (pick_i && !main_busy) begin
        main_rd_q <= prop_read_q;
      end
      if (pick_i && main_busy) begin
        pre_left_q <= {prop_two_q, 1'b1};
        pre_rd_q   <= prop_read_q;
      end else begin
        for (int unsigned p = 0; p < 2; p++) begin
          if (done_valid_i && (done_tag_i == pre_tag_q[p])) begin
            pre_left_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_i && main_busy) begin
      pre_tag_q <= {prop_cmd_o[1].tag, prop_cmd_o[0].tag};
    end
  end

  assign rd_one_o = (main_rd_q && (main_left_q == 2'b01)) || (pre_rd_q && (pre_left_q == 2'b01));

  // Abort: the hit entry (at most one; tags are unique).
  always_comb begin
    key_t hit_key;
    hit_key = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      hit_key = hit_key | (ent_q[i].key & {$bits(key_t) {abort_hit[i]}});
    end
    abort_cmd_o = to_cmd(hit_key);
  end
  assign abort_hit_o = (abort_hit != '0);

  // Payload fields of a pushed command live in the channel's payload RAM.
  logic unused_signals;
  assign unused_signals = ^{push_cmd_i, e0.passed, e1.passed};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_pick_only_on_proposal :
  assert property (@(posedge clk_i) pick_i |-> prop_valid_o);
  assert_no_pick_with_abort :
  assert property (@(posedge clk_i) pick_i |-> !abort_q);
  assert_abort_hits_one_entry :
  assert property (@(posedge clk_i) $onehot0(abort_hit));
  assert_free_slot_onehot :
  assert property (@(posedge clk_i) $onehot0(free_first));
  assert_read_candidate_unique :
  assert property (@(posedge clk_i) $onehot0(elig_rd));
  assert_read_partner_unique :
  assert property (@(posedge clk_i) $onehot0(partner_rd));
  assert_proposal_onehot :
  assert property (@(posedge clk_i) prop_valid_q |-> $onehot(
      prop_v0_q
  ) && (!prop_two_q || ($onehot(
      prop_v1_q
  ) && ((prop_v0_q & prop_v1_q) == '0))));
  assert_count_within_depth :
  assert property (@(posedge clk_i) count_q <= CNT_BITS'(DEPTH));
  assert_push_slot_free :
  assert property (@(posedge clk_i) push |-> !slot_used_q[free_slot]);
  assert_freed_slot_in_use :
  assert property (@(posedge clk_i) slot_free_valid_i |-> slot_used_q[slot_free_i]);
  assert_no_read_passes_an_aged_program_or_erase :
  assert property (@(posedge clk_i) (passed_now & pass_full) == '0);
  assert_preempt_beside_pe_only :
  assert property (@(posedge clk_i) (pick_i && prop_preempt_o) |-> (cam_main_pe && !cam_pre_busy));
  assert_pick_into_free_class :
  assert property (@(posedge clk_i) pick_i |-> !cam_full);
  assert_main_class_tracked :
  assert property (@(posedge clk_i) (!cam_empty && !cam_pre_busy) |-> main_busy);
  assert_main_busy_in_cam :
  assert property (@(posedge clk_i) main_busy |-> !cam_empty);
  assert_second_class_tracked :
  assert property (@(posedge clk_i) (pre_left_q != '0) |-> !cam_empty);
  assert_chain_has_continuation :
  assert property (@(posedge clk_i) (pick_i && prop_cache_q) |->
                   (prop_two_q ? (count_q >= CNT_BITS'(4)) : (count_q >= CNT_BITS'(2))));
  assert_no_preempt_in_chain :
  assert property (@(posedge clk_i) (pick_i && (chain_q || seq_q)) |-> !prop_preempt_o);
  // Pairing and cache read steps follow the opcode table: no two-plane read while reads do
  // not pair; without 06h no read continuation announced or offered in another plane than
  // its predecessor's (block bit 0), whose data out would need 06h to name its plane.
  assert_no_two_plane_read_while_pairing_off :
  assert property (@(posedge clk_i) (prop_read_d && prop_two_d) |-> rd_two_ok_i);
  assert_no_two_plane_program_or_erase_while_pairing_off :
  assert property (@(posedge clk_i)
    (prop_valid_d && !prop_read_d && prop_two_d) |->
    (((ent_q[0].key.op == NOP_PROGRAM) && pg_two_ok_i) ||
     ((ent_q[0].key.op == NOP_ERASE) && er_two_ok_i)));
  assert_no_announced_read_step_into_the_other_plane :
  assert property (@(posedge clk_i)
    (prop_read_d && prop_cache_d && !prop_two_d && !rd_plane_ok_i) |->
    (ent_q[0].key.block[0] == ent_q[1].key.block[0]));
  assert_no_offered_read_step_into_the_other_plane :
  assert property (@(posedge clk_i)
    (prop_read_d && chain_slot && !rd_plane_ok_i) |->
    (ent_q[0].key.block[0] == chain_key_q.block[0]));
  assert_no_read_merge_wait_beside_an_op :
  assert property (@(posedge clk_i) rd_waiting |-> (cam_empty && (count_q == CNT_BITS'(1))));
`endif

endmodule
