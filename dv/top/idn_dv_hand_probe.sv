// idn_dv_hand_probe: bound into the front end (idn_frontend), records in idn_dv_cfg_pkg
// every descriptor the fetch unit hands over to validation (the stage handshake between
// idn_fe_fetch and idn_fe_ctrl, where the weighted round-robin and the ring regulators
// decide which ring is served): the core cycle counted since reset, the ring, the opcode
// and the sector mask, while hand_record is set. The tests compute each descriptor's
// charge from the descriptor (doc/interfaces.rst), not from the design's regulator state.
module idn_dv_hand_probe (
    input logic        clk_i,
    input logic        rst_ni,
    // Bound signals.
    input logic        fire_i,
    input logic [ 1:0] ring_i,
    input logic [ 3:0] opcode_i,
    input logic [15:0] mask_i
);
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idn_dv_cfg_pkg::hand_cycle = 0;
    end else begin
      idn_dv_cfg_pkg::hand_cycle++;
      if (fire_i && idn_dv_cfg_pkg::hand_record) begin
        idn_dv_cfg_pkg::hand_rec_t r;
        r.at = idn_dv_cfg_pkg::hand_cycle;
        r.ring = ring_i;
        r.opcode = opcode_i;
        r.mask = mask_i;
        idn_dv_cfg_pkg::hand_log.push_back(r);
      end
    end
  end
endmodule
