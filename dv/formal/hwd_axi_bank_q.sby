# =============================================================================
# hwd_axi_bank_q.sby : retry list room check of the bank queue
# =============================================================================

# Bounded to 12 cycles after reset, which covers every list filling and
# draining once. Neither abc pdr nor k-induction at depth 12 closes the proof
# unbounded, because induction starts from list states that reset never
# reaches and the checker does not yet carry invariants that exclude them.
[tasks]
bmc

[options]
mode bmc
depth 12

[engines]
smtbmc yices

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
