// idn_dv_flush_probe: bound into every PHY adapter (idn_phy_adapter); its channel is the
// index of gen_channel in its instance path. Counts in idn_dv_cfg_pkg, per channel, the
// PEV_TIMEOUT events the adapter sends, the flushes started (flush_i rises) and ended
// (flush_done_o rises) and the expired flush waits (flush_timeout_o pulses), records the
// PHY cycle of the last PEV_TIMEOUT and of the last flush start, and logs at each flush end
// the transmit FIFO slots the channel's PHY model held then (idn_dv_cfg_pkg::phy_tx_held:
// entries not yet played or with their credit still owed). Checks the stop of a time-out
// (the PHY adapter chapter, "Bounded waits" and "Flush"): from the cycle after a PEV_TIMEOUT
// leaves the adapter through the first cycle after its flush's flush_done_o, no entry
// reaches the PHY (an entry leaves one cycle after the step that writes it: one written in
// the cycle of the expiry leaves before the event does, and an op taken after the flush
// writes its first entry a cycle later still).
module idn_dv_flush_probe (
    input logic clk_i,
    input logic rst_ni,
    // Bound signals.
    input logic pev_timeout_i,
    input logic flush_i,
    input logic flush_done_i,
    input logic flush_timeout_i,
    // Transmit entry to the PHY
    input logic tx_valid_i
);
  int   ch;
  logic flush_q;
  logic done_q;
  // From the cycle after a PEV_TIMEOUT through the first cycle after flush_done_o.
  logic stopped_q;

  initial ch = idn_dv_cfg_pkg::index_in_path($sformatf("%m"), "gen_channel[", "]");

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q   <= 1'b0;
      done_q    <= 1'b0;
      stopped_q <= 1'b0;
    end else if (ch >= 0 && ch < int'(idn_dv_cfg_pkg::NUM_CH)) begin
      idn_dv_cfg_pkg::flush_probe_seen[ch] = 1'b1;
      flush_q <= flush_i;
      done_q  <= flush_done_i;
      if (pev_timeout_i) begin
        stopped_q <= 1'b1;
      end else if (done_q && !flush_done_i) begin
        stopped_q <= 1'b0;
      end
      if (stopped_q && tx_valid_i) idn_dv_cfg_pkg::flush_stopped_entries[ch]++;
      if (pev_timeout_i) begin
        idn_dv_cfg_pkg::flush_pev_timeouts[ch]++;
        idn_dv_cfg_pkg::flush_pev_at[ch] = idn_dv_cfg_pkg::phy_cycle[ch];
      end
      if (flush_i && !flush_q) begin
        idn_dv_cfg_pkg::flush_starts[ch]++;
        idn_dv_cfg_pkg::flush_start_at[ch] = idn_dv_cfg_pkg::phy_cycle[ch];
      end
      if (flush_timeout_i) idn_dv_cfg_pkg::flush_expired[ch]++;
      if (flush_done_i && !done_q) begin
        idn_dv_cfg_pkg::flush_end_rec_t r;
        idn_dv_cfg_pkg::flush_ends[ch]++;
        r.ch   = ch;
        r.held = idn_dv_cfg_pkg::phy_tx_held[ch];
        r.at   = idn_dv_cfg_pkg::phy_cycle[ch];
        idn_dv_cfg_pkg::flush_end_log.push_back(r);
      end
    end
  end

  no_entry_from_timeout_to_flush_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_q |-> !tx_valid_i);
endmodule
