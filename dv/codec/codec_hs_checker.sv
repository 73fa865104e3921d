// codec_hs_checker: valid/ready rules of doc/interfaces.rst on one stream: valid and ready
// never unknown, valid held until ready, payload stable and known while valid waits.
// Sampled on smp_clk_i, a clock placed after the bench's drive point where the values for
// the coming rising edge of the core clock are settled. Counts its failures in errors_o.
module codec_hs_checker #(
    parameter int    W    = 1,
    parameter string NAME = "stream"
) (
    input  logic         smp_clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  logic         ready_i,
    input  logic [W-1:0] payload_i,
    output int           errors_o
);

  logic handshake_known;
  logic waiting;
  logic payload_known;

  assign handshake_known = !$isunknown({valid_i, ready_i});
  assign waiting         = valid_i && !ready_i;
  assign payload_known   = !$isunknown(payload_i);

  initial errors_o = 0;

  valid_and_ready_known_a :
  assert property (@(posedge smp_clk_i) disable iff (!rst_ni) handshake_known)
  else begin
    errors_o++;
    $display("ERROR: %0t: %s: valid or ready unknown", $time, NAME);
  end

  valid_held_until_ready_a :
  assert property (@(posedge smp_clk_i) disable iff (!rst_ni) waiting |=> valid_i)
  else begin
    errors_o++;
    $display("ERROR: %0t: %s: valid dropped before ready", $time, NAME);
  end

  payload_stable_while_waiting_a :
  assert property (@(posedge smp_clk_i) disable iff (!rst_ni) waiting |=> $stable(payload_i))
  else begin
    errors_o++;
    $display("ERROR: %0t: %s: payload changed before ready", $time, NAME);
  end

  payload_known_while_valid_a :
  assert property (@(posedge smp_clk_i) disable iff (!rst_ni) valid_i |-> payload_known)
  else begin
    errors_o++;
    $display("ERROR: %0t: %s: payload unknown while valid", $time, NAME);
  end

endmodule
