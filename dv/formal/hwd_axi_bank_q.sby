# =============================================================================
# hwd_axi_bank_q.sby : retry list room proof of the bank queue
# =============================================================================

# Not part of make formal. The bounded check is clean for 12 cycles after
# reset, but k-induction at depth 12 fails on unreachable list states and
# abc pdr is still open at frame 13 after 15 minutes.
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -D SYNTHESIS --top hwd_axi_bank_q_chk -I . hwd_pkg.sv hwd_axi_pkg.sv hwd_fifo.sv hwd_axi_bank_q.sv hwd_axi_bank_q_chk.sv
prep -top hwd_axi_bank_q_chk

[files]
../../rtl/pkg/hwd_pkg.sv
../../rtl/axi/hwd_axi_pkg.sv
../../rtl/common/hwd_fifo.sv
../../rtl/common/hwd_assert.svh
../../rtl/axi/hwd_axi_bank_q.sv
hwd_axi_bank_q_chk.sv
