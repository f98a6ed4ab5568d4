# =============================================================================
# hwd_trk_slice.sby : tracker slice completion and chain proofs at small size
# =============================================================================

# Proved by k-induction, with the table and order invariants of the checker
# as the strengthening that abc pdr does not find in time.
[tasks]
complete
chain

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
complete: read_slang -G Chain=0 -D SYNTHESIS -D HWD_SMALL --top hwd_trk_slice_chk -I . hwd_pkg.sv hwd_trk_pkg.sv hwd_trk_ffs.sv hwd_trk_rr.sv hwd_trk_rx.sv hwd_trk_sched.sv hwd_trk_slice.sv hwd_trk_slice_chk.sv
chain: read_slang -G Complete=0 -D SYNTHESIS -D HWD_SMALL --top hwd_trk_slice_chk -I . hwd_pkg.sv hwd_trk_pkg.sv hwd_trk_ffs.sv hwd_trk_rr.sv hwd_trk_rx.sv hwd_trk_sched.sv hwd_trk_slice.sv hwd_trk_slice_chk.sv
prep -top hwd_trk_slice_chk
memory_map
opt -fast

[files]
../../rtl/pkg/hwd_pkg.sv
../../rtl/common/hwd_assert.svh
../../rtl/trk/hwd_trk_pkg.sv
../../rtl/trk/hwd_trk_ffs.sv
../../rtl/trk/hwd_trk_rr.sv
../../rtl/trk/hwd_trk_rx.sv
../../rtl/trk/hwd_trk_sched.sv
../../rtl/trk/hwd_trk_slice.sv
hwd_trk_slice_chk.sv
