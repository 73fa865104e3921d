// idn_buf_port: request stage of one word port of the buffer manager. A two-entry in-order
// queue of requests with the bank and row already split from the global word address, so
// the bank arbiters see registered heads and req_ready_o is a registered not-full.
// Read fence: a read must not reach its bank before a write of another port that was
// accepted before it (a unit hands a slot over once its last write is accepted). When a
// read is pushed, each of its entries records, per other port, how many writes to its
// bank that port still holds; the count falls as those writes are granted, and the read
// competes for its bank only when every count is zero. Writes never wait for reads.
// Issue register: the head popped in cycle k is held in iss_o in k+1, where the bank that
// granted it selects it with its registered grant (the select is not in the grant cycle).
// Latency: a request pushed in cycle k is at the head and may be granted in k+1.
// Throughput: one request per cycle (a push and a pop in one cycle).
// Handshakes: req valid/ready (ready registered); head_valid_o/pop_i (pop_i is the grant
// of the head's bank, only while head_valid_o).
module idn_buf_port #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_DATACENTER,
    parameter  int unsigned           NUM_PORTS  = 2,
    parameter  int unsigned           PORT       = 0,
    parameter  type                   bank_req_t = logic,
    localparam int unsigned           BANKS      = CFG.buf_banks,
    localparam int unsigned           BANK_BITS  = (BANKS <= 2) ? 1 : $clog2(BANKS),
    localparam int unsigned           CNT_BITS   = 2
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Request in, already mapped to bank and row
    input  logic                                                  req_valid_i,
    output logic                                                  req_ready_o,
    input  logic      [BANK_BITS-1:0]                             req_bank_i,
    input  bank_req_t                                             req_i,
    // Head to the bank arbiters (eligible: a write, or a read with its fence clear)
    output logic                                                  head_valid_o,
    output logic      [BANK_BITS-1:0]                             head_bank_o,
    input  logic                                                  pop_i,
    // Head popped in the previous cycle
    output bank_req_t                                             iss_o,
    // Writes this port holds per bank, and its write granted this cycle per bank
    output logic      [    BANKS-1:0][CNT_BITS-1:0]               wr_held_o,
    output logic      [    BANKS-1:0]                             wr_pop_o,
    // The same of every port
    input  logic      [NUM_PORTS-1:0][   BANKS-1:0][CNT_BITS-1:0] all_wr_held_i,
    input  logic      [NUM_PORTS-1:0][   BANKS-1:0]               all_wr_pop_i
);

  localparam int unsigned DEPTH = 2;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_buf_port: invalid configuration");
  end
  if ($bits(bank_req_t) <= 1) begin : gen_type_check
    $error("idn_buf_port: bank_req_t must be overridden");
  end
  if (PORT >= NUM_PORTS) begin : gen_port_check
    $error("idn_buf_port: PORT out of range");
  end

  typedef logic [NUM_PORTS-1:0][CNT_BITS-1:0] fence_t;

  // Entry 0 is the head. Control (valid, bank, fence) is reset; the request is datapath.
  logic      [DEPTH-1:0]                valid_q;
  logic      [DEPTH-1:0][BANK_BITS-1:0] bank_q;
  fence_t    [DEPTH-1:0]                fence_q;
  bank_req_t                            req_q       [DEPTH];

  logic                                 push;
  logic                                 pop;
  fence_t                               fence_new;
  fence_t    [DEPTH-1:0]                fence_dec;
  logic      [DEPTH-1:0]                fence_clear;

  assign req_ready_o = !valid_q[DEPTH-1];
  assign push        = req_valid_i && req_ready_o;
  assign pop         = pop_i && head_valid_o;

  // Fence of a pushed read: the writes to its bank that each other port holds, less the one
  // it writes in this cycle. A pushed write needs no fence.
  always_comb begin
    fence_new = '0;
    for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      if ((q != PORT) && !req_i.we) begin
        fence_new[q] = all_wr_held_i[q][req_bank_i] - CNT_BITS'(all_wr_pop_i[q][req_bank_i]);
      end
    end
  end

  // Each entry's counts fall as the counted writes of the other ports are granted.
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      fence_clear[e] = 1'b1;
      for (int unsigned q = 0; q < NUM_PORTS; q++) begin
        fence_dec[e][q] = fence_q[e][q];
        if ((fence_q[e][q] != '0) && all_wr_pop_i[q][bank_q[e]]) begin
          fence_dec[e][q] = fence_q[e][q] - 1'b1;
        end
        fence_clear[e] &= (fence_q[e][q] == '0);
      end
    end
  end

  // Queue next state: a pop moves entry 1 to the head; a push fills the first free entry.
  logic   [DEPTH-1:0]                valid_d;
  logic   [DEPTH-1:0][BANK_BITS-1:0] bank_d;
  fence_t [DEPTH-1:0]                fence_d;
  logic   [DEPTH-1:0]                load;  // entry takes the pushed request

  always_comb begin
    logic at;
    at      = 1'b0;
    valid_d = valid_q;
    bank_d  = bank_q;
    fence_d = fence_dec;
    load    = '0;
    if (pop) begin
      valid_d[0] = valid_q[1];
      bank_d[0]  = bank_q[1];
      fence_d[0] = fence_dec[1];
      valid_d[1] = 1'b0;
      fence_d[1] = '0;
    end
    if (push) begin
      // The pushed request goes to the head if the head is free after the pop, else behind.
      at          = valid_d[0];
      load[at]    = 1'b1;
      valid_d[at] = 1'b1;
      bank_d[at]  = req_bank_i;
      fence_d[at] = fence_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      bank_q  <= '0;
      fence_q <= '0;
    end else begin
      valid_q <= valid_d;
      bank_q  <= bank_d;
      fence_q <= fence_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[0]) begin
      req_q[0] <= req_i;
    end else if (pop) begin
      req_q[0] <= req_q[1];
    end
    if (load[1]) begin
      req_q[1] <= req_i;
    end
  end

  // Issue register (datapath): loaded with the head at its pop.
  bank_req_t iss_q;

  always_ff @(posedge clk_i) begin
    if (pop) begin
      iss_q <= req_q[0];
    end
  end

  assign iss_o        = iss_q;
  assign head_valid_o = valid_q[0] && (req_q[0].we || fence_clear[0]);
  assign head_bank_o  = bank_q[0];

  // Writes held per bank (0..2), and the write granted in this cycle.
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      wr_held_o[b] = '0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        wr_held_o[b] = wr_held_o[b] + CNT_BITS'(valid_q[e] && req_q[e].we && (32'(bank_q[e]) == b));
      end
      wr_pop_o[b] = pop && req_q[0].we && (32'(bank_q[0]) == b);
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_pop_only_head :
  assert property (@(posedge clk_i) pop_i |-> head_valid_o);
  assert_entries_in_order :
  assert property (@(posedge clk_i) valid_q[1] |-> valid_q[0]);
  assert_req_valid_held :
  assert property (@(posedge clk_i) req_valid_i && !req_ready_o |=> req_valid_i);
  assert_own_port_never_fenced :
  assert property (@(posedge clk_i) (fence_q[0][PORT] == '0) && (fence_q[1][PORT] == '0));
  assert_write_has_no_fence :
  assert property (@(posedge clk_i) valid_q[0] && req_q[0].we |-> fence_clear[0]);
`endif

endmodule
