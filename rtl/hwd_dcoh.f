+incdir+${HWD_ROOT}/rtl/common
${HWD_ROOT}/rtl/pkg/hwd_pkg.sv
${HWD_ROOT}/rtl/common/hwd_rst_sync.sv
${HWD_ROOT}/rtl/common/hwd_fifo.sv
${HWD_ROOT}/rtl/common/hwd_sram_sp.sv
${HWD_ROOT}/rtl/common/hwd_rf_1r1w.sv
${HWD_ROOT}/rtl/common/hwd_rr_arb.sv
${HWD_ROOT}/rtl/axi/hwd_axi_pkg.sv
${HWD_ROOT}/rtl/axi/hwd_axi_free.sv
${HWD_ROOT}/rtl/axi/hwd_axi_order.sv
${HWD_ROOT}/rtl/axi/hwd_axi_step.sv
${HWD_ROOT}/rtl/axi/hwd_axi_fill_land.sv
${HWD_ROOT}/rtl/axi/hwd_axi_spill.sv
${HWD_ROOT}/rtl/axi/hwd_axi_rd_split.sv
${HWD_ROOT}/rtl/axi/hwd_axi_rd_buf.sv
${HWD_ROOT}/rtl/axi/hwd_axi_wr.sv
${HWD_ROOT}/rtl/axi/hwd_axi_bank_q.sv
${HWD_ROOT}/rtl/axi/hwd_axi_port.sv
${HWD_ROOT}/rtl/pipe/hwd_pipe_pkg.sv
${HWD_ROOT}/rtl/pipe/hwd_bank_arb.sv
${HWD_ROOT}/rtl/pipe/hwd_bank_tags.sv
${HWD_ROOT}/rtl/pipe/hwd_bank_decide.sv
${HWD_ROOT}/rtl/pipe/hwd_bank_answer.sv
${HWD_ROOT}/rtl/pipe/hwd_bank_pipe.sv
${HWD_ROOT}/rtl/data/hwd_fill_queue.sv
${HWD_ROOT}/rtl/data/hwd_data_array.sv
${HWD_ROOT}/rtl/trk/hwd_trk_pkg.sv
${HWD_ROOT}/rtl/trk/hwd_trk_ffs.sv
${HWD_ROOT}/rtl/trk/hwd_trk_rr.sv
${HWD_ROOT}/rtl/trk/hwd_trk_rx.sv
${HWD_ROOT}/rtl/trk/hwd_trk_sched.sv
${HWD_ROOT}/rtl/trk/hwd_trk_slice.sv
${HWD_ROOT}/rtl/vb/hwd_victim_offer.sv
${HWD_ROOT}/rtl/vb/hwd_victim_buf.sv
${HWD_ROOT}/rtl/snp/hwd_snoop_age.sv
${HWD_ROOT}/rtl/snp/hwd_snoop_dbuf.sv
${HWD_ROOT}/rtl/snp/hwd_snoop_eng.sv
${HWD_ROOT}/rtl/chan/hwd_credit_tx.sv
${HWD_ROOT}/rtl/chan/hwd_credit_rx.sv
${HWD_ROOT}/rtl/chan/hwd_d2h_tx.sv
${HWD_ROOT}/rtl/chan/hwd_h2d_req.sv
${HWD_ROOT}/rtl/chan/hwd_h2d_rsp.sv
${HWD_ROOT}/rtl/chan/hwd_h2d_data.sv
${HWD_ROOT}/rtl/chan/hwd_err_log.sv
${HWD_ROOT}/rtl/chan/hwd_flush.sv
${HWD_ROOT}/rtl/chan/hwd_regs.sv
${HWD_ROOT}/rtl/chan/hwd_chan_ctrl.sv
${HWD_ROOT}/rtl/top/hwd_dcoh.sv
