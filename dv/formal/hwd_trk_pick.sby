# =============================================================================
# hwd_trk_pick.sby : tracker picker proofs
# =============================================================================

[tasks]
width64
width8

[options]
mode prove

[engines]
abc pdr

[script]
width64: read_slang -D SYNTHESIS -G Width=64 --top hwd_trk_pick_chk hwd_trk_ffs.sv hwd_trk_rr.sv hwd_trk_pick_chk.sv
width8: read_slang -D SYNTHESIS -G Width=8 --top hwd_trk_pick_chk hwd_trk_ffs.sv hwd_trk_rr.sv hwd_trk_pick_chk.sv
prep -top hwd_trk_pick_chk

[files]
../../rtl/trk/hwd_trk_ffs.sv
../../rtl/trk/hwd_trk_rr.sv
hwd_trk_pick_chk.sv
