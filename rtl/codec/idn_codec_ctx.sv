// idn_codec_ctx: the codec's sector contexts. NCTX contexts (one per sector in the codec:
// min(2^CODEC_CTX_BITS, buf_sectors)), each free or in use. The lowest free context is
// offered at all times (ctx_idx_o, with room_o: at least one is free, from the flops) and
// is taken by alloc_i; a context comes back with free_i when its response has left.
// Latency: a context taken in cycle k is not offered from cycle k + 1; a freed one is
// offered again from the next cycle.
// Handshakes: alloc_i only with room_o; free_i only for a context in use (asserted).
module idn_codec_ctx #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Lowest free context and its take
    output logic                                   room_o,
    output logic [idn_cfg_pkg::CODEC_CTX_BITS-1:0] ctx_idx_o,
    input  logic                                   alloc_i,
    // A context whose sector has left the codec
    input  logic                                   free_i,
    input  logic [idn_cfg_pkg::CODEC_CTX_BITS-1:0] free_idx_i
);

  localparam int unsigned CTX_W = idn_cfg_pkg::CODEC_CTX_BITS;
  // Every sector in the codec holds a buffer slot, so the buffer's sector count bounds the
  // contexts in use below the context field's range.
  localparam int unsigned NCTX = (CFG.buf_sectors < (1 << CTX_W)) ? CFG.buf_sectors : (1 << CTX_W);
  localparam int unsigned NCTX_W = idn_cfg_pkg::clog2_min1(NCTX);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_codec_ctx: invalid configuration");
  end
  if (NCTX < 2) begin : gen_ctx_check
    $error("idn_codec_ctx: at least two contexts are needed");
  end

  logic [NCTX-1:0] free_q;
  logic [NCTX-1:0] pick;

  // Lowest free context, one-hot, then to an index as an OR per index bit.
  assign pick = free_q & (~free_q + 1'b1);

  always_comb begin
    ctx_idx_o = '0;
    for (int unsigned c = 0; c < NCTX; c++) begin
      for (int unsigned b = 0; b < CTX_W; b++) begin
        if (c[b]) begin
          ctx_idx_o[b] = ctx_idx_o[b] | pick[c];
        end
      end
    end
  end

  assign room_o = (free_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int unsigned c = 0; c < NCTX; c++) begin
        if (alloc_i && pick[c]) begin
          free_q[c] <= 1'b0;
        end else if (free_i && (32'(free_idx_i) == c)) begin
          free_q[c] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_pick_onehot :
  assert property (@(posedge clk_i) $onehot0(pick));
  assert_ctx_allocated_was_free :
  assert property (@(posedge clk_i) alloc_i |-> (pick != '0));
  assert_released_ctx_in_range :
  assert property (@(posedge clk_i) free_i |-> (32'(free_idx_i) < NCTX));
  assert_released_ctx_was_in_use :
  assert property (@(posedge clk_i) free_i |-> !free_q[free_idx_i[NCTX_W-1:0]]);
`endif

endmodule
