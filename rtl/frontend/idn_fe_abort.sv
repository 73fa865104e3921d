// idn_fe_abort: the abort path of the front end. An abort by tag from the register file is
// registered (a tag past num_tags is answered by abort_miss_o), then checked by the
// late-abort filter (idn_fe_late, one cycle): a tag whose completion is queued, or written
// and not yet consumed, is not free, so an abort of it is late (abort_late_o), neither
// applied nor held, and marks a queued completion (take_late_o at its take). Every other
// abort goes to the tag table (abort_o: applied to a tag in flight, otherwise held) and to
// the scheduler abort queue (idn_fe_abortq: only aborts of tags in flight, held until the
// scheduler takes them). The misses and late aborts feed only counters: registered.
// Latency: abort request to abort_o two cycles; abort_miss_o and abort_late_o one cycle
// after the decision. Handshakes: sched_valid_o/sched_ready_i; every other port an
// observed event or level.
module idn_fe_abort #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG   = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           TAG_W = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           IDX_W = idn_cfg_pkg::RING_IDX_BITS
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Registers: the abort request (a pulse; the tag register's eight bits) and the
    // completion ring
    input  idn_enc_pkg::idn_regs_t                    regs_i,
    input  logic                                      abort_req_i,
    input  logic                   [             7:0] abort_req_tag_i,
    input  logic                   [       IDX_W-1:0] cpl_tail_i,
    // Tags in flight and acceptances
    input  logic                   [CFG.num_tags-1:0] busy_i,
    input  logic                                      accept_i,
    input  logic                   [       TAG_W-1:0] accept_tag_i,
    // Completions queued (a finished command, a failed descriptor) and taken by the writer
    input  logic                                      flow_cpl_i,
    input  logic                   [       TAG_W-1:0] flow_cpl_tag_i,
    input  logic                                      bad_cpl_i,
    input  logic                   [       TAG_W-1:0] bad_cpl_tag_i,
    input  logic                                      take_i,
    input  logic                   [       TAG_W-1:0] take_tag_i,
    output logic                                      take_late_o,
    // Aborts to the tag table, and its answer for an abort neither applied nor held
    output logic                                      abort_o,
    output logic                   [       TAG_W-1:0] abort_tag_o,
    input  logic                                      abort_miss_i,
    // Aborts to the die scheduler
    output logic                                      sched_valid_o,
    input  logic                                      sched_ready_i,
    output logic                   [       TAG_W-1:0] sched_tag_o,
    // Fault reports for the register file (one-cycle pulses)
    output logic                                      abort_miss_o,
    output logic                                      abort_late_o
);

  localparam int unsigned NT = CFG.num_tags;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_abort: invalid configuration");
  end

  logic             abort_req_q;
  logic [TAG_W-1:0] abort_req_tag_q;
  logic             abort_oor_q;
  logic             late;
  logic             abort_miss_q;
  logic             abort_late_q;

  // Abort by tag: registered, then through the late-abort filter (one cycle) into the
  // scheduler abort queue and the tag table.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_req_q     <= 1'b0;
      abort_oor_q     <= 1'b0;
      abort_req_tag_q <= '0;
    end else begin
      abort_req_q     <= abort_req_i && (32'(abort_req_tag_i) < NT);
      abort_oor_q     <= abort_req_i && (32'(abort_req_tag_i) >= NT);
      abort_req_tag_q <= TAG_W'(abort_req_tag_i);
    end
  end

  // A tag whose completion is queued, or written and not yet consumed, is not free: an
  // abort of it is late, neither applied nor held. Completions of failed descriptors with
  // a tag past num_tags name no tag here.
  idn_fe_late #(
      .CFG(CFG)
  ) u_late (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_i        (regs_i),
      .cpl_tail_i    (cpl_tail_i),
      .abort_i       (abort_req_q),
      .abort_tag_i   (abort_req_tag_q),
      .busy_i        (busy_i),
      .flow_cpl_i    (flow_cpl_i),
      .flow_cpl_tag_i(flow_cpl_tag_i),
      .bad_cpl_i     (bad_cpl_i),
      .bad_cpl_tag_i (bad_cpl_tag_i),
      .take_i        (take_i),
      .take_tag_i    (take_tag_i),
      .take_late_o   (take_late_o),
      .abort_o       (abort_o),
      .abort_tag_o   (abort_tag_o),
      .late_o        (late)
  );

  // Only an abort of a tag in flight reaches the scheduler, held until the scheduler takes
  // it; the tag table holds the others for the tag's next descriptor (idn_fe_ctrl).
  idn_fe_abortq #(
      .NT(NT)
  ) u_abortq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_o),
      .abort_tag_i  (abort_tag_o),
      .accept_i     (accept_i),
      .accept_tag_i (accept_tag_i),
      .busy_i       (busy_i),
      .sched_valid_o(sched_valid_o),
      .sched_ready_i(sched_ready_i),
      .sched_tag_o  (sched_tag_o)
  );

  // An abort neither applied nor held (its tag's abort already pending, or no such tag),
  // and a late abort: registered, since both decisions are deep (a tag select, the late
  // check's compare) and only feed the register file's counters.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_miss_q <= 1'b0;
      abort_late_q <= 1'b0;
    end else begin
      abort_miss_q <= abort_miss_i || abort_oor_q;
      abort_late_q <= late;
    end
  end

  assign abort_miss_o = abort_miss_q;
  assign abort_late_o = abort_late_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // An abort request is decided once: passed, late, or past the tags.
  assert_request_decided_once :
  assert property (@(posedge clk_i) abort_req_q |=> (abort_o != late));
  assert_out_of_range_not_passed :
  assert property (@(posedge clk_i) abort_oor_q |-> !abort_req_q);
`endif

endmodule
