// idn_fe_tagtab_props: proof wrapper of idn_fe_tagtab (the front end's tag table) in the
// boot configuration with NUM_TAGS tags. The static fields and the progress are opaque to
// the table (it stores and returns them), so they are small structs here. Keeps a
// reference model of the tags in flight (set by acceptance, cleared by release), of the
// abort and AXI-error stop bits, and of one watched tag's last written static fields and
// progress, and checks the allocation and release contract of the front end's unit
// document: busy_o is exactly the set of tags accepted and not yet released, so a tag is
// given out and returned exactly once, except a tag whose record was lost (upd_lost_o at
// its event), which stays busy and held until reset, its events no longer live; an abort marks a tag in flight, or the command
// accepted with it in the same cycle, and is otherwise held as pending for its tag until
// applied (abort_pend_o), answered by abort_miss_o only when its tag's abort is already
// pending; stop_o is the abort or AXI-error bit of the tag's current command, set at
// acceptance only by an abort in that cycle; every event taken from a source reaches the
// update stage once, in the cycle after it is taken (none lost, none duplicated); the
// update stage presents the watched tag's latest progress (the write-back of the event
// just before included) and the static fields written at its acceptance.
// Assumed (the rules that idn_fe_tagtab itself asserts on its users): acceptance only of a
// tag not in flight and without a pending abort, a pending abort applied only to its tag
// and not in a cycle of acceptance, release only of a tag in flight and never of the tag
// accepted in the same cycle; the event sources keep valid and the event until ready.
// Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise the
// same properties are concurrent SVA for Verilator.
// The boot configuration with the tag count of the proof.
function automatic idn_cfg_pkg::idn_cfg_t tagtab_cfg(input int unsigned tags);
  tagtab_cfg          = idn_cfg_pkg::CFG_BOOT;
  tagtab_cfg.num_tags = tags;
endfunction

module idn_fe_tagtab_props #(
    parameter  int unsigned           NUM_TAGS = 4,
    localparam idn_cfg_pkg::idn_cfg_t CFG      = tagtab_cfg(NUM_TAGS),
    localparam int unsigned           TAG_W    = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           NSRC     = idn_fe_pkg::NUM_SRC,
    localparam int unsigned           NKIND    = idn_fe_pkg::NUM_EVT_KINDS,
    localparam int unsigned           DATA_W   = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Event sources: kind, tag and a payload per source
    input  logic [    NSRC-1:0]             src_valid_i,
    output logic [    NSRC-1:0]             src_ready_o,
    input  logic [    NSRC-1:0][       2:0] src_kind_i,
    input  logic [    NSRC-1:0][ TAG_W-1:0] src_tag_i,
    input  logic [    NSRC-1:0][DATA_W-1:0] src_data_i,
    input  logic [   NKIND-1:0]             room_i,
    // Acceptance and abort
    input  logic                            accept_i,
    input  logic [   TAG_W-1:0]             accept_tag_i,
    input  logic [  DATA_W-1:0]             accept_static_i,
    input  logic                            abort_i,
    input  logic [   TAG_W-1:0]             abort_tag_i,
    input  logic                            abort_apply_i,
    // Update stage
    output logic                            upd_valid_o,
    output logic [   TAG_W-1:0]             upd_tag_o,
    input  logic [  DATA_W-1:0]             upd_prog_i,
    input  logic                            upd_release_i,
    input  logic                            upd_axi_err_i,
    // Tag state
    output logic [NUM_TAGS-1:0]             busy_o,
    output logic [NUM_TAGS-1:0]             stop_o,
    output logic [NUM_TAGS-1:0]             abort_pend_o,
    output logic                            abort_miss_o,
    // The watched tag (any constant in the proof)
    input  logic [   TAG_W-1:0]             watch_i
);

  typedef struct packed {
    idn_fe_pkg::fe_evt_e kind;
    logic [TAG_W-1:0]    tag;
    logic [DATA_W-1:0]   data;
  } evt_t;
  typedef struct packed {
    logic [DATA_W-1:0] fields;
    logic              marker;
  } static_t;
  typedef struct packed {
    logic [DATA_W-1:0] progress;
    logic              marker;
  } prog_t;

  evt_t                   src_evt       [NSRC];
  static_t                accept_static;
  prog_t                  upd_prog_wr;
  evt_t                   upd_evt;
  static_t                upd_static;
  prog_t                  upd_prog;
  logic                   upd_busy;
  logic                   upd_abort;
  logic                   upd_ecc;
  logic    [NUM_TAGS-1:0] ecc_stop;
  logic                   st_rd_err;
  logic    [         2:0] fix_cnt;
  logic                   upd_lost;
  logic                   ecc_err;
  logic                   unused_ecc;

  for (genvar s = 0; s < NSRC; s++) begin : gen_src
    assign src_evt[s] = '{
            kind: idn_fe_pkg::fe_evt_e'(src_kind_i[s]),
            tag: src_tag_i[s],
            data: src_data_i[s]
        };
  end

  // The marker bit shows that a value came from a write, not from the RAM's start state.
  assign accept_static = '{fields: accept_static_i, marker: 1'b1};
  assign upd_prog_wr   = '{progress: upd_prog_i, marker: 1'b1};

  idn_fe_tagtab #(
      .CFG        (CFG),
      .fe_evt_t   (evt_t),
      .fe_static_t(static_t),
      .fe_prog_t  (prog_t),
      .CPL_W      (1)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .src_valid_i    (src_valid_i),
      .src_ready_o    (src_ready_o),
      .src_evt_i      (src_evt),
      .room_i         (room_i),
      .accept_i       (accept_i),
      .accept_tag_i   (accept_tag_i),
      .accept_static_i(accept_static),
      .abort_i        (abort_i),
      .abort_tag_i    (abort_tag_i),
      .abort_apply_i  (abort_apply_i),
      .upd_valid_o    (upd_valid_o),
      .upd_evt_o      (upd_evt),
      .upd_static_o   (upd_static),
      .upd_prog_o     (upd_prog),
      .upd_busy_o     (upd_busy),
      .upd_abort_o    (upd_abort),
      .upd_ecc_o      (upd_ecc),
      .upd_lost_o     (upd_lost),
      .upd_prog_i     (upd_prog_wr),
      .upd_release_i  (upd_release_i),
      .upd_axi_err_i  (upd_axi_err_i),
      .busy_o         (busy_o),
      .stop_o         (stop_o),
      .abort_pend_o   (abort_pend_o),
      .ecc_stop_o     (ecc_stop),
      .abort_miss_o   (abort_miss_o),
      .st_rd_err_o    (st_rd_err),
      .fix_cnt_o      (fix_cnt),
      .ecc_err_o      (ecc_err)
  );

  assign upd_tag_o  = upd_evt.tag;

  // The command-memory check outputs are not part of this proof (the stored words are
  // never corrupted here), and the second copies are checked only through the values the
  // update stage presents.
  assign unused_ecc = ^{ecc_stop, st_rd_err, fix_cnt, ecc_err, upd_ecc};

  // The table passes the event's kind and payload through; the model needs only its tag.
  logic unused_upd_evt;
  assign unused_upd_evt = ^{upd_evt.kind, upd_evt.data};

  // ------------------------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------------------------
  localparam int unsigned CNT_W = 4;

  logic [NUM_TAGS-1:0] busy_q;
  logic [NUM_TAGS-1:0] abort_q;
  logic [NUM_TAGS-1:0] pend_q;
  logic [NUM_TAGS-1:0] axi_err_q;
  logic [NUM_TAGS-1:0] apply_onehot;
  logic                abort_with_accept;
  logic                abort_held;
  logic [NUM_TAGS-1:0] accept_onehot;
  logic [NUM_TAGS-1:0] release_onehot;
  logic [NUM_TAGS-1:0] lost_onehot;
  logic [NUM_TAGS-1:0] hold_q;
  logic [NUM_TAGS-1:0] abort_onehot;
  logic [NUM_TAGS-1:0] axi_err_onehot;
  logic                tag_release;
  logic [    NSRC-1:0] src_fire;
  logic [   CNT_W-1:0] fires;
  logic [   CNT_W-1:0] pending_q;
  logic [   CNT_W-1:0] pending_d;
  logic [    NSRC-1:0] held_q;
  evt_t                held_evt_q        [NSRC];
  logic                prog_known_q;
  logic [  DATA_W-1:0] prog_last_q;
  logic                static_known_q;
  logic [  DATA_W-1:0] static_last_q;
  logic                static_known_rd_q;
  logic [  DATA_W-1:0] static_last_rd_q;

  assign tag_release = upd_valid_o && upd_release_i;

  for (genvar i = 0; i < NUM_TAGS; i++) begin : gen_onehot
    assign accept_onehot[i]  = accept_i && (accept_tag_i == TAG_W'(i));
    assign release_onehot[i] = tag_release && (upd_evt.tag == TAG_W'(i));
    assign lost_onehot[i]    = upd_valid_o && upd_lost && (upd_evt.tag == TAG_W'(i));
    assign abort_onehot[i]   = abort_i && (abort_tag_i == TAG_W'(i));
    assign apply_onehot[i]   = abort_apply_i && (accept_tag_i == TAG_W'(i));
    assign axi_err_onehot[i] = upd_valid_o && upd_axi_err_i && (upd_evt.tag == TAG_W'(i));
  end

  // An abort in the cycle its tag is accepted marks the new command; an abort of a tag
  // neither in flight nor being accepted is held.
  assign abort_with_accept = abort_i && accept_i && (abort_tag_i == accept_tag_i);
  assign abort_held = abort_i && !busy_q[abort_tag_i] && !abort_with_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      abort_q   <= '0;
      pend_q    <= '0;
      axi_err_q <= '0;
      hold_q    <= '0;
    end else begin
      // A lost record's release keeps its tag busy, held until reset.
      busy_q <= (busy_q | accept_onehot) & ~(release_onehot & ~lost_onehot);
      hold_q <= hold_q | lost_onehot;
      abort_q   <= (abort_q & ~accept_onehot) | (abort_onehot & busy_q & ~accept_onehot) |
                   (abort_onehot & accept_onehot);
      pend_q <= (pend_q | (abort_held ? abort_onehot : '0)) & ~apply_onehot;
      axi_err_q <= (axi_err_q & ~accept_onehot) | axi_err_onehot;
    end
  end

  // Events: every source handshake adds one pending event, every update-stage cycle
  // takes one. The source queues hold at most two events each.
  assign src_fire = src_valid_i & src_ready_o;
  always_comb begin
    fires = '0;
    for (int unsigned s = 0; s < NSRC; s++) begin
      fires = fires + CNT_W'(src_fire[s]);
    end
  end
  assign pending_d = pending_q + fires - CNT_W'(upd_valid_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      held_q    <= '0;
    end else begin
      pending_q <= pending_d;
      held_q    <= src_valid_i & ~src_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NSRC; s++) begin
      held_evt_q[s] <= src_evt[s];
    end
  end

  // The watched tag: its last written progress and static fields; the static fields as
  // the RAM returns them (a read in the cycle of a write returns the old value).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_known_q      <= 1'b0;
      static_known_q    <= 1'b0;
      static_known_rd_q <= 1'b0;
    end else begin
      if (upd_valid_o && (upd_evt.tag == watch_i)) begin
        prog_known_q <= 1'b1;
      end
      if (accept_i && (accept_tag_i == watch_i)) begin
        static_known_q <= 1'b1;
      end
      static_known_rd_q <= static_known_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_o && (upd_evt.tag == watch_i)) begin
      prog_last_q <= upd_prog_i;
    end
    if (accept_i && (accept_tag_i == watch_i)) begin
      static_last_q <= accept_static_i;
    end
    static_last_rd_q <= static_last_q;
  end

  logic stable_ok;
  logic busy_ok;
  logic stop_ok;
  logic miss_ok;
  logic pend_ok;
  logic upd_state_ok;
  logic prog_ok;
  logic static_ok;
  logic pending_ok;

  always_comb begin
    stable_ok = 1'b1;
    for (int unsigned s = 0; s < NSRC; s++) begin
      if (held_q[s]) begin
        stable_ok &= src_valid_i[s] && (src_evt[s] == held_evt_q[s]);
      end
    end
  end

  assign busy_ok = (busy_o == busy_q);
  assign stop_ok = (stop_o == (abort_q | axi_err_q));
  assign miss_ok = (abort_miss_o == (abort_held && pend_q[abort_tag_i]));
  assign pend_ok = (abort_pend_o == pend_q);
  assign upd_state_ok = !upd_valid_o ||
                        ((upd_busy == (busy_q[upd_evt.tag] && !hold_q[upd_evt.tag])) &&
                         (upd_abort == abort_q[upd_evt.tag]));
  assign prog_ok = !(upd_valid_o && (upd_evt.tag == watch_i) && prog_known_q) ||
                   ((upd_prog.progress == prog_last_q) && upd_prog.marker);
  assign static_ok = !(upd_valid_o && (upd_evt.tag == watch_i) && static_known_rd_q) ||
                     ((upd_static.fields == static_last_rd_q) && upd_static.marker);
  assign pending_ok = (pending_q <= CNT_W'(2 * NSRC + 1)) && (!upd_valid_o || (pending_q != '0));

  logic src_tags_ok;
  logic accept_free;
  logic apply_pending;
  logic release_busy;
  logic release_not_accepted;

  always_comb begin
    src_tags_ok = 1'b1;
    for (int unsigned s = 0; s < NSRC; s++) begin
      src_tags_ok &= (32'(src_tag_i[s]) < NUM_TAGS);
    end
  end

  assign accept_free = !accept_i || (!busy_q[accept_tag_i] && !pend_q[accept_tag_i]);
  assign apply_pending = !abort_apply_i || (!accept_i && pend_q[accept_tag_i]);
  // The flow releases only a tag in flight for it: busy and not held.
  assign release_busy = !tag_release || (busy_q[upd_evt.tag] && !hold_q[upd_evt.tag]);
  assign release_not_accepted = !(tag_release && accept_i) || (accept_tag_i != upd_evt.tag);

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The watched tag is any tag, the same in every cycle of a trace.
  logic [TAG_W-1:0] watch_q;
  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end else begin
      assume_watch_constant : assume (watch_i == watch_q);
    end
    assume_watch_is_a_tag : assume (32'(watch_i) < NUM_TAGS);
    assume_accept_tag_is_a_tag : assume (32'(accept_tag_i) < NUM_TAGS);
    assume_abort_tag_is_a_tag : assume (32'(abort_tag_i) < NUM_TAGS);
    assume_event_tags_are_tags : assume (src_tags_ok);
    if (rst_ni && !init_q) begin
      assume_accept_only_free_tag : assume (accept_free);
      assume_apply_only_pending_abort : assume (apply_pending);
      assume_release_only_busy_tag : assume (release_busy);
      assume_no_release_of_accepted_tag : assume (release_not_accepted);
      assume_source_held_until_ready : assume (stable_ok);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert_busy_is_accepted_not_released : assert (busy_ok);
      assert_stop_is_abort_or_axi_error : assert (stop_ok);
      assert_abort_miss_only_when_pending : assert (miss_ok);
      assert_pending_is_held_abort : assert (pend_ok);
      assert_update_sees_tag_state : assert (upd_state_ok);
      assert_update_sees_latest_progress : assert (prog_ok);
      assert_update_sees_static_fields : assert (static_ok);
      assert_events_taken_once : assert (pending_ok);
    end
  end

  // Reachability (cover task).
  always_comb begin
    if (rst_ni && !init_q) begin
      cover_release_of_watched_tag :
      cover (tag_release && (upd_evt.tag == watch_i) && prog_known_q);
      cover_back_to_back_same_tag :
      cover (upd_valid_o && (upd_evt.tag == watch_i) && prog_known_q && static_known_rd_q);
      cover_all_tags_busy : cover (&busy_q);
      cover_abort_miss : cover (abort_miss_o);
      cover_abort_applied : cover (abort_apply_i && (accept_tag_i == watch_i));
      cover_abort_with_accept : cover (abort_with_accept);
      cover_stop_set : cover (stop_o != '0);
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_accept_only_free_tag :
  assume property (@(posedge clk_i) accept_free);
  assume_apply_only_pending_abort :
  assume property (@(posedge clk_i) apply_pending);
  assume_release_only_busy_tag :
  assume property (@(posedge clk_i) release_busy);
  assume_no_release_of_accepted_tag :
  assume property (@(posedge clk_i) release_not_accepted);
  assume_source_held_until_ready :
  assume property (@(posedge clk_i) stable_ok);
  assume_watch_constant :
  assume property (@(posedge clk_i) ##1 $stable(watch_i));

  assert_busy_is_accepted_not_released :
  assert property (@(posedge clk_i) busy_ok);
  assert_stop_is_abort_or_axi_error :
  assert property (@(posedge clk_i) stop_ok);
  assert_abort_miss_only_when_pending :
  assert property (@(posedge clk_i) miss_ok);
  assert_pending_is_held_abort :
  assert property (@(posedge clk_i) pend_ok);
  assert_update_sees_tag_state :
  assert property (@(posedge clk_i) upd_state_ok);
  assert_update_sees_latest_progress :
  assert property (@(posedge clk_i) prog_ok);
  assert_update_sees_static_fields :
  assert property (@(posedge clk_i) static_ok);
  assert_events_taken_once :
  assert property (@(posedge clk_i) pending_ok);
`endif

endmodule
