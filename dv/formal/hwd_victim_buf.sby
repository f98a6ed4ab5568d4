# =============================================================================
# hwd_victim_buf.sby : victim entries lost or duplicated by none
# =============================================================================

[tasks]
small

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D HWD_SMALL --top hwd_victim_buf_chk -I . hwd_pkg.sv hwd_victim_offer.sv hwd_victim_buf.sv hwd_victim_buf_chk.sv
prep -top hwd_victim_buf_chk

[files]
../../rtl/pkg/hwd_pkg.sv
../../rtl/common/hwd_assert.svh
../../rtl/vb/hwd_victim_offer.sv
../../rtl/vb/hwd_victim_buf.sv
hwd_victim_buf_chk.sv
