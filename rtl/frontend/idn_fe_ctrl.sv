// idn_fe_ctrl: descriptor validation and command dispatch. A staged descriptor is
// registered (cycle 1), checked (cycles 2 and 3: opcode, die/block/page range, t range,
// mask, scatter list, XOR fields) and decided (cycle 4) in the specified order, first
// failure wins,
// with the tag-busy check made in the deciding cycle against the live busy vector. A failed
// descriptor leaves as a completion at once and reaches no other unit, and so does a valid
// one whose tag has an abort pending (ST_ABORTED; abort_apply_o clears it). An accepted one
// writes its static fields into the tag table, marks the tag busy and posts EVT_INIT
// (the tag table schedules reads, erases and resets from there). A program's tag is then
// parked in the program issue unit (idn_fe_prog) in the cycle its EVT_INIT leaves, so
// that its data jobs start only after EVT_INIT has entered the tag table's queue; a
// program is decided only while the issue unit has room to park it (one per tag), a reset
// only while no other reset of its die is pending (rst_pend_i). A descriptor whose header
// word (the one with the tag) had an uncorrectable error in the descriptor buffer is
// dropped (drop_o, with its ring and index); one whose scatter word had one completes
// ST_CTRL_ECC, ahead of every check.
// Throughput: one descriptor every four cycles; none is taken while halt_i (fail-stop).
// Handshakes: valid/ready on the output registers; prog_valid_o is a one-cycle event
// sent only while prog_room_i.
module idn_fe_ctrl #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   fe_stage_t  = logic,
    parameter  type                   fe_evt_t    = logic,
    parameter  type                   fe_static_t = logic,
    localparam int unsigned           TAG_W       = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           DIE_W       = idn_cfg_pkg::die_bits(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    // Staged descriptors from the fetch unit
    input logic stage_valid_i,
    output logic stage_ready_o,
    input fe_stage_t stage_i,
    input logic stage_hdr_err_i,  // header word untrusted
    input logic stage_seg_err_i,  // scatter word untrusted
    // Fail-stop: no staged descriptor is taken (the one being decided still is)
    input logic halt_i,
    // Tag state
    input logic [CFG.num_tags-1:0] busy_i,
    input logic [CFG.num_tags-1:0] abort_pend_i,
    // Per die: a reset accepted and not yet linked (idn_fe_order); a second one waits
    input logic [idn_cfg_pkg::num_dies(CFG)-1:0] rst_pend_i,
    output logic abort_apply_o,
    output logic accept_o,
    output logic [TAG_W-1:0] accept_tag_o,
    output fe_static_t accept_static_o,
    // Events into the tag table (EVT_INIT, EVT_ISSUED)
    output logic evt_valid_o,
    input logic evt_ready_i,
    output fe_evt_t evt_o,
    // Completions of failed descriptors
    output logic cpl_valid_o,
    input logic cpl_ready_i,
    output idn_enc_pkg::cpl_t cpl_o,
    // A failed descriptor's completion queued for a tag not in flight (one-cycle event)
    output logic cpl_queued_o,
    output logic [TAG_W-1:0] cpl_queued_tag_o,
    // Descriptors dropped for an untrusted header word (one-cycle event)
    output logic drop_o,
    output logic [1:0] drop_ring_o,
    output logic [idn_cfg_pkg::RING_IDX_BITS-1:0] drop_index_o,
    // Accepted programs into the program issue unit
    output logic prog_valid_o,
    output logic [TAG_W-1:0] prog_tag_o,
    output logic [DIE_W-1:0] prog_die_o,
    input logic prog_room_i,
    // Status
    output logic idle_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned NT = CFG.num_tags;
  localparam int unsigned ND = idn_cfg_pkg::num_dies(CFG);
  localparam int unsigned NB = CFG.blocks_per_die;
  localparam int unsigned NP = CFG.pages_per_block;
  localparam int unsigned PS = CFG.page_sectors;
  localparam int unsigned BLK_W = idn_cfg_pkg::block_bits(CFG);
  localparam int unsigned PG_W = idn_cfg_pkg::page_bits(CFG);
  localparam int unsigned CNT_W = idn_cfg_pkg::clog2_min1(PS + 1);
  localparam int unsigned T_MIN = CFG.t_min;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned NSEG = idn_cfg_pkg::SG_SEGMENTS;
  localparam int unsigned SEG_MAX = idn_cfg_pkg::SEG_MAX_GRAN;
  localparam int unsigned SEC_GRAN = CFG.sector_bytes / idn_cfg_pkg::GRANULE_BYTES;
  localparam int unsigned SLOT_GRAN = idn_cfg_pkg::slot_bytes(CFG) / idn_cfg_pkg::GRANULE_BYTES;
  // Host metadata of a sector: its meta_bytes padded to one granule.
  localparam int unsigned META_GRAN = 1;
  localparam int unsigned SUM_W = 10;  // eight segments of at most 64 granules
  localparam int unsigned SEGLEN_W = 7;  // 1 .. 64 granules
  // Granule index within a 4 KiB page: the low bits of a granule address.
  localparam int unsigned PAGE_GRAN_BITS = $clog2(SEG_MAX);
  localparam int unsigned MASK_BITS = 16;  // descriptor mask field

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_ctrl: invalid configuration");
  end
  if (NSEG != 8) begin : gen_seg_check
    $error("idn_fe_ctrl: the scatter length tree adds eight segments");
  end
  if ($bits(fe_stage_t) <= 1) begin : gen_stage_check
    $error("idn_fe_ctrl: fe_stage_t not overridden");
  end
  if ($bits(fe_evt_t) <= 1) begin : gen_evt_check
    $error("idn_fe_ctrl: fe_evt_t not overridden");
  end
  if ($bits(fe_static_t) <= 1) begin : gen_static_check
    $error("idn_fe_ctrl: fe_static_t not overridden");
  end

  typedef enum logic [1:0] {
    S_IDLE,   // waiting for a staged descriptor
    S_CHECK,  // range, t, mask and scatter segment checks
    S_SUM,    // scatter length sum
    S_DECIDE  // tag busy check, completion or acceptance
  } state_e;

  state_e                   state_q;
  state_e                   state_d;
  fe_stage_t                staged_q;
  logic                     hdr_err_q;
  logic                     seg_err_q;
  desc_t                    desc;

  // Check results, registered in S_CHECK
  logic                     op_bad_q;
  logic                     tag_oor_q;
  logic                     addr_bad_q;
  logic                     t_bad_q;
  logic                     mask_bad_q;
  logic                     sgl_bad_q;
  logic                     xor_bad_q;
  logic      [   CNT_W-1:0] nsec_q;
  logic                     op_bad;
  logic                     tag_oor;
  logic                     addr_bad;
  logic                     t_bad;
  logic                     mask_bad;
  logic                     sgl_bad;
  logic                     xor_bad;
  logic      [   CNT_W-1:0] nsec;
  logic                     has_data;
  logic                     has_data_q;
  logic      [SEGLEN_W-1:0] seg_len       [NSEG];
  logic      [SEGLEN_W-1:0] seg_len_q     [NSEG];
  logic                     seg_cross;
  logic                     seg_cross_q;
  logic                     seg_cnt_bad;
  logic                     seg_cnt_bad_q;
  logic      [   SUM_W-1:0] need;
  logic      [   SUM_W-1:0] need_q;
  logic      [   SUM_W-1:0] seg_sum;
  nand_op_e                 nop;

  // Decision
  logic      [         7:0] dec_status;
  logic                     tag_busy;
  logic                     dec_fire;
  logic                     dec_ok;
  logic                     cpl_load;

  // Program parking
  logic                     prog_pend_q;
  logic      [   TAG_W-1:0] prog_tag_q;
  logic      [   DIE_W-1:0] prog_die_q;
  logic                     prog_free;
  logic                     rst_free;

  // Output registers
  logic                     evt_valid_q;
  fe_evt_t                  evt_q;
  logic                     cpl_valid_q;
  cpl_t                     cpl_q;
  logic                     evt_free;
  logic                     cpl_free;

  assign desc = staged_q.desc;

  // ---------------------------------------------------------------------------------------
  // Checks (S_CHECK)
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_op
    op_bad = 1'b0;
    nop    = NOP_READ;
    unique case (desc.opcode)
      DESC_OP_READ:    nop = NOP_READ;
      DESC_OP_PROGRAM: nop = NOP_PROGRAM;
      DESC_OP_ERASE:   nop = NOP_ERASE;
      DESC_OP_RESET:   nop = NOP_RESET;
      default:         op_bad = 1'b1;
    endcase
  end

  assign has_data = (nop == NOP_READ) || (nop == NOP_PROGRAM);
  assign tag_oor  = (32'(desc.tag) >= NT);

  always_comb begin : proc_addr
    addr_bad = (32'(desc.die) >= ND);
    if (nop != NOP_RESET) begin
      addr_bad = addr_bad || (32'(desc.block) >= NB) || (32'(desc.page) >= NP);
    end
  end

  // XOR parity fields: the stripe add of a program and the automatic rebuild of a read are
  // not built, so any non-zero field is refused (for every opcode) rather than ignored,
  // which would let firmware believe a page is protected.
  assign xor_bad = (desc.rsvd2 != '0);

  assign t_bad   = has_data && !desc.raw && ((32'(desc.t) < T_MIN) || (32'(desc.t) > T_MAX));

  always_comb begin : proc_mask
    logic [MASK_BITS-1:0] outside;
    outside = desc.sector_mask & ~MASK_BITS'((1 << PS) - 1);
    mask_bad = has_data && ((desc.sector_mask == '0) || (outside != '0) ||
                            ((nop == NOP_PROGRAM) && (desc.sector_mask[PS-1:0] != '1)));
  end

  always_comb begin : proc_nsec
    nsec = '0;
    for (int unsigned s = 0; s < PS; s++) begin
      nsec = nsec + CNT_W'(desc.sector_mask[s]);
    end
  end

  // Scatter list: 1..8 segments, none crossing 4 KiB, lengths summing to the data size.
  // S_CHECK registers the used segment lengths and the per-segment checks; S_SUM adds
  // the lengths in a balanced tree and compares them with the command's data size.
  always_comb begin : proc_sgl_seg
    logic [SEGLEN_W-1:0] len;
    seg_cross = 1'b0;
    for (int unsigned i = 0; i < NSEG; i++) begin
      len = (desc.seg[i].len_gran == '0) ? SEGLEN_W'(SEG_MAX) : SEGLEN_W'(desc.seg[i].len_gran);
      seg_len[i] = '0;
      if (32'(desc.seg_count) > i) begin
        seg_len[i] = len;
        if ((SEGLEN_W'(desc.seg[i].addr_gran[PAGE_GRAN_BITS-1:0]) + len) > SEGLEN_W'(SEG_MAX)) begin
          seg_cross = 1'b1;
        end
      end
    end
    seg_cnt_bad = (desc.seg_count == '0) || (32'(desc.seg_count) > NSEG);
    // Host metadata (not for raw commands): one granule per sector after the data.
    need = desc.raw ? SUM_W'(nsec * SLOT_GRAN) :
           desc.meta_en ? SUM_W'(nsec * (SEC_GRAN + META_GRAN)) : SUM_W'(nsec * SEC_GRAN);
  end

  always_ff @(posedge clk_i) begin
    if (state_q == S_CHECK) begin
      seg_len_q     <= seg_len;
      seg_cross_q   <= seg_cross;
      seg_cnt_bad_q <= seg_cnt_bad;
      need_q        <= need;
      has_data_q    <= has_data;
    end
  end

  always_comb begin : proc_sgl_sum
    logic [SUM_W-1:0] pair[NSEG/2];
    logic [SUM_W-1:0] quad[NSEG/4];
    for (int unsigned i = 0; i < NSEG / 2; i++) begin
      pair[i] = SUM_W'(seg_len_q[2*i]) + SUM_W'(seg_len_q[2*i+1]);
    end
    for (int unsigned i = 0; i < NSEG / 4; i++) begin
      quad[i] = pair[2*i] + pair[2*i+1];
    end
    seg_sum = quad[0] + quad[1];
    sgl_bad = has_data_q && (seg_cnt_bad_q || seg_cross_q || (seg_sum != need_q));
  end

  always_ff @(posedge clk_i) begin
    if (state_q == S_SUM) begin
      sgl_bad_q <= sgl_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == S_CHECK) begin
      op_bad_q   <= op_bad;
      tag_oor_q  <= tag_oor;
      addr_bad_q <= addr_bad;
      t_bad_q    <= t_bad;
      mask_bad_q <= mask_bad;
      xor_bad_q  <= xor_bad;
      nsec_q     <= nsec;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Decision (S_DECIDE): first failure wins, tag busy from the live vector.
  // ---------------------------------------------------------------------------------------
  assign tag_busy = tag_oor_q || busy_i[TAG_W'(desc.tag)];

  always_comb begin : proc_status
    dec_status = ST_SUCCESS;
    if (seg_err_q) begin
      // The scatter list cannot be trusted: no check of it means anything.
      dec_status = ST_CTRL_ECC;
    end else if (op_bad_q) begin
      dec_status = ST_BAD_OPCODE;
    end else if (tag_busy) begin
      dec_status = ST_TAG_BUSY;
    end else if (addr_bad_q) begin
      dec_status = ST_BAD_ADDRESS;
    end else if (t_bad_q) begin
      dec_status = ST_BAD_T;
    end else if (mask_bad_q) begin
      dec_status = ST_BAD_MASK;
    end else if (sgl_bad_q) begin
      dec_status = ST_BAD_SGL;
    end else if (xor_bad_q) begin
      dec_status = ST_XOR_ERROR;
    end else if (abort_pend_i[TAG_W'(desc.tag)]) begin
      // An abort held for the tag before its descriptor came: never reaches the die.
      dec_status = ST_ABORTED;
    end
  end

  assign dec_ok = (dec_status == ST_SUCCESS);
  assign evt_free = !evt_valid_q || evt_ready_i;
  assign cpl_free = !cpl_valid_q || cpl_ready_i;
  // A program is decided only while the issue unit can park it; until its EVT_INIT
  // leaves, no other descriptor is decided, so that room stays.
  assign prog_free = (nop != NOP_PROGRAM) || prog_room_i;
  // A reset is accepted only while no other reset of its die waits for its link: the
  // block order keeps one pending reset per die. The wait ends when the older commands of
  // the die are linked, which needs nothing from this unit.
  assign rst_free = (nop != NOP_RESET) || !rst_pend_i[DIE_W'(desc.die)];
  assign dec_fire     = (state_q == S_DECIDE) &&
                        (hdr_err_q || (dec_ok ? (evt_free && prog_free && rst_free) : cpl_free));

  assign accept_o = dec_fire && dec_ok && !hdr_err_q;
  assign accept_tag_o = TAG_W'(desc.tag);

  always_comb begin : proc_static
    accept_static_o             = '0;
    accept_static_o.sg          = desc.seg;
    accept_static_o.user_meta   = desc.user_meta;
    accept_static_o.die         = DIE_W'(desc.die);
    accept_static_o.block       = BLK_W'(desc.block);
    accept_static_o.page        = PG_W'(desc.page);
    accept_static_o.mask        = desc.sector_mask[PS-1:0];
    accept_static_o.t           = desc.t;
    accept_static_o.raw         = desc.raw;
    accept_static_o.meta_en     = desc.meta_en && !desc.raw;
    accept_static_o.op          = nop;
    accept_static_o.retry_max   = desc.retry_max;
    accept_static_o.retry_first = desc.retry_first;
    accept_static_o.ring        = staged_q.ring;
    accept_static_o.desc_index  = staged_q.index;
  end

  // The pending abort is used up by the descriptor completed ST_ABORTED.
  always_comb begin : proc_abort_apply
    abort_apply_o = dec_fire && !hdr_err_q && (dec_status == ST_ABORTED);
  end

  // ---------------------------------------------------------------------------------------
  // Program parking: the program is handed over in the cycle its EVT_INIT leaves.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_pend_q <= 1'b0;
    end else if (accept_o) begin
      prog_pend_q <= (nop == NOP_PROGRAM);
    end else if (evt_valid_q && evt_ready_i) begin
      prog_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_o && (nop == NOP_PROGRAM)) begin
      prog_tag_q <= TAG_W'(desc.tag);
      prog_die_q <= DIE_W'(desc.die);
    end
  end

  assign prog_valid_o = prog_pend_q && evt_valid_q && evt_ready_i;
  assign prog_tag_o   = prog_tag_q;
  assign prog_die_o   = prog_die_q;

  // ---------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_state
    state_d = state_q;
    unique case (state_q)
      S_IDLE: begin
        if (stage_valid_i && !halt_i) begin
          state_d = S_CHECK;
        end
      end
      S_CHECK: begin
        state_d = S_SUM;
      end
      S_SUM: begin
        state_d = S_DECIDE;
      end
      S_DECIDE: begin
        if (dec_fire) begin
          state_d = S_IDLE;
        end
      end
      default: begin
        state_d = S_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign stage_ready_o = (state_q == S_IDLE) && !halt_i;

  always_ff @(posedge clk_i) begin
    if (stage_valid_i && stage_ready_o) begin
      staged_q  <= stage_i;
      hdr_err_q <= stage_hdr_err_i;
      seg_err_q <= stage_seg_err_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      if (accept_o) begin
        evt_valid_q <= 1'b1;
      end else if (evt_ready_i) begin
        evt_valid_q <= 1'b0;
      end
      if (cpl_load) begin
        cpl_valid_q <= 1'b1;
      end else if (cpl_ready_i) begin
        cpl_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_o) begin
      evt_q       <= '0;
      evt_q.kind  <= EVT_INIT;
      evt_q.tag   <= TAG_W'(desc.tag);
      // The operation, for the flow's own copy in the progress record.
      evt_q.code  <= 3'(nop);
      // Erase and reset expect no sector result, whatever their descriptor's mask holds.
      evt_q.count <= (nop == NOP_PROGRAM) ? CNT_W'(PS) : (has_data ? nsec_q : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_load) begin
      cpl_q            <= '0;
      cpl_q.tag        <= desc.tag;
      cpl_q.status     <= dec_status;
      cpl_q.xor_info   <= (dec_status == ST_XOR_ERROR) ? 5'(XE_BAD_FIELDS) : 5'(XE_NONE);
      cpl_q.ring       <= staged_q.ring;
      cpl_q.desc_index <= staged_q.index;
    end
  end

  // A failed descriptor completes; a dropped one (untrusted tag) completes nothing.
  assign cpl_load         = dec_fire && !dec_ok && !hdr_err_q;
  assign cpl_queued_o     = cpl_load && !tag_busy;
  assign cpl_queued_tag_o = TAG_W'(desc.tag);
  assign drop_o           = dec_fire && hdr_err_q;
  assign drop_ring_o      = staged_q.ring;
  assign drop_index_o     = staged_q.index;

  assign evt_valid_o      = evt_valid_q;
  assign evt_o            = evt_q;
  assign cpl_valid_o      = cpl_valid_q;
  assign cpl_o            = cpl_q;
  assign idle_o           = (state_q == S_IDLE) && !evt_valid_q && !cpl_valid_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_evt_valid_held :
  assert property (@(posedge clk_i) (evt_valid_o && !evt_ready_i) |=> (evt_valid_o && $stable(
      evt_o
  )));
  assert_cpl_valid_held :
  assert property (@(posedge clk_i) (cpl_valid_o && !cpl_ready_i) |=> (cpl_valid_o && $stable(
      cpl_o
  )));
  assert_program_parked_with_room :
  assert property (@(posedge clk_i) prog_valid_o |-> prog_room_i);
  assert_xor_refusal_names_its_cause :
  assert property (@(posedge clk_i)
    (cpl_valid_o && (cpl_o.status == ST_XOR_ERROR)) |-> (cpl_o.xor_info == 5'(XE_BAD_FIELDS)));
  assert_accepted_without_xor_fields :
  assert property (@(posedge clk_i) accept_o |-> (desc.rsvd2 == '0));
  assert_dropped_descriptor_goes_nowhere :
  assert property (@(posedge clk_i) drop_o |-> !(accept_o || cpl_load || abort_apply_o));
  assert_accepted_tag_was_free :
  assert property (@(posedge clk_i) accept_o |-> !busy_i[accept_tag_o]);
`endif

endmodule
