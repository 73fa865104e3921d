// idn_dma_rd_r: R path of the DMA read engine. R beats pass a register slice; the per-ID
// context written at the burst's issue (slot, next destination word, last descriptor)
// gives each beat its destination, advanced per beat (the beats of one ID arrive in
// order). An H2B beat goes to the buffer write port and waits for its ready, which
// back-pressures R; a descriptor beat (beat_desc_i) is always taken (the engine writes it
// into the reorder buffer); a late beat of a quarantined ID (beat_quar_i) is dropped at
// once, except a beat already offered to the buffer port, which is held until accepted.
// Latency: a beat reaches the buffer port one cycle after its R handshake. Throughput:
// one beat per cycle. Handshakes: AXI on R, valid/ready on the buffer port; the beat
// outputs are valid with beat_valid_o and taken with beat_fire_o.
module idn_dma_rd_r #(
    parameter  type         buf_req_t  = logic,
    parameter  int unsigned NUM_IDS    = 32,
    parameter  int unsigned ID_BITS    = 6,
    parameter  int unsigned DATA_BITS  = 512,
    parameter  int unsigned SLOT_BITS  = 5,
    parameter  int unsigned WORD_BITS  = 5,
    // Destination word (slot word or reorder word) and descriptor index widths
    parameter  int unsigned DST_BITS   = 8,
    parameter  int unsigned DBITS      = 4,
    parameter  int unsigned DESC_SHIFT = 0,
    localparam int unsigned IDX_BITS   = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Burst issued on a new ID: its slot, first destination word and last descriptor
    input  logic                     issue_i,
    input  logic     [ IDX_BITS-1:0] issue_id_i,
    input  logic     [SLOT_BITS-1:0] issue_slot_i,
    input  logic     [ DST_BITS-1:0] issue_dst_i,
    input  logic     [    DBITS-1:0] issue_end_i,
    // AXI4 R channel
    input  logic                     r_valid_i,
    output logic                     r_ready_o,
    input  logic     [  ID_BITS-1:0] r_id_i,
    input  logic     [DATA_BITS-1:0] r_data_i,
    input  logic     [          1:0] r_resp_i,
    input  logic                     r_last_i,
    // The registered beat, its destination, and what the engine knows of its ID
    output logic                     beat_valid_o,
    output logic     [ IDX_BITS-1:0] beat_id_o,
    output logic     [DATA_BITS-1:0] beat_data_o,
    output logic     [          1:0] beat_resp_o,
    output logic                     beat_last_o,
    output logic     [ DST_BITS-1:0] beat_dst_o,
    input  logic                     beat_desc_i,
    input  logic                     beat_quar_i,
    output logic                     beat_fire_o,
    // Context of a timed-out ID: descriptors from its next word's to its last
    input  logic     [ IDX_BITS-1:0] tmo_id_i,
    output logic     [    DBITS-1:0] tmo_first_o,
    output logic     [    DBITS-1:0] tmo_last_o,
    // Buffer write port (H2B data)
    output logic                     bufw_req_valid_o,
    input  logic                     bufw_req_ready_i,
    output buf_req_t                 bufw_req_o
);

  if ($bits(buf_req_t) <= 1 || NUM_IDS > (1 << ID_BITS)) begin : gen_param_check
    $error("idn_dma_rd_r: buf_req_t must be overridden; ID_BITS too narrow for NUM_IDS");
  end

  typedef struct packed {
    logic [ID_BITS-1:0]   id;
    logic [DATA_BITS-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } r_beat_t;

  logic    [SLOT_BITS-1:0] ctx_slot_q  [NUM_IDS];
  logic    [ DST_BITS-1:0] ctx_dst_q   [NUM_IDS];
  logic    [    DBITS-1:0] ctx_end_q   [NUM_IDS];
  r_beat_t                 r_in;
  r_beat_t                 r_beat;
  logic                    r_drop;
  logic                    bufw_wait_q;

  // Per-ID context: written for the new ID at issue; the next word advances per beat (the
  // beat's ID is busy, so it is never the ID being issued).
  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      ctx_slot_q[issue_id_i] <= issue_slot_i;
      ctx_dst_q[issue_id_i]  <= issue_dst_i;
      ctx_end_q[issue_id_i]  <= issue_end_i;
    end
    if (beat_fire_o) begin
      ctx_dst_q[beat_id_o] <= beat_dst_o + 1'b1;
    end
  end

  assign tmo_first_o = DBITS'(ctx_dst_q[tmo_id_i] >> DESC_SHIFT);
  assign tmo_last_o = ctx_end_q[tmo_id_i];

  assign r_in = '{id: r_id_i, data: r_data_i, resp: r_resp_i, last: r_last_i};

  idn_stream_reg #(
      .T(r_beat_t)
  ) u_r_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (r_valid_i),
      .in_ready_o (r_ready_o),
      .in_data_i  (r_in),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_fire_o && beat_valid_o),
      .out_data_o (r_beat)
  );

  assign beat_id_o        = IDX_BITS'(r_beat.id);
  assign beat_data_o      = r_beat.data;
  assign beat_resp_o      = r_beat.resp;
  assign beat_last_o      = r_beat.last;
  assign beat_dst_o       = ctx_dst_q[beat_id_o];

  // A late beat is dropped unless it was already offered to the buffer port.
  assign r_drop           = beat_quar_i && !bufw_wait_q;
  assign beat_fire_o      = beat_valid_o && (r_drop || beat_desc_i || bufw_req_ready_i);

  assign bufw_req_valid_o = beat_valid_o && !beat_desc_i && !r_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bufw_wait_q <= 1'b0;
    end else begin
      bufw_wait_q <= bufw_req_valid_o && !bufw_req_ready_i;
    end
  end

  always_comb begin
    bufw_req_o       = '0;
    bufw_req_o.we    = 1'b1;
    bufw_req_o.slot  = ctx_slot_q[beat_id_o];
    bufw_req_o.word  = WORD_BITS'(beat_dst_o);
    bufw_req_o.wdata = r_beat.data;
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_bufw_held_until_ready :
  assert property (@(posedge clk_i)
    (bufw_req_valid_o && !bufw_req_ready_i) |=> (bufw_req_valid_o && $stable(
      bufw_req_o
  )));
  assert_beat_id_below_limit :
  assert property (@(posedge clk_i) beat_valid_o |-> (32'(r_beat.id) < NUM_IDS));
  assert_late_beat_never_written :
  assert property (@(posedge clk_i) (bufw_req_valid_o && !bufw_wait_q) |-> !beat_quar_i);
  assert_issue_not_on_beat_id :
  assert property (@(posedge clk_i) (issue_i && beat_fire_o) |-> (issue_id_i != beat_id_o));
`endif

endmodule
