// idn_dma_id_alloc: AXI ID allocator of one DMA engine. Holds a busy bit per ID
// 0..NUM_IDS-1; offers the lowest free ID, which the engine takes with alloc_i when it
// issues a burst, and frees an ID when the burst's last response arrives. Each ID is held
// by one outstanding burst at a time, so at most NUM_IDS bursts are outstanding.
// Latency: a freed ID can be offered the cycle after free_i; an ID taken in a cycle is
// not offered in the next one. Free and take in the same cycle are allowed (other IDs).
// Handshakes: alloc_valid_o is a level; alloc_i only while it is high.
module idn_dma_id_alloc #(
    parameter  int unsigned NUM_IDS  = 32,
    localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Allocation
    output logic                alloc_valid_o,
    output logic [IDX_BITS-1:0] alloc_id_o,
    input  logic                alloc_i,
    // Release
    input  logic                free_i,
    input  logic [IDX_BITS-1:0] free_id_i,
    // Status
    output logic [ NUM_IDS-1:0] busy_o
);

  if (NUM_IDS < 1) begin : gen_num_check
    $error("idn_dma_id_alloc: NUM_IDS must be at least 1");
  end

  logic [NUM_IDS-1:0] busy_q;
  logic [NUM_IDS-1:0] free_mask;
  logic [NUM_IDS-1:0] lowest_free;

  assign free_mask     = ~busy_q;
  assign lowest_free   = free_mask & (~free_mask + 1'b1);
  assign alloc_valid_o = (free_mask != '0);
  assign busy_o        = busy_q;

  always_comb begin
    alloc_id_o = '0;
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      if (lowest_free[i]) begin
        alloc_id_o = IDX_BITS'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (alloc_i && lowest_free[i]) begin
          busy_q[i] <= 1'b1;
        end else if (free_i && (free_id_i == IDX_BITS'(i))) begin
          busy_q[i] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_alloc_only_when_free :
  assert property (@(posedge clk_i) alloc_i |-> alloc_valid_o);
  assert_free_only_busy_ids :
  assert property (@(posedge clk_i) free_i |-> (32'(free_id_i) < NUM_IDS) && busy_q[free_id_i]);
  assert_offered_id_is_free :
  assert property (@(posedge clk_i) alloc_valid_o |-> !busy_q[alloc_id_o]);
  assert_lowest_free_onehot :
  assert property (@(posedge clk_i) $onehot0(lowest_free));
`endif

endmodule
