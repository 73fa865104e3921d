// idn_dv_binds: binds the protocol checkers to every instance of the environment's
// interfaces, the resource probe to the buffer manager (free frames) and the tag table
// (busy tags), the release probe to the codec response port of idn_top, and the buffer
// bit-flip injector to every single-port RAM (it acts only in the sector buffer's banks),
// and the command-memory bit-flip injector to every two-port RAM model (it acts only in the
// instance a test's request names).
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

// The binds below reach into RTL modules that a synthesized netlist does not keep by
// name; the gate-level build (IDN_DV_GATE) leaves them out.
`ifndef IDN_DV_GATE
bind idn_bufmgr idn_dv_res_probe u_dv_frame_probe (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .free_frames_i        (32'(free_frames_o)),
    .free_frames_present_i(1'b1),
    .tags_busy_i          ('0),
    .tags_present_i       (1'b0)
);

bind idn_fe_tagtab idn_dv_res_probe u_dv_tag_probe (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .free_frames_i        ('0),
    .free_frames_present_i(1'b0),
    .tags_busy_i          (256'(busy_o)),
    .tags_present_i       (1'b1)
);

bind idn_top idn_dv_rel_probe u_dv_rel_probe (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (codec_rsp_valid),
    .ready_i (codec_rsp_ready),
    .tag_i   (32'(codec_rsp.tag)),
    .sector_i(32'(codec_rsp.sector)),
    .slot_i  (32'(codec_rsp.slot)),
    .dec_i   (codec_rsp.mode == idn_enc_pkg::CODEC_DEC)
);

bind idn_ram_1p idn_dv_buf_flip #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_dv_buf_flip (.clk_i(clk_i));

bind idn_ram_2clk idn_dv_cmem_flip #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_dv_cmem_flip (
    .clk_i    (wr_clk_i),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(32'(wr_addr_i))
);
`endif
