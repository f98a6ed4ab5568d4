# =============================================================================
# hwd_axi_port.sby : per-ID R and B order at the port
# =============================================================================

# Bounded to 12 cycles after reset, which is enough for a line of the second
# burst of an ID to reach the port ahead of the first burst's line, and for
# two R bursts or two B responses of one ID to return. An unbounded proof
# with abc pdr does not close within the time limit, even with reads and
# writes proved apart, because its invariant must tie the reference queues
# to the per-ID lists inside the port.
#
# Payload registers without reset start at zero, so that address bits the
# checker holds at zero stay constant and drop out of the model.
[tasks]
small

[options]
mode bmc
depth 12

[engines]
abc &get; &scl; &put; dc2; bmc3

[script]
read_slang -D SYNTHESIS -D HWD_SMALL --top hwd_axi_port_chk -I . hwd_pkg.sv hwd_axi_pkg.sv hwd_fifo.sv hwd_rr_arb.sv hwd_rf_1r1w.sv hwd_axi_step.sv hwd_axi_free.sv hwd_axi_order.sv hwd_axi_rd_split.sv hwd_axi_fill_land.sv hwd_axi_rd_buf.sv hwd_axi_wr.sv hwd_axi_spill.sv hwd_axi_bank_q.sv hwd_axi_port.sv hwd_axi_port_chk.sv
prep -top hwd_axi_port_chk
memory_map
setundef -zero -init
opt_dff
opt_clean

[files]
../../rtl/pkg/hwd_pkg.sv
../../rtl/axi/hwd_axi_pkg.sv
../../rtl/common/hwd_assert.svh
../../rtl/common/hwd_fifo.sv
../../rtl/common/hwd_rr_arb.sv
../../rtl/common/hwd_rf_1r1w.sv
../../rtl/axi/hwd_axi_step.sv
../../rtl/axi/hwd_axi_free.sv
../../rtl/axi/hwd_axi_order.sv
../../rtl/axi/hwd_axi_rd_split.sv
../../rtl/axi/hwd_axi_fill_land.sv
../../rtl/axi/hwd_axi_rd_buf.sv
../../rtl/axi/hwd_axi_wr.sv
../../rtl/axi/hwd_axi_spill.sv
../../rtl/axi/hwd_axi_bank_q.sv
../../rtl/axi/hwd_axi_port.sv
hwd_axi_port_chk.sv
