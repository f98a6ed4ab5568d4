+incdir+${HWD_ROOT}/rtl/common
${HWD_ROOT}/rtl/pkg/hwd_pkg.sv
${HWD_ROOT}/rtl/common/hwd_rst_sync.sv
${HWD_ROOT}/rtl/common/hwd_fifo.sv
${HWD_ROOT}/rtl/common/hwd_sram_sp.sv
${HWD_ROOT}/rtl/common/hwd_rf_1r1w.sv
${HWD_ROOT}/rtl/axi/hwd_axi_port.sv
${HWD_ROOT}/rtl/pipe/hwd_bank_pipe.sv
${HWD_ROOT}/rtl/data/hwd_data_array.sv
${HWD_ROOT}/rtl/trk/hwd_trk_slice.sv
${HWD_ROOT}/rtl/vb/hwd_victim_buf.sv
${HWD_ROOT}/rtl/snp/hwd_snoop_eng.sv
${HWD_ROOT}/rtl/chan/hwd_chan_ctrl.sv
${HWD_ROOT}/rtl/top/hwd_dcoh.sv
