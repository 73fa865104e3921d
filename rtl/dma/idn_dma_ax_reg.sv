// idn_dma_ax_reg: AXI address register of one DMA engine (AR of the read engine, AW of the
// write engine). A burst is loaded (load_i) only while the register is empty or drains in
// the same cycle (free_o); valid_o and the burst's fields are then held until ready_i.
// Latency: valid_o the cycle after the load. Throughput: one burst per cycle (a load in
// the cycle of the handshake). Handshakes: AXI valid/ready on the bus side; load_i is an
// event allowed only with free_o.
module idn_dma_ax_reg #(
    parameter int unsigned ID_BITS    = 6,
    parameter int unsigned ADDR_BITS  = 48,
    parameter int unsigned LEN_BITS   = 8,
    // IDs 0 .. NUM_IDS - 1 are used; bytes per beat (full-width bursts)
    parameter int unsigned NUM_IDS    = 32,
    parameter int unsigned BEAT_BYTES = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Burst to load
    output logic                 free_o,
    input  logic                 load_i,
    input  logic [  ID_BITS-1:0] load_id_i,
    input  logic [ADDR_BITS-1:0] load_addr_i,
    input  logic [ LEN_BITS-1:0] load_len_i,
    // AXI address channel
    output logic                 valid_o,
    input  logic                 ready_i,
    output logic [  ID_BITS-1:0] id_o,
    output logic [ADDR_BITS-1:0] addr_o,
    output logic [ LEN_BITS-1:0] len_o,
    // Handshake this cycle
    output logic                 fire_o
);

  localparam int unsigned PAGE_BYTES = 4096;  // AXI bursts never cross this boundary

  if (ID_BITS < 1 || ADDR_BITS < 12 || NUM_IDS > (1 << ID_BITS)) begin : gen_param_check
    $error("idn_dma_ax_reg: ID_BITS too narrow for NUM_IDS, or ADDR_BITS below a page");
  end

  assign fire_o = valid_o && ready_i;
  assign free_o = !valid_o || ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else if (load_i) begin
      valid_o <= 1'b1;
    end else if (fire_o) begin
      valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      id_o   <= load_id_i;
      addr_o <= load_addr_i;
      len_o  <= load_len_i;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_load_only_when_free :
  assert property (@(posedge clk_i) load_i |-> free_o);
  assert_held_until_ready :
  assert property (@(posedge clk_i) (valid_o && !ready_i) |=> (valid_o && $stable(
      id_o
  ) && $stable(
      addr_o
  ) && $stable(
      len_o
  )));
  assert_id_below_limit :
  assert property (@(posedge clk_i) valid_o |-> (32'(id_o) < NUM_IDS));
  assert_inside_4k_page :
  assert property (@(posedge clk_i)
    valid_o |-> (((32'(addr_o) % PAGE_BYTES) & ~32'(BEAT_BYTES - 1)) +
                 (32'(len_o) + 1) * BEAT_BYTES <= PAGE_BYTES));
`endif

endmodule
