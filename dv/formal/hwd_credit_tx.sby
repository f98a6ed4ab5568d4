# =============================================================================
# hwd_credit_tx.sby : D2H credit counter proof
# =============================================================================

[tasks]
width8
width3

[options]
mode prove

[engines]
abc pdr

[script]
width8: read_slang -D SYNTHESIS -G Width=8 --top hwd_credit_tx_chk hwd_pkg.sv hwd_credit_tx.sv hwd_credit_tx_chk.sv
width3: read_slang -D SYNTHESIS -G Width=3 --top hwd_credit_tx_chk hwd_pkg.sv hwd_credit_tx.sv hwd_credit_tx_chk.sv
prep -top hwd_credit_tx_chk

[files]
../../rtl/pkg/hwd_pkg.sv
../../rtl/chan/hwd_credit_tx.sv
../../rtl/common/hwd_assert.svh
hwd_credit_tx_chk.sv
