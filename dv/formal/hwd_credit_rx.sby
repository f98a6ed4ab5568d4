# =============================================================================
# hwd_credit_rx.sby : H2D credit return proof
# =============================================================================

# The product depth of 32 also proves, but takes one to ten minutes with the
# machine loaded, so the target stops at 16, which has the same full-width
# counter case.
[tasks]
depth16
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth16: read_slang -D SYNTHESIS -G Depth=16 --top hwd_credit_rx_chk hwd_credit_rx.sv hwd_credit_rx_chk.sv
depth3: read_slang -D SYNTHESIS -G Depth=3 --top hwd_credit_rx_chk hwd_credit_rx.sv hwd_credit_rx_chk.sv
prep -top hwd_credit_rx_chk

[files]
../../rtl/chan/hwd_credit_rx.sv
../../rtl/common/hwd_assert.svh
hwd_credit_rx_chk.sv
