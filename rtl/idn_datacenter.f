+incdir+rtl/include
+incdir+rtl/frontend
rtl/pkg/idn_cfg_pkg.sv
rtl/pkg/idn_enc_pkg.sv
rtl/codec/idn_bch_tables_pkg.sv
rtl/codec/idn_gf_pkg.sv
rtl/common/idn_ram_asap7_pkg.sv
rtl/common/idn_secded_pkg.sv
rtl/frontend/idn_fe_pkg.sv
rtl/chanseq/idn_seq_pkg.sv
rtl/regs/idn_regfile_pkg.sv
rtl/common/idn_ram_2p_asap7_macro.sv
rtl/common/idn_ram_2p_asap7.sv
rtl/common/idn_ram_2clk.sv
rtl/common/idn_sync.sv
rtl/common/idn_pulse_sync.sv
rtl/common/idn_fifo_async.sv
rtl/common/idn_fifo_sync.sv
rtl/common/idn_ram_2p.sv
rtl/common/idn_fifo_sync_ram.sv
rtl/common/idn_hs_sync.sv
rtl/common/idn_ram_1p_asap7_macro.sv
rtl/common/idn_ram_1p_asap7.sv
rtl/common/idn_ram_1p.sv
rtl/common/idn_rr_arb.sv
rtl/common/idn_secded_enc.sv
rtl/common/idn_secded_dec.sv
rtl/common/idn_rst_sync.sv
rtl/common/idn_stream_arb.sv
rtl/common/idn_stream_reg.sv
rtl/bufmgr/idn_buf_bank.sv
rtl/bufmgr/idn_buf_credit.sv
rtl/bufmgr/idn_buf_freelist.sv
rtl/bufmgr/idn_buf_port.sv
rtl/bufmgr/idn_bufmgr.sv
rtl/phy/idn_phy_guard.sv
rtl/phy/idn_phy_rx_wr.sv
rtl/phy/idn_scrambler.sv
rtl/phy/idn_phy_rx.sv
rtl/phy/idn_phy_tx_timing.sv
rtl/phy/idn_phy_tx.sv
rtl/phy/idn_phy_adapter.sv
rtl/chanseq/idn_seq_bus_arb.sv
rtl/chanseq/idn_seq_die_din.sv
rtl/chanseq/idn_seq_die_chain.sv
rtl/chanseq/idn_seq_die_jobs.sv
rtl/chanseq/idn_seq_die_flow.sv
rtl/chanseq/idn_seq_die_frames.sv
rtl/chanseq/idn_seq_die_phase.sv
rtl/chanseq/idn_seq_die_poll.sv
rtl/chanseq/idn_seq_die_slots.sv
rtl/chanseq/idn_seq_die_status.sv
rtl/chanseq/idn_seq_die_susp.sv
rtl/chanseq/idn_seq_die_ctx.sv
rtl/chanseq/idn_seq_op_enc.sv
rtl/chanseq/idn_chan_seq.sv
rtl/sched/idn_sched_chan.sv
rtl/sched/idn_sched_cam.sv
rtl/sched/idn_sched_dieq.sv
rtl/sched/idn_die_sched.sv
rtl/codec/idn_bch_encsyn.sv
rtl/codec/idn_chien.sv
rtl/codec/idn_chien_pool.sv
rtl/codec/idn_codec_enc_wr.sv
rtl/codec/idn_crc32_par.sv
rtl/codec/idn_codec_lane_ctrl.sv
rtl/codec/idn_codec_pair.sv
rtl/codec/idn_codec_rsp.sv
rtl/codec/idn_codec_rx_chan.sv
rtl/codec/idn_corr_crc.sv
rtl/codec/idn_corr_rmw.sv
rtl/codec/idn_corr.sv
rtl/codec/idn_kes_ibm.sv
rtl/codec/idn_kes_pool.sv
rtl/codec/idn_codec_ctx.sv
rtl/codec/idn_codec_dec.sv
rtl/codec/idn_codec.sv
rtl/dma/idn_axi_cdc.sv
rtl/dma/idn_dma_desc_rob.sv
rtl/dma/idn_dma_id_alloc.sv
rtl/dma/idn_dma_presc.sv
rtl/dma/idn_dma_wait.sv
rtl/dma/idn_dma_tmo.sv
rtl/dma/idn_dma_jobs.sv
rtl/dma/idn_dma_walk.sv
rtl/dma/idn_dma_ax_reg.sv
rtl/dma/idn_dma_rd_r.sv
rtl/dma/idn_dma_rd.sv
rtl/dma/idn_dma_wr_data.sv
rtl/dma/idn_dma_wr_cpl.sv
rtl/dma/idn_dma_wr_aw.sv
rtl/dma/idn_dma_wr.sv
rtl/dma/idn_dma.sv
rtl/frontend/idn_fe_abortq.sv
rtl/frontend/idn_fe_cpl.sv
rtl/frontend/idn_fe_ctrl.sv
rtl/frontend/idn_fe_desc_err.sv
rtl/frontend/idn_fe_drr.sv
rtl/frontend/idn_fe_regul.sv
rtl/frontend/idn_fe_fetch.sv
rtl/recovery/idn_recovery.sv
rtl/frontend/idn_fe_late.sv
rtl/frontend/idn_fe_abort.sv
rtl/frontend/idn_fe_merge.sv
rtl/frontend/idn_fe_evtsrc.sv
rtl/frontend/idn_fe_actq.sv
rtl/frontend/idn_fe_flow.sv
rtl/frontend/idn_fe_prog.sv
rtl/frontend/idn_fe_rstord.sv
rtl/frontend/idn_fe_order.sv
rtl/frontend/idn_fe_ppend.sv
rtl/frontend/idn_fe_schedq.sv
rtl/frontend/idn_fe_tagtab.sv
rtl/frontend/idn_frontend.sv
rtl/regs/idn_apb_cdc.sv
rtl/regs/idn_regs_irq.sv
rtl/regs/idn_regs_stats.sv
rtl/regs/idn_regfile.sv
rtl/top/idn_top.sv
rtl/top/idn_top_flat.sv
rtl/top/idn_top_datacenter.sv
