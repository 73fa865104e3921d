// idn_bufmgr: buffer manager. A banked sector SRAM of buf_sectors slots of slot_words
// words, shared by NUM_PORTS word ports, the free list of frames and the frame credits.
// Addressing: global word = slot * slot_words + word (a constant multiply); the bank is
// the low bits of the global word, the bank row the rest, so a port streaming a slot
// visits the banks in turn.
// Ports: a request enters its port's two-entry stage (idn_buf_port) with bank and row
// split; req_ready_o is the stage's registered not-full. The stage heads go to the banks'
// round-robin arbiters; a granted head moves to its port's issue register, which the bank
// selects with its registered grant a cycle later. A port issues in request order and every
// bank has the same fixed latency after the grant, so a port's read data returns in order.
// Latency: a read accepted in cycle k is granted in k+1 at best and returns with
// rsp_valid_o in k+4 at best; a bank wait of at most NUM_PORTS-1 grants, after the read
// fence, comes before the grant. rsp_valid_o has no ready: a requester keeps its reads
// within its own receive space. After reset every bank scrubs its rows (bank depth in
// cycles) before its first grant.
// Ordering: a read accepted after a write of another port reaches the RAM after that write
// (read fence), so a unit may hand a slot over as soon as its last write is accepted.
module idn_bufmgr #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter  int unsigned           NUM_PORTS = 2,
    parameter  int unsigned           NUM_ALLOC = 2,
    parameter  type                   buf_req_t = logic,
    parameter  type                   buf_rsp_t = logic,
    localparam int unsigned           FRAME_W   = idn_cfg_pkg::frame_bits(CFG),
    localparam int unsigned           DIE_W     = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           NUM_DIES  = idn_cfg_pkg::num_dies(CFG),
    localparam int unsigned           COUNT_W   = $clog2(idn_cfg_pkg::num_frames(CFG) + 1)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Word ports
    input  logic                                      req_valid_i  [NUM_PORTS],
    output logic                                      req_ready_o  [NUM_PORTS],
    input  buf_req_t                                  req_i        [NUM_PORTS],
    output logic                                      rsp_valid_o  [NUM_PORTS],
    output buf_rsp_t                                  rsp_o        [NUM_PORTS],
    // Frame allocation: one or two frames (alloc_two_i) per request, granted whole; port 0
    // (the front end) asks for one program frame of die alloc_die_i
    input  logic                                      alloc_req_i  [NUM_ALLOC],
    input  logic                                      alloc_two_i  [NUM_ALLOC],
    input  logic     [        DIE_W-1:0]              alloc_die_i,
    output logic                                      alloc_gnt_o  [NUM_ALLOC],
    output logic     [              1:0][FRAME_W-1:0] alloc_frame_o,
    // Frame release
    input  logic                                      free_valid_i [NUM_ALLOC],
    output logic                                      free_ready_o [NUM_ALLOC],
    input  logic     [      FRAME_W-1:0]              free_frame_i [NUM_ALLOC],
    // Status: program credits per die, free frames, frames held by programs
    output logic     [     NUM_DIES-1:0]              prog_credit_o,
    output logic     [      COUNT_W-1:0]              free_frames_o,
    output logic     [      COUNT_W-1:0]              prog_frames_o,
    // Buffer ECC events, one bit per bank: a corrected word, a double-bit error (pulses)
    output logic     [CFG.buf_banks-1:0]              ecc_corr_o,
    output logic     [CFG.buf_banks-1:0]              ecc_err_o
);

  localparam int unsigned DATA_BITS = CFG.axi_data_bits;
  localparam int unsigned BUF_SECTORS = CFG.buf_sectors;
  localparam int unsigned BANKS = CFG.buf_banks;
  localparam int unsigned SLOT_WORDS = idn_cfg_pkg::slot_words(CFG);
  localparam int unsigned TOTAL_WORDS = BUF_SECTORS * SLOT_WORDS;
  localparam int unsigned GADDR_BITS = $clog2(TOTAL_WORDS);
  localparam int unsigned BANK_SHIFT = $clog2(BANKS);
  localparam int unsigned BANK_BITS = (BANKS <= 2) ? 1 : BANK_SHIFT;
  localparam int unsigned BANK_ROWS = (TOTAL_WORDS + BANKS - 1) / BANKS;
  localparam int unsigned ROW_BITS = (BANK_ROWS <= 2) ? 1 : $clog2(BANK_ROWS);
  localparam int unsigned PORT_BITS = (NUM_PORTS <= 2) ? 1 : $clog2(NUM_PORTS);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_bufmgr: invalid configuration");
  end
  if ($bits(buf_req_t) <= 1) begin : gen_req_type_check
    $error("idn_bufmgr: buf_req_t must be overridden");
  end
  if ($bits(buf_rsp_t) <= 1) begin : gen_rsp_type_check
    $error("idn_bufmgr: buf_rsp_t must be overridden");
  end
  if (NUM_PORTS < 1) begin : gen_ports_check
    $error("idn_bufmgr: NUM_PORTS must be at least 1");
  end
  if (GADDR_BITS - BANK_SHIFT > ROW_BITS) begin : gen_row_check
    $error("idn_bufmgr: bank rows do not cover the buffer");
  end

  // Request as a bank sees it.
  typedef struct packed {
    logic                 we;
    logic [ROW_BITS-1:0]  row;
    logic [DATA_BITS-1:0] wdata;
  } bank_req_t;

  localparam int unsigned HELD_BITS = 2;  // writes a port stage holds for one bank (0..2)

  logic                                                head_valid    [NUM_PORTS];
  logic      [BANK_BITS-1:0]                           head_bank     [NUM_PORTS];
  bank_req_t                                           bank_iss      [NUM_PORTS];
  logic                                                port_pop      [NUM_PORTS];
  logic      [NUM_PORTS-1:0][BANKS-1:0][HELD_BITS-1:0] wr_held;
  logic      [NUM_PORTS-1:0][BANKS-1:0]                wr_pop;

  logic      [NUM_PORTS-1:0]                           bank_port_req [    BANKS];
  logic      [NUM_PORTS-1:0]                           bank_port_gnt [    BANKS];
  logic                                                bank_rd_valid [    BANKS];
  logic      [PORT_BITS-1:0]                           bank_rd_port  [    BANKS];
  logic      [DATA_BITS-1:0]                           bank_rdata    [    BANKS];
  logic      [    BANKS-1:0]                           bank_ecc_corr;
  logic      [    BANKS-1:0]                           bank_ecc_err;

  // ---------------------------------------------------------------------------------------
  // Port stages: the address is split into bank and row before the stage's registers, so
  // the bank arbiters start from flops; req_ready_o is the stage's registered not-full.
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    logic      [GADDR_BITS-1:0] gaddr;
    logic      [ BANK_BITS-1:0] in_bank;
    bank_req_t                  in_req;

    assign gaddr = GADDR_BITS'(req_i[p].slot) * GADDR_BITS'(SLOT_WORDS) +
                   GADDR_BITS'(req_i[p].word);

    always_comb begin
      in_req.we    = req_i[p].we;
      in_req.wdata = req_i[p].wdata;
      in_req.row   = ROW_BITS'(gaddr >> BANK_SHIFT);
      if (BANKS > 1) begin
        in_bank = gaddr[BANK_BITS-1:0];
      end else begin
        in_bank = '0;
      end
    end

    idn_buf_port #(
        .CFG       (CFG),
        .NUM_PORTS (NUM_PORTS),
        .PORT      (p),
        .bank_req_t(bank_req_t)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_valid_i  (req_valid_i[p]),
        .req_ready_o  (req_ready_o[p]),
        .req_bank_i   (in_bank),
        .req_i        (in_req),
        .head_valid_o (head_valid[p]),
        .head_bank_o  (head_bank[p]),
        .pop_i        (port_pop[p]),
        .iss_o        (bank_iss[p]),
        .wr_held_o    (wr_held[p]),
        .wr_pop_o     (wr_pop[p]),
        .all_wr_held_i(wr_held),
        .all_wr_pop_i (wr_pop)
    );

    // A head targets one bank, so at most one bank grants it.
    logic [BANKS-1:0] port_gnt;

    always_comb begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        port_gnt[b] = bank_port_gnt[b][p];
      end
    end

    assign port_pop[p] = (port_gnt != '0);

`ifndef SYNTHESIS
    assert_head_granted_by_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_gnt));
`endif

  end

  // ---------------------------------------------------------------------------------------
  // Banks.
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    always_comb begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        bank_port_req[b][p] = head_valid[p] && (32'(head_bank[p]) == b);
      end
    end

    idn_buf_bank #(
        .CFG       (CFG),
        .NUM_PORTS (NUM_PORTS),
        .ROWS      (BANK_ROWS),
        .bank_req_t(bank_req_t)
    ) u_bank (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .req_i     (bank_port_req[b]),
        .gnt_o     (bank_port_gnt[b]),
        .iss_i     (bank_iss),
        .rd_valid_o(bank_rd_valid[b]),
        .rd_port_o (bank_rd_port[b]),
        .rdata_o   (bank_rdata[b]),
        .ecc_corr_o(bank_ecc_corr[b]),
        .ecc_err_o (bank_ecc_err[b])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Read data return: a port has at most one read in flight per cycle of the bank
  // pipeline, so at most one bank answers a port in a cycle.
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_rsp
    logic [    BANKS-1:0] hit;
    logic [DATA_BITS-1:0] rdata;

    logic                 ecc_err;

    always_comb begin
      rdata   = '0;
      ecc_err = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        hit[b] = bank_rd_valid[b] && (32'(bank_rd_port[b]) == p);
        if (hit[b]) begin
          rdata   = rdata | bank_rdata[b];
          ecc_err = ecc_err | bank_ecc_err[b];
        end
      end
    end

    assign rsp_valid_o[p]   = (hit != '0);
    assign rsp_o[p].rdata   = rdata;
    assign rsp_o[p].ecc_err = ecc_err;

`ifndef SYNTHESIS
    assert_one_bank_answers_a_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit));
`endif
  end

  // ---------------------------------------------------------------------------------------
  // Frame credits and the free list of frames.
  // ---------------------------------------------------------------------------------------
  logic               credit_req  [NUM_ALLOC];
  logic               credit_two  [NUM_ALLOC];
  logic               rel_valid   [NUM_ALLOC];
  logic [COUNT_W-1:0] free_frames;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      rel_valid[a] = free_valid_i[a] && free_ready_o[a];
    end
  end

  idn_buf_credit #(
      .CFG      (CFG),
      .NUM_ALLOC(NUM_ALLOC)
  ) u_credit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_req_i  (alloc_req_i),
      .alloc_two_i  (alloc_two_i),
      .alloc_die_i  (alloc_die_i),
      .alloc_req_o  (credit_req),
      .alloc_two_o  (credit_two),
      .alloc_gnt_i  (alloc_gnt_o),
      .alloc_frame_i(alloc_frame_o[0]),
      .free_frames_i(free_frames),
      .rel_valid_i  (rel_valid),
      .rel_frame_i  (free_frame_i),
      .prog_credit_o(prog_credit_o),
      .prog_frames_o(prog_frames_o)
  );

  idn_buf_freelist #(
      .CFG      (CFG),
      .NUM_ALLOC(NUM_ALLOC)
  ) u_freelist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_req_i  (credit_req),
      .alloc_two_i  (credit_two),
      .alloc_gnt_o  (alloc_gnt_o),
      .alloc_frame_o(alloc_frame_o),
      .free_valid_i (free_valid_i),
      .free_ready_o (free_ready_o),
      .free_frame_i (free_frame_i),
      .free_frames_o(free_frames)
  );

  assign free_frames_o = free_frames;

  // Buffer ECC results of the bank reads (SECDED in idn_buf_bank), one bit per bank, so that
  // simultaneous events of different banks are each counted.
  assign ecc_corr_o    = bank_ecc_corr;
  assign ecc_err_o     = bank_ecc_err;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port_assert
    // Request of the previous cycle, to check that a waiting request does not change.
    buf_req_t req_q;
    logic     waiting_q;

    always_ff @(posedge clk_i) begin
      req_q <= req_i[p];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= req_valid_i[p] && !req_ready_o[p];
      end
    end

    assert_req_valid_held :
    assert property (@(posedge clk_i) waiting_q |-> req_valid_i[p]);
    assert_req_stable :
    assert property (@(posedge clk_i) waiting_q |-> (req_i[p] == req_q));
    assert_req_slot_in_range :
    assert property (@(posedge clk_i) req_valid_i[p] |-> (32'(req_i[p].slot) < BUF_SECTORS));
    assert_req_word_in_range :
    assert property (@(posedge clk_i) req_valid_i[p] |-> (32'(req_i[p].word) < SLOT_WORDS));
  end
  // A frame request stays, with its frame count, until its grant (no request is withdrawn:
  // a grant may be on its way).
  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_alloc_assert
    logic waiting_q;
    logic two_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
        two_q     <= 1'b0;
      end else begin
        waiting_q <= alloc_req_i[a] && !alloc_gnt_o[a];
        two_q     <= alloc_two_i[a];
      end
    end

    assert_alloc_req_held_until_grant :
    assert property (@(posedge clk_i) waiting_q |-> alloc_req_i[a]);
    assert_alloc_two_stable :
    assert property (@(posedge clk_i) waiting_q |-> (alloc_two_i[a] == two_q));
  end
  assert_program_request_one_frame :
  assert property (@(posedge clk_i) alloc_req_i[0] |-> !alloc_two_i[0]);
  assert_program_die_in_range :
  assert property (@(posedge clk_i) alloc_req_i[0] |-> (32'(alloc_die_i) < NUM_DIES));
`endif

endmodule
