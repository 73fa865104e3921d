// idn_fifo_sync: synchronous FIFO of DEPTH entries of type T, held in flops.
// Latency: an entry written in cycle k can be read in cycle k+1 (no fall-through).
// Throughput: one write and one read per cycle, also when full and read in the same cycle
// is not allowed (in_ready_o is low when full). flush_i empties the FIFO.
// Handshakes: valid/ready on both sides.
module idn_fifo_sync #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    // Write side
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    // Read side
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    // Fill level
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_BITS = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam int unsigned CNT_BITS = $clog2(DEPTH + 1);

  if (DEPTH < 1) begin : gen_depth_check
    $error("idn_fifo_sync: DEPTH must be at least 1");
  end

  T                    mem_q    [DEPTH];
  logic [PTR_BITS-1:0] wr_ptr_q;
  logic [PTR_BITS-1:0] rd_ptr_q;
  logic [CNT_BITS-1:0] count_q;
  logic                push;
  logic                pop;

  assign in_ready_o  = (count_q != CNT_BITS'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PTR_BITS-1:0] ptr_next(input logic [PTR_BITS-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage: datapath flops, written only on push.
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_no_overflow :
  assert property (@(posedge clk_i) push |-> (count_q < CNT_BITS'(DEPTH)));
  assert_no_underflow :
  assert property (@(posedge clk_i) pop |-> (count_q != '0));
  assert_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    (in_valid_i && !in_ready_o) |=> in_valid_i);
`endif

endmodule
