// idn_xor_rmw: accumulator RAM of the XOR unit with its read-modify-write pipeline. Each
// operation reads a word, forms the new value (old XOR operand, or zero for a read-out)
// and writes it back; a read-out also returns the old value.
// Pipeline: stage 0 (cycle t) the operation is taken into the stage registers and into
// the read address register of its RAM bank; stage R (t+1) the bank is read; stage 1
// (t+2) the old value is the RAM data, or the new value of one of the two operations
// before it when it has the same address (forwarded: the one of t-1 is being written in
// t+2, the one of t-2 was written in t+1, after this read), and the new value is formed;
// stage 2 (t+3) the RAM write, and the old value of a read-out on rd_valid_o/rd_data_o.
// One operation per cycle. Port A (accumulate only) has no ready and priority; port B
// (accumulate or read-out) is taken only in a cycle without a port-A operation.
// After reset every word is written with zero, one per cycle (DEPTH cycles); init_done_o
// then rises and port B is taken from the next cycle; port A must stay idle before.
// Handshakes: a_valid_i (no ready); b_valid_i/b_ready_o, b_ready_o = init done and no
// port-A operation in the cycle; rd_valid_o without ready.
module idn_xor_rmw #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 32,
    // Words per RAM bank (a power of two): each bank has its own address registers.
    parameter  int unsigned BANK_DEPTH = 128,
    localparam int unsigned ADDR_BITS  = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Port A: accumulate, always taken
    input  logic                 a_valid_i,
    input  logic [ADDR_BITS-1:0] a_addr_i,
    input  logic [    WIDTH-1:0] a_data_i,
    // Port B: accumulate (b_clear_i low) or read-out and clear (b_clear_i high)
    input  logic                 b_valid_i,
    output logic                 b_ready_o,
    input  logic                 b_clear_i,
    input  logic [ADDR_BITS-1:0] b_addr_i,
    input  logic [    WIDTH-1:0] b_data_i,
    // Old value of a read-out, three cycles after its port-B handshake
    output logic                 rd_valid_o,
    output logic [    WIDTH-1:0] rd_data_o,
    // Every word cleared after reset
    output logic                 init_done_o
);

  // The RAM is split into banks of BANK_DEPTH words (the last one holds the rest). Every
  // address bit reaches the RAM from a register of its own bank, so no net drives the
  // address pins of more than one bank's macros: one address net over all the macros of a
  // wide accumulator (88 in datacenter) is too slow for one cycle before the clock tree
  // and the layout buffer it.
  localparam int unsigned BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam int unsigned LOW_BITS = (BANKS > 1) ? $clog2(BANK_DEPTH) : ADDR_BITS;
  localparam int unsigned BANK_BITS = (BANKS > 1) ? ADDR_BITS - LOW_BITS : 1;

  if (DEPTH < 2 || WIDTH < 1) begin : gen_size_check
    $error("idn_xor_rmw: DEPTH must be at least 2 and WIDTH at least 1");
  end
  if (BANK_DEPTH < 2 || (BANK_DEPTH & (BANK_DEPTH - 1)) != 0) begin : gen_bank_check
    $error("idn_xor_rmw: BANK_DEPTH must be a power of two of at least 2");
  end

  typedef logic [LOW_BITS-1:0] low_addr_t;

  // Bank of an address (0 with one bank).
  function automatic logic [BANK_BITS-1:0] bank_of(input logic [ADDR_BITS-1:0] addr);
    if (BANKS > 1) begin
      return BANK_BITS'(addr >> LOW_BITS);
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Clear after reset: a counter writes zero to every word.
  // ---------------------------------------------------------------------------------------
  logic                 init_q;
  logic [ADDR_BITS-1:0] init_addr_q;
  logic                 init_last;

  assign init_last   = (32'(init_addr_q) == DEPTH - 1);
  assign init_done_o = !init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_q      <= !init_last;
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 0: operation select (port A first) into the stage registers.
  // ---------------------------------------------------------------------------------------
  logic                 sel_valid;
  logic                 sel_clear;
  logic [ADDR_BITS-1:0] sel_addr;
  logic [    WIDTH-1:0] sel_data;
  logic                 b_fire;

  assign b_ready_o = !init_q && !a_valid_i;
  assign b_fire    = b_valid_i && b_ready_o;
  assign sel_valid = a_valid_i || b_fire;

  always_comb begin
    if (a_valid_i) begin
      sel_clear = 1'b0;
      sel_addr  = a_addr_i;
      sel_data  = a_data_i;
    end else begin
      sel_clear = b_clear_i;
      sel_addr  = b_addr_i;
      sel_data  = b_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage registers. Valid bits, bank enables and selects are control (reset); addresses
  // and values are datapath.
  // ---------------------------------------------------------------------------------------
  logic                 s0_valid_q;
  logic                 s0_clear_q;
  logic [ADDR_BITS-1:0] s0_addr_q;
  logic [    WIDTH-1:0] s0_data_q;
  logic                 s1_valid_q;
  logic                 s1_clear_q;
  logic [ADDR_BITS-1:0] s1_addr_q;
  logic [    WIDTH-1:0] s1_data_q;
  logic                 s1_fwd_s2_q;
  logic                 s1_fwd_s3_q;
  logic                 s2_valid_q;
  logic [ADDR_BITS-1:0] s2_addr_q;
  logic [    WIDTH-1:0] s2_value_q;
  logic [    WIDTH-1:0] s3_value_q;
  logic                 rd_valid_q;
  logic [    WIDTH-1:0] rd_data_q;

  logic [    WIDTH-1:0] ram_rdata;
  logic [    WIDTH-1:0] s1_old;
  logic [    WIDTH-1:0] s1_new;
  logic                 fwd_s2_d;
  logic                 fwd_s3_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q  <= 1'b0;
      s0_clear_q  <= 1'b0;
      s1_valid_q  <= 1'b0;
      s1_clear_q  <= 1'b0;
      s1_fwd_s2_q <= 1'b0;
      s1_fwd_s3_q <= 1'b0;
      s2_valid_q  <= 1'b0;
      rd_valid_q  <= 1'b0;
    end else begin
      s0_valid_q  <= sel_valid;
      s0_clear_q  <= sel_valid && sel_clear;
      s1_valid_q  <= s0_valid_q;
      s1_clear_q  <= s0_clear_q;
      s1_fwd_s2_q <= fwd_s2_d;
      s1_fwd_s3_q <= fwd_s3_d;
      s2_valid_q  <= s1_valid_q;
      rd_valid_q  <= s1_valid_q && s1_clear_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid) begin
      s0_addr_q <= sel_addr;
      s0_data_q <= sel_data;
    end
    if (s0_valid_q) begin
      s1_addr_q <= s0_addr_q;
      s1_data_q <= s0_data_q;
    end
    if (s1_valid_q || init_q) begin
      s2_addr_q  <= s1_addr_q;
      s2_value_q <= init_q ? '0 : s1_new;
    end
    if (s2_valid_q) begin
      s3_value_q <= s2_value_q;
    end
    if (s1_valid_q && s1_clear_q) begin
      rd_data_q <= s1_old;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Forwarding, decided in stage R for stage 1: the operation one ahead (in stage 1 now,
  // written in stage 2 after this read) and the one two ahead (in stage 2 now, written in
  // the cycle of this read, which returns the old data). The one ahead is newer, so it
  // wins. Registered, so that the compares do not sit before the WIDTH-wide select.
  // ---------------------------------------------------------------------------------------
  assign fwd_s2_d = s0_valid_q && s1_valid_q && (s1_addr_q == s0_addr_q);
  assign fwd_s3_d = s0_valid_q && s2_valid_q && (s2_addr_q == s0_addr_q);

  always_comb begin
    if (s1_fwd_s2_q) begin
      s1_old = s2_value_q;
    end else if (s1_fwd_s3_q) begin
      s1_old = s3_value_q;
    end else begin
      s1_old = ram_rdata;
    end
  end

  assign s1_new = s1_clear_q ? '0 : (s1_old ^ s1_data_q);

  // ---------------------------------------------------------------------------------------
  // RAM banks: read address and enable registered in stage 0 (the bank of the selected
  // operation only), write address and enable registered in stage 1 (or from the clear
  // counter), so each bank's address pins are driven by its own registers. The read data
  // is an AND-OR over the banks by the one-hot bank read in stage R.
  // ---------------------------------------------------------------------------------------
  logic      [    BANKS-1:0] rd_en_q;
  low_addr_t                 rd_addr_q [BANKS];
  logic      [    BANKS-1:0] rd_sel_q;
  logic      [    BANKS-1:0] wr_en_d;
  logic      [    BANKS-1:0] wr_en_q;
  low_addr_t                 wr_addr_q [BANKS];
  logic      [    WIDTH-1:0] bank_rdata[BANKS];
  logic      [BANK_BITS-1:0] sel_bank;
  logic      [BANK_BITS-1:0] s1_bank;
  logic      [BANK_BITS-1:0] init_bank;

  assign sel_bank  = bank_of(sel_addr);
  assign s1_bank   = bank_of(s1_addr_q);
  assign init_bank = bank_of(init_addr_q);

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      wr_en_d[b] = (init_q && (32'(init_bank) == b)) || (s1_valid_q && (32'(s1_bank) == b));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q  <= '0;
      rd_sel_q <= '0;
      wr_en_q  <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        rd_en_q[b] <= sel_valid && (32'(sel_bank) == b);
      end
      rd_sel_q <= rd_en_q;
      wr_en_q  <= wr_en_d;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    localparam int unsigned B_DEPTH = (b < BANKS - 1) ? BANK_DEPTH : DEPTH - b * BANK_DEPTH;
    localparam int unsigned B_ADDR_BITS = (B_DEPTH <= 2) ? 1 : $clog2(B_DEPTH);

    always_ff @(posedge clk_i) begin
      if (sel_valid && (32'(sel_bank) == b)) begin
        rd_addr_q[b] <= LOW_BITS'(sel_addr);
      end
      if (wr_en_d[b]) begin
        wr_addr_q[b] <= init_q ? LOW_BITS'(init_addr_q) : LOW_BITS'(s1_addr_q);
      end
    end

    idn_ram_2p #(
        .DEPTH(B_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_q[b]),
        .wr_addr_i(B_ADDR_BITS'(wr_addr_q[b])),
        .wr_data_i(s2_value_q),
        .rd_en_i  (rd_en_q[b]),
        .rd_addr_i(B_ADDR_BITS'(rd_addr_q[b])),
        .rd_data_o(bank_rdata[b])
    );
  end

  always_comb begin
    ram_rdata = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      ram_rdata |= bank_rdata[b] & {WIDTH{rd_sel_q[b]}};
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_data_o  = rd_data_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_no_port_a_during_init :
  assert property (@(posedge clk_i) init_q |-> !a_valid_i);
  assert_a_addr_in_range :
  assert property (@(posedge clk_i) a_valid_i |-> (32'(a_addr_i) < DEPTH));
  assert_b_addr_in_range :
  assert property (@(posedge clk_i) b_valid_i |-> (32'(b_addr_i) < DEPTH));
  assert_b_valid_held_until_ready :
  assert property (@(posedge clk_i) (b_valid_i && !b_ready_o) |=> b_valid_i);
  assert_b_stable_until_ready :
  assert property (@(posedge clk_i) (b_valid_i && !b_ready_o) |=> ($stable(
      b_clear_i
  ) && $stable(
      b_addr_i
  ) && $stable(
      b_data_i
  )));
  assert_no_write_during_init :
  assert property (@(posedge clk_i) init_q |-> !s1_valid_q && !s2_valid_q);
  assert_bank_read_onehot :
  assert property (@(posedge clk_i) $onehot0(rd_en_q) && $onehot0(rd_sel_q));
  assert_bank_write_onehot :
  assert property (@(posedge clk_i) $onehot0(wr_en_q));
`endif

endmodule
