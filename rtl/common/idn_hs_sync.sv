// idn_hs_sync: four-phase request/acknowledge handshake synchronizer carrying one payload
// of type T from the source clock domain to the destination clock domain.
// The source captures the payload on src_valid_i && src_ready_o and raises req; req
// crosses through idn_sync; the destination offers the captured payload (held stable in
// the source domain while req is high) until dst_ready_i, then raises ack; ack crosses
// back; the source drops req; the destination drops ack once req is seen low; the source
// is ready again once ack is seen low.
// Latency: about two destination cycles to dst_valid_o; a full transfer cycle takes about
// three cycles of each clock before the next one can start. One transfer at a time.
// Handshakes: valid/ready on both sides.
module idn_hs_sync #(
    parameter type T = logic
) (
    // Source domain
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_valid_i,
    output logic src_ready_o,
    input  T     src_data_i,
    // Destination domain
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_valid_o,
    input  logic dst_ready_i,
    output T     dst_data_o
);

  if ($bits(T) < 1) begin : gen_type_check
    $error("idn_hs_sync: T must have at least one bit");
  end

  T     data_q;
  logic src_req_q;
  logic src_ack_sync;
  logic dst_req_sync;
  logic dst_ack_q;
  logic src_fire;
  logic dst_fire;

  // ---------------------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------------------
  assign src_ready_o = !src_req_q && !src_ack_sync;
  assign src_fire    = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_fire) begin
      src_req_q <= 1'b1;
    end else if (src_ack_sync) begin
      src_req_q <= 1'b0;
    end
  end

  // Payload register: changes only on src_fire, while req and ack are both low, so it is
  // stable whenever the destination may sample it.
  always_ff @(posedge src_clk_i) begin
    if (src_fire) begin
      data_q <= src_data_i;
    end
  end

  idn_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------------------
  idn_sync #(
      .WIDTH(1)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  assign dst_valid_o = dst_req_sync && !dst_ack_q;
  assign dst_data_o  = data_q;
  assign dst_fire    = dst_valid_o && dst_ready_i;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_fire) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req_sync) begin
      dst_ack_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!src_rst_ni); assert_src_valid_held_until_ready :
  assert property (@(posedge src_clk_i) (src_valid_i && !src_ready_o) |=> src_valid_i);
  assert_src_data_stable_until_ready :
  assert property (@(posedge src_clk_i) (src_valid_i && !src_ready_o) |=> $stable(src_data_i));
  assert_payload_stable_while_req :
  assert property (@(posedge src_clk_i) (src_req_q && !src_fire) |=> $stable(data_q));
  assert_dst_valid_held_until_ready :
  assert property (@(posedge dst_clk_i)
    disable iff (!dst_rst_ni)
    (dst_valid_o && !dst_ready_i) |=> dst_valid_o);
  assert_dst_data_stable_until_ready :
  assert property (@(posedge dst_clk_i)
    disable iff (!dst_rst_ni)
    (dst_valid_o && !dst_ready_i) |=> $stable(
      dst_data_o
  ));
  assert_dst_one_transfer_per_request :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_fire |=> !dst_valid_o);
`endif

endmodule
