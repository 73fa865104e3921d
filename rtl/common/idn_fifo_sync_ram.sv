// idn_fifo_sync_ram: synchronous FIFO of DEPTH entries of type T, held in a two-port RAM
// (idn_ram_2p) with the RAM's read register as the output stage. For FIFOs whose storage
// is over the flops budget of a RAM wrapper (arrays over 4,096 bits).
// Latency: an entry written in cycle k can be read in cycle k+2 (one cycle into the RAM,
// one to read it into the output stage).
// Throughput: one write and one read per cycle. in_ready_o is low when DEPTH entries are
// held, counting the one in the output stage. flush_i empties the FIFO.
// Handshakes: valid/ready on both sides; the output holds until taken.
module idn_fifo_sync_ram #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 8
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
    // Fill level, the output stage included
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_BITS = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam int unsigned CNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned WIDTH = $bits(T);

  if (DEPTH < 2) begin : gen_depth_check
    $error("idn_fifo_sync_ram: DEPTH must be at least 2");
  end

  logic [PTR_BITS-1:0] wr_ptr_q;
  logic [PTR_BITS-1:0] rd_ptr_q;
  logic [CNT_BITS-1:0] count_q;
  logic [CNT_BITS-1:0] count_d;
  logic [CNT_BITS-1:0] ram_count_q;
  logic [CNT_BITS-1:0] ram_count_d;
  logic                out_valid_q;
  logic                push;
  logic                pop;
  logic                ram_rd;
  logic [   WIDTH-1:0] ram_rd_data;

  function automatic logic [PTR_BITS-1:0] ptr_next(input logic [PTR_BITS-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Handshakes. ram_count_q counts entries written into the RAM and not yet moved into the
  // output stage; a write lands at the clock edge, so the RAM never reads the address it
  // writes in the same cycle.
  // ---------------------------------------------------------------------------------------
  assign in_ready_o  = (count_q != CNT_BITS'(DEPTH));
  assign out_valid_o = out_valid_q;
  assign out_data_o  = T'(ram_rd_data);
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_q && out_ready_i;
  assign ram_rd      = (ram_count_q != '0) && (!out_valid_q || pop);

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_comb begin
    ram_count_d = ram_count_q;
    if (push && !ram_rd) begin
      ram_count_d = ram_count_q + 1'b1;
    end else if (ram_rd && !push) begin
      ram_count_d = ram_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      ram_count_q <= '0;
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      ram_count_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (ram_rd) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      count_q     <= count_d;
      ram_count_q <= ram_count_d;
      out_valid_q <= ram_rd || (out_valid_q && !pop);
    end
  end

  // Entry storage; its read register is the output stage and holds until the next read.
  idn_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_data_i),
      .rd_en_i  (ram_rd),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rd_data)
  );

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_count_is_ram_plus_output :
  assert property (@(posedge clk_i) count_q == ram_count_q + CNT_BITS'(out_valid_q));
  assert_count_never_above_depth :
  assert property (@(posedge clk_i) count_q <= CNT_BITS'(DEPTH));
  assert_in_valid_held_until_ready :
  assert property (@(posedge clk_i) (in_valid_i && !in_ready_o && !flush_i) |=> in_valid_i);
  assert_out_held_until_ready :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i && !flush_i) |=>
                   (out_valid_o && $stable(
      out_data_o
  )));
`endif

endmodule
