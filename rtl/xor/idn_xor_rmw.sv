// idn_xor_rmw: accumulator RAM of the XOR unit with its read-modify-write pipeline. Each
// operation reads a word, forms the new value (old XOR operand, or zero for a read-out)
// and writes it back; a read-out also returns the old value.
// Pipeline: stage 0 (cycle t) the operation is taken and the RAM read issued; stage 1
// (t+1) the old value is the RAM data, or the new value of one of the two operations
// before it when it has the same address (forwarded: the one of t-1 is being written in
// t+1, the one of t-2 was written in t, after this read), and the new value is formed;
// stage 2 (t+2) the RAM write, and the old value of a read-out on rd_valid_o/rd_data_o.
// One operation per cycle. Port A (accumulate only) has no ready and priority; port B
// (accumulate or read-out) is taken only in a cycle without a port-A operation.
// After reset every word is written with zero, one per cycle (DEPTH cycles); init_done_o
// then rises and port B is taken from the next cycle; port A must stay idle before.
// Handshakes: a_valid_i (no ready); b_valid_i/b_ready_o, b_ready_o = init done and no
// port-A operation in the cycle; rd_valid_o without ready.
module idn_xor_rmw #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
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
    // Old value of a read-out, two cycles after its port-B handshake
    output logic                 rd_valid_o,
    output logic [    WIDTH-1:0] rd_data_o,
    // Every word cleared after reset
    output logic                 init_done_o
);

  if (DEPTH < 2 || WIDTH < 1) begin : gen_size_check
    $error("idn_xor_rmw: DEPTH must be at least 2 and WIDTH at least 1");
  end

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
  // Stage 0: operation select (port A first) and RAM read.
  // ---------------------------------------------------------------------------------------
  logic                 s0_valid;
  logic                 s0_clear;
  logic                 s0_out;
  logic [ADDR_BITS-1:0] s0_addr;
  logic [    WIDTH-1:0] s0_data;
  logic                 b_fire;

  assign b_ready_o = !init_q && !a_valid_i;
  assign b_fire    = b_valid_i && b_ready_o;
  assign s0_valid  = a_valid_i || b_fire;

  always_comb begin
    if (a_valid_i) begin
      s0_clear = 1'b0;
      s0_out   = 1'b0;
      s0_addr  = a_addr_i;
      s0_data  = a_data_i;
    end else begin
      s0_clear = b_clear_i;
      s0_out   = b_clear_i;
      s0_addr  = b_addr_i;
      s0_data  = b_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage registers. Valid bits are control (reset); addresses and values are datapath.
  // ---------------------------------------------------------------------------------------
  logic                 s1_valid_q;
  logic                 s1_clear_q;
  logic                 s1_out_q;
  logic [ADDR_BITS-1:0] s1_addr_q;
  logic [    WIDTH-1:0] s1_data_q;
  logic                 s2_valid_q;
  logic [ADDR_BITS-1:0] s2_addr_q;
  logic [    WIDTH-1:0] s2_value_q;
  logic                 s3_valid_q;
  logic [ADDR_BITS-1:0] s3_addr_q;
  logic [    WIDTH-1:0] s3_value_q;
  logic                 rd_valid_q;
  logic [    WIDTH-1:0] rd_data_q;

  logic [    WIDTH-1:0] ram_rdata;
  logic [    WIDTH-1:0] s1_old;
  logic [    WIDTH-1:0] s1_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_clear_q <= 1'b0;
      s1_out_q   <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      rd_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s1_clear_q <= s0_clear;
      s1_out_q   <= s0_valid && s0_out;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      rd_valid_q <= s1_valid_q && s1_out_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid) begin
      s1_addr_q <= s0_addr;
      s1_data_q <= s0_data;
    end
    if (s1_valid_q) begin
      s2_addr_q  <= s1_addr_q;
      s2_value_q <= s1_new;
    end
    if (s2_valid_q) begin
      s3_addr_q  <= s2_addr_q;
      s3_value_q <= s2_value_q;
    end
    if (s1_valid_q && s1_out_q) begin
      rd_data_q <= s1_old;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: forwarding and the new value. The operation of the previous cycle (stage 2)
  // is newer than the one before it (the last write), so it is tested first.
  // ---------------------------------------------------------------------------------------
  logic fwd_s2;
  logic fwd_s3;

  assign fwd_s2 = s2_valid_q && (s2_addr_q == s1_addr_q);
  assign fwd_s3 = s3_valid_q && (s3_addr_q == s1_addr_q);

  always_comb begin
    if (fwd_s2) begin
      s1_old = s2_value_q;
    end else if (fwd_s3) begin
      s1_old = s3_value_q;
    end else begin
      s1_old = ram_rdata;
    end
  end

  assign s1_new = s1_clear_q ? '0 : (s1_old ^ s1_data_q);

  // ---------------------------------------------------------------------------------------
  // RAM: read in stage 0, write in stage 2 (or the clear after reset).
  // ---------------------------------------------------------------------------------------
  logic                 ram_wr_en;
  logic [ADDR_BITS-1:0] ram_wr_addr;
  logic [    WIDTH-1:0] ram_wr_data;

  assign ram_wr_en   = init_q || s2_valid_q;
  assign ram_wr_addr = init_q ? init_addr_q : s2_addr_q;
  assign ram_wr_data = init_q ? '0 : s2_value_q;

  idn_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .rd_en_i  (s0_valid),
      .rd_addr_i(s0_addr),
      .rd_data_o(ram_rdata)
  );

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
  assert property (@(posedge clk_i) init_q |-> !s2_valid_q);
`endif

endmodule
