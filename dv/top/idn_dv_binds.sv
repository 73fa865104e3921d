// idn_dv_binds: binds the protocol checkers to every instance of the environment's
// interfaces.
module idn_dv_binds;
endmodule

bind idn_axi_if idn_axi_checker u_axi_checker (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (req),
    .rsp_i (rsp)
);

bind idn_apb_if idn_apb_checker u_apb_checker (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (req),
    .rsp_i (rsp)
);

bind idn_phy_if idn_phy_checker u_phy_checker (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .tx_valid_i(tx_valid),
    .tx_i      (tx),
    .credit_i  (credit)
);
