// idn_dv_binds: binds the protocol checkers to every instance of the environment's
// interfaces, the resource probe to the buffer manager (free frames) and the tag table
// (busy tags), the block-order probe to the block-order unit, the release probe to the
// codec response port of idn_top, the flush probe to every PHY adapter, the cover-point
// probes to the solver pool, the die contexts and the tag table, the buffer bit-flip
// injector to every single-port RAM (it acts only in the sector buffer's banks), and the
// command-memory bit-flip injector to every two-port RAM model (it acts only in the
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
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .tx_valid_i   (tx_valid),
    .tx_i         (tx),
    .credit_i     (credit),
    .credit_lost_i(credit_lost)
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

// Cover-point events where the RTL shows them (idn_dv_cov_probe): the solver pool takes a
// sector whose t differs from the last one taken while a solver is busy; in a die context,
// a read waiting to suspend the die's program or erase (which waits busy) within 32 cycles
// of that die's operation time-out; at the tag table, an AXI error on a command that has
// retried and a decoded sector of an aborted read still arriving.
bind idn_kes_pool idn_dv_cov_probe #(
    .ID  (idn_dv_cfg_pkg::COV_T_CHANGE_BUSY),
    .KIND(1)
) u_dv_cov_t_change (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .a_i   (syn_valid_i && syn_ready_o),
    .b_i   (~sol_free != '0),
    .val_i (32'(syn_i.t))
);

bind idn_seq_die_ctx idn_dv_cov_probe #(
    .ID    (idn_dv_cfg_pkg::COV_SUSP_TIMEOUT),
    .KIND  (2),
    .WINDOW(32)
) u_dv_cov_susp_tmo (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .a_i   (pre_valid && pe_wait),
    .b_i   (poll_timeout),
    .val_i ('0)
);

bind idn_fe_tagtab idn_dv_cov_probe #(
    .ID  (idn_dv_cfg_pkg::COV_AXI_ERR_RETRY),
    .KIND(0)
) u_dv_cov_axi_retry (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .a_i   (upd_valid_o && upd_axi_err_i && (upd_prog_o.retries != '0)),
    .b_i   (1'b0),
    .val_i ('0)
);

bind idn_fe_tagtab idn_dv_cov_probe #(
    .ID  (idn_dv_cfg_pkg::COV_ABORT_DOUT),
    .KIND(0)
) u_dv_cov_abort_dout (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .a_i   (upd_valid_o && upd_busy_o && upd_abort_o &&
            (upd_evt_o.kind == idn_fe_pkg::EVT_CODEC)),
    .b_i   (1'b0),
    .val_i ('0)
);

// The block-order unit's inserts behind a pending command and its chain events
// (idn_dv_order_probe), for the test of inserts in a chain exit's cycle.
bind idn_fe_order idn_dv_order_probe u_dv_order_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ins_i (a2_valid_q && hit_any),
    .evt_i (lv_valid_q),
    .exit_i(lv_exit)
);

// The flushes of each PHY adapter, its PEV_TIMEOUT events and expired flush waits
// (idn_dv_flush_probe), for the tests of transmit credits around a channel reset, and its
// check that no entry reaches the PHY from a time-out to the end of its flush.
bind idn_phy_adapter idn_dv_flush_probe u_dv_flush_probe (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pev_timeout_i  (pevt_valid_o && (pevt_o.kind == idn_enc_pkg::PEV_TIMEOUT)),
    .flush_i        (flush_i),
    .flush_done_i   (flush_done_o),
    .flush_timeout_i(flush_timeout_o),
    .tx_valid_i     (phy_tx_valid_o)
);

// The descriptors handed over from the fetch unit to validation (idn_dv_hand_probe), for
// the ring-share and ring-regulator measurements.
bind idn_frontend idn_dv_hand_probe u_dv_hand_probe (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fire_i(stage_valid && stage_ready),
    .ring_i(stage.ring),
    .opcode_i(stage.desc.opcode),
    .mask_i(stage.desc.sector_mask)
);

// The bit-flip injectors reach into the RAM wrappers' behavioural arrays; a build with the
// ASAP7 macro tiling (IDN_ASAP7_MACROS_SIM) has none, and its tests inject no flips.
`ifndef IDN_ASAP7_MACROS_SIM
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
`endif
