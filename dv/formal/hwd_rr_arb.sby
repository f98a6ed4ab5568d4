# =============================================================================
# hwd_rr_arb.sby : round-robin arbiter proof, four requesters
# =============================================================================

[tasks]
req4

[options]
mode prove

[engines]
abc pdr

[script]
req4: read_slang -D SYNTHESIS -G NumReq=4 --top hwd_rr_arb_chk hwd_rr_arb.sv hwd_rr_arb_chk.sv
prep -top hwd_rr_arb_chk

[files]
../../rtl/common/hwd_rr_arb.sv
../../rtl/common/hwd_assert.svh
hwd_rr_arb_chk.sv
