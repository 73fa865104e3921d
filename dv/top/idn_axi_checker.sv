// idn_axi_checker: concurrent protocol checks of the block's AXI4 master port, bound to
// idn_axi_if. Master side: valid held until ready and payload stable on AR, AW and W; INCR
// full-width bursts that never cross 4 KiB; at most axi_max_reads and axi_max_writes bursts
// outstanding, each on a distinct ID below that count. Slave side (the memory model): R
// and B valid held and stable. A violation prints the label and fails the test.
module idn_axi_checker (
    input logic                     clk_i,
    input logic                     rst_ni,
    input idn_dv_cfg_pkg::axi_req_t req_i,
    input idn_dv_cfg_pkg::axi_rsp_t rsp_i
);
  import idn_dv_cfg_pkg::*;

  localparam int unsigned MAX_RD = CFG.axi_max_reads;
  localparam int unsigned MAX_WR = CFG.axi_max_writes;
  localparam int unsigned NUM_IDS = 1 << CFG.axi_id_bits;
  localparam int unsigned PAGE_4K = 4096;

  logic        [NUM_IDS-1:0] rd_id_busy_q;
  logic        [NUM_IDS-1:0] wr_id_busy_q;
  int unsigned               rd_out_q;
  int unsigned               wr_out_q;
  logic                      ar_hs;
  logic                      aw_hs;
  logic                      r_last_hs;
  logic                      b_hs;

  assign ar_hs     = req_i.ar_valid && rsp_i.ar_ready;
  assign aw_hs     = req_i.aw_valid && rsp_i.aw_ready;
  assign r_last_hs = rsp_i.r_valid && req_i.r_ready && rsp_i.r.last;
  assign b_hs      = rsp_i.b_valid && req_i.b_ready;

  function automatic logic crosses_4k(input axi_ax_t ax);
    longint unsigned first;
    longint unsigned last;
    first = longint'(ax.addr) & ~longint'(BUS_BYTES - 1);
    last  = first + (longint'(ax.len) + 1) * BUS_BYTES - 1;
    return (first / PAGE_4K) != (last / PAGE_4K);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_id_busy_q <= '0;
      wr_id_busy_q <= '0;
      rd_out_q     <= 0;
      wr_out_q     <= 0;
    end else begin
      rd_out_q <= rd_out_q + (ar_hs ? 1 : 0) - (r_last_hs ? 1 : 0);
      wr_out_q <= wr_out_q + (aw_hs ? 1 : 0) - (b_hs ? 1 : 0);
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (ar_hs && 32'(req_i.ar.id) == i) rd_id_busy_q[i] <= 1'b1;
        else if (r_last_hs && 32'(rsp_i.r.id) == i) rd_id_busy_q[i] <= 1'b0;
        if (aw_hs && 32'(req_i.aw.id) == i) wr_id_busy_q[i] <= 1'b1;
        else if (b_hs && 32'(rsp_i.b.id) == i) wr_id_busy_q[i] <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Master handshakes.
  ar_valid_is_known :
  assert property (!$isunknown(req_i.ar_valid));
  aw_valid_is_known :
  assert property (!$isunknown(req_i.aw_valid));
  w_valid_is_known :
  assert property (!$isunknown(req_i.w_valid));
  ar_valid_held_until_ready :
  assert property (req_i.ar_valid && !rsp_i.ar_ready |=> req_i.ar_valid);
  ar_payload_stable_while_stalled :
  assert property (req_i.ar_valid && !rsp_i.ar_ready |=> $stable(req_i.ar));
  aw_valid_held_until_ready :
  assert property (req_i.aw_valid && !rsp_i.aw_ready |=> req_i.aw_valid);
  aw_payload_stable_while_stalled :
  assert property (req_i.aw_valid && !rsp_i.aw_ready |=> $stable(req_i.aw));
  w_valid_held_until_ready :
  assert property (req_i.w_valid && !rsp_i.w_ready |=> req_i.w_valid);
  w_payload_stable_while_stalled :
  assert property (req_i.w_valid && !rsp_i.w_ready |=> $stable(req_i.w));

  // Burst shape.
  ar_burst_is_incr :
  assert property (req_i.ar_valid |-> req_i.ar.burst == 2'b01);
  aw_burst_is_incr :
  assert property (req_i.aw_valid |-> req_i.aw.burst == 2'b01);
  ar_burst_is_full_width :
  assert property (req_i.ar_valid |-> 32'(req_i.ar.size) == BUS_SIZE);
  aw_burst_is_full_width :
  assert property (req_i.aw_valid |-> 32'(req_i.aw.size) == BUS_SIZE);
  ar_burst_never_crosses_4k :
  assert property (req_i.ar_valid |-> !crosses_4k(req_i.ar));
  aw_burst_never_crosses_4k :
  assert property (req_i.aw_valid |-> !crosses_4k(req_i.aw));

  // Outstanding bursts and IDs.
  read_id_below_max_reads :
  assert property (ar_hs |-> 32'(req_i.ar.id) < MAX_RD);
  write_id_below_max_writes :
  assert property (aw_hs |-> 32'(req_i.aw.id) < MAX_WR);
  read_id_not_already_outstanding :
  assert property (ar_hs |-> !rd_id_busy_q[req_i.ar.id]);
  write_id_not_already_outstanding :
  assert property (aw_hs |-> !wr_id_busy_q[req_i.aw.id]);
  reads_outstanding_within_max :
  assert property (rd_out_q <= MAX_RD);
  writes_outstanding_within_max :
  assert property (wr_out_q <= MAX_WR);

  // Slave handshakes (the memory model).
  r_valid_held_until_ready :
  assert property (rsp_i.r_valid && !req_i.r_ready |=> rsp_i.r_valid);
  r_payload_stable_while_stalled :
  assert property (rsp_i.r_valid && !req_i.r_ready |=> $stable(rsp_i.r));
  b_valid_held_until_ready :
  assert property (rsp_i.b_valid && !req_i.b_ready |=> rsp_i.b_valid);
  b_payload_stable_while_stalled :
  assert property (rsp_i.b_valid && !req_i.b_ready |=> $stable(rsp_i.b));

endmodule
