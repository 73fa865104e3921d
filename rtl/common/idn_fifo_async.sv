// idn_fifo_async: asynchronous FIFO of DEPTH entries of type T between a write clock and
// a read clock. Binary and Gray pointers of log2(DEPTH)+1 bits; each Gray pointer crosses
// into the other domain through a two-flop idn_sync, so full and empty are pessimistic
// and never false. Storage is a dual-clock RAM (idn_ram_2clk: written on wclk_i, read on
// rclk_i) followed by an output stage: the RAM's read register holds the head entry, so
// the FIFO holds DEPTH + 1 entries. An entry is read from the RAM only after the
// synchronized write pointer shows it, at least two read-clock edges after its write, so
// the read sees settled data.
// Latency: an entry is at the read side four to five read-clock edges after its write.
// Throughput: one entry per cycle on each side when DEPTH covers the pointer round trip
// (DEPTH >= 8 for the clocks of this design).
// Handshakes: valid/ready on both sides. Reset: both resets are asserted together (the
// top asserts both domains' resets from one source); a reset of one side alone empties the
// FIFO only on that side.
module idn_fifo_async #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 8
) (
    // Write side
    input  logic wclk_i,
    input  logic wrst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    // Read side
    input  logic rclk_i,
    input  logic rrst_ni,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  localparam int unsigned ADDR_BITS = $clog2(DEPTH);
  localparam int unsigned PTR_BITS = ADDR_BITS + 1;

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_depth_check
    $error("idn_fifo_async: DEPTH must be a power of two, at least 4");
  end
  if ($bits(T) < 1) begin : gen_type_check
    $error("idn_fifo_async: T must have at least one bit");
  end

  function automatic logic [PTR_BITS-1:0] bin2gray(input logic [PTR_BITS-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_BITS-1:0] gray2bin(input logic [PTR_BITS-1:0] gray);
    logic [PTR_BITS-1:0] bin;
    bin[PTR_BITS-1] = gray[PTR_BITS-1];
    for (int i = PTR_BITS - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  localparam int unsigned WIDTH = $bits(T);

  // Write domain
  logic [PTR_BITS-1:0] wptr_bin_q;
  logic [PTR_BITS-1:0] wptr_gray_q;
  logic [PTR_BITS-1:0] rptr_gray_wsync;
  logic [PTR_BITS-1:0] wptr_bin_d;
  logic                push;
  // Read domain
  logic [PTR_BITS-1:0] rptr_bin_q;
  logic [PTR_BITS-1:0] rptr_gray_q;
  logic [PTR_BITS-1:0] wptr_gray_rsync;
  logic [PTR_BITS-1:0] rptr_bin_d;
  logic                ram_valid;
  logic                ram_rd;
  logic                out_valid_q;
  logic                out_valid_d;
  logic                pop;
  logic [   WIDTH-1:0] ram_rd_data;

  // ---------------------------------------------------------------------------------------
  // Write domain: full when the write pointer is DEPTH ahead of the synchronized read
  // pointer (Gray: the two top bits inverted, the rest equal).
  // ---------------------------------------------------------------------------------------
  assign in_ready_o = (wptr_gray_q !=
                       {~rptr_gray_wsync[PTR_BITS-1 -: 2], rptr_gray_wsync[PTR_BITS-3:0]});
  assign push = in_valid_i && in_ready_o;
  assign wptr_bin_d = wptr_bin_q + 1'b1;

  always_ff @(posedge wclk_i or negedge wrst_ni) begin
    if (!wrst_ni) begin
      wptr_bin_q  <= '0;
      wptr_gray_q <= '0;
    end else if (push) begin
      wptr_bin_q  <= wptr_bin_d;
      wptr_gray_q <= bin2gray(wptr_bin_d);
    end
  end

  // Entry storage: written at the write pointer on wclk_i, read at the read pointer on
  // rclk_i. A read address never equals the address being written: the write side writes
  // only places the synchronized read pointer shows free, the read side reads only
  // entries the synchronized write pointer shows written.
  idn_ram_2clk #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .wr_clk_i (wclk_i),
      .wr_en_i  (push),
      .wr_addr_i(wptr_bin_q[ADDR_BITS-1:0]),
      .wr_data_i(in_data_i),
      .rd_clk_i (rclk_i),
      .rd_en_i  (ram_rd),
      .rd_addr_i(rptr_bin_q[ADDR_BITS-1:0]),
      .rd_data_o(ram_rd_data)
  );

  idn_sync #(
      .WIDTH(PTR_BITS)
  ) u_rptr_sync (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   (rptr_gray_q),
      .q_o   (rptr_gray_wsync)
  );

  // ---------------------------------------------------------------------------------------
  // Read domain: the RAM holds entries while the read pointer differs from the
  // synchronized write pointer. The head entry moves into the output stage (the RAM's
  // read register, which holds until the next read) when the stage is empty or is being
  // popped; the read pointer counts the entries moved, so a place is freed to the write
  // side once its entry is in the output stage.
  // ---------------------------------------------------------------------------------------
  assign ram_valid   = (rptr_gray_q != wptr_gray_rsync);
  assign out_valid_o = out_valid_q;
  assign pop         = out_valid_o && out_ready_i;
  assign ram_rd      = ram_valid && (!out_valid_q || pop);
  assign rptr_bin_d  = rptr_bin_q + 1'b1;
  assign out_valid_d = ram_rd || (out_valid_q && !pop);
  assign out_data_o  = T'(ram_rd_data);

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      rptr_bin_q  <= '0;
      rptr_gray_q <= '0;
    end else if (ram_rd) begin
      rptr_bin_q  <= rptr_bin_d;
      rptr_gray_q <= bin2gray(rptr_bin_d);
    end
  end

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
    end
  end

  idn_sync #(
      .WIDTH(PTR_BITS)
  ) u_wptr_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (wptr_gray_q),
      .q_o   (wptr_gray_rsync)
  );

`ifndef SYNTHESIS
  // Occupancy as each side sees it; the synchronized pointer lags, so both are bounds.
  logic [PTR_BITS-1:0] wfill;
  logic [PTR_BITS-1:0] rfill;
  assign wfill = wptr_bin_q - gray2bin(rptr_gray_wsync);
  assign rfill = gray2bin(wptr_gray_rsync) - rptr_bin_q;

  default disable iff (!wrst_ni); assert_write_side_never_overfills :
  assert property (@(posedge wclk_i) wfill <= PTR_BITS'(DEPTH));
  assert_no_push_when_full :
  assert property (@(posedge wclk_i) push |-> (wfill < PTR_BITS'(DEPTH)));
  assert_in_valid_held_until_ready :
  assert property (@(posedge wclk_i) (in_valid_i && !in_ready_o) |=> in_valid_i);
  assert_in_data_stable_until_ready :
  assert property (@(posedge wclk_i) (in_valid_i && !in_ready_o) |=> $stable(in_data_i));
  assert_read_side_never_overfills :
  assert property (@(posedge rclk_i) disable iff (!rrst_ni) rfill <= PTR_BITS'(DEPTH));
  assert_no_ram_read_when_empty :
  assert property (@(posedge rclk_i) disable iff (!rrst_ni) ram_rd |-> (rfill != '0));
  assert_out_held_until_ready :
  assert property (@(posedge rclk_i) disable iff (!rrst_ni)
    (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(
      out_data_o
  )));
  // The pointers that cross change one bit per cycle of their own clock, so every sample
  // in the other domain is the old or the new value.
  assert_write_gray_pointer_moves_one_bit :
  assert property (@(posedge wclk_i) $onehot0(wptr_gray_q ^ $past(wptr_gray_q)));
  assert_read_gray_pointer_moves_one_bit :
  assert property (@(posedge rclk_i) disable iff (!rrst_ni) $onehot0(
      rptr_gray_q ^ $past(rptr_gray_q)
  ));
`endif

endmodule
