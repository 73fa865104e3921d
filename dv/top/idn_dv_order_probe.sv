// idn_dv_order_probe: bound into the front end's block-order unit (idn_fe_order), records
// in idn_dv_cfg_pkg the core cycle of every insert of a command behind a pending command
// of its block (ins_i) and of every chain event (evt_i: a first link or a release applied
// in that cycle), and counts the inserts that fall in the cycle of a chain exit (exit_i: an
// event that takes its command out of its chain), the case in which the predecessor select
// chooses between the insert's tail and the exiting command's predecessor. The cycle count
// runs from reset.
module idn_dv_order_probe (
    input logic clk_i,
    input logic rst_ni,
    // Bound signals.
    input logic ins_i,
    input logic evt_i,
    input logic exit_i
);
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idn_dv_cfg_pkg::order_cycle = 0;
    end else begin
      idn_dv_cfg_pkg::order_cycle++;
      if (ins_i) idn_dv_cfg_pkg::order_ins_at.push_back(idn_dv_cfg_pkg::order_cycle);
      if (evt_i) idn_dv_cfg_pkg::order_evt_at.push_back(idn_dv_cfg_pkg::order_cycle);
      if (ins_i && exit_i) idn_dv_cfg_pkg::order_ins_on_exit++;
    end
  end
endmodule
