// idn_phy_checker: concurrent checks of one channel's PHY transmit stream, bound to
// idn_phy_if: entries are pushed only with a credit (at most phy_tx_credits outstanding,
// an entry whose credit the PHY model withheld counted as returned),
// write and read strobes never share an entry, CLE and ALE never both set, command and
// address cycles use beat 0 only and read nothing, read entries open the DQS gate, write
// entries drive DQ.
module idn_phy_checker (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    tx_valid_i,
    input idn_dv_cfg_pkg::phy_tx_t tx_i,
    input logic                    credit_i,
    // A played entry whose credit the PHY model withheld (fault): no longer in flight.
    input logic                    credit_lost_i
);
  import idn_dv_cfg_pkg::*;

  localparam int unsigned CREDITS = CFG.phy_tx_credits;

  int unsigned in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 0;
    end else begin
      in_flight_q <= in_flight_q + (tx_valid_i ? 1 : 0) - (credit_i ? 1 : 0) -
          (credit_lost_i ? 1 : 0);
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); tx_valid_is_known :
  assert property (!$isunknown(tx_valid_i));
  tx_entry_is_known :
  assert property (tx_valid_i |-> !$isunknown(tx_i));
  entries_within_credits :
  assert property (in_flight_q <= CREDITS);
  write_and_read_strobes_exclusive :
  assert property (tx_valid_i |-> !(|tx_i.we && |tx_i.re));
  cle_and_ale_exclusive :
  assert property (tx_valid_i |-> !(tx_i.cle && tx_i.ale));
  command_and_address_use_beat_zero :
  assert property (tx_valid_i && (tx_i.cle || tx_i.ale) |-> (tx_i.we >> 1) == '0 && tx_i.re == '0);
  read_entry_opens_dqs_gate :
  assert property (tx_valid_i && |tx_i.re |-> tx_i.dqs_gate);
  write_entry_drives_dq :
  assert property (tx_valid_i && |tx_i.we |-> tx_i.dq_oe);
  read_entry_releases_dq :
  assert property (tx_valid_i && |tx_i.re |-> !tx_i.dq_oe);

endmodule
