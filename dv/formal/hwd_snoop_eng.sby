# =============================================================================
# hwd_snoop_eng.sby : snoop engine response proofs at small size
# =============================================================================

# Proved by k-induction, with the slot counts of the checker as the invariants
# that make the properties inductive. abc pdr finds them too slowly.
[tasks]
once
bound

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
once: read_slang -D SYNTHESIS -D HWD_SMALL --top hwd_snoop_eng_chk -I . hwd_pkg.sv hwd_snoop_age.sv hwd_snoop_dbuf.sv hwd_snoop_eng.sv hwd_snoop_eng_chk.sv
bound: read_slang -G Bound=1 -D SYNTHESIS -D HWD_SMALL --top hwd_snoop_eng_chk -I . hwd_pkg.sv hwd_snoop_age.sv hwd_snoop_dbuf.sv hwd_snoop_eng.sv hwd_snoop_eng_chk.sv
prep -top hwd_snoop_eng_chk
memory_map
opt -fast

[files]
../../rtl/pkg/hwd_pkg.sv
../../rtl/common/hwd_assert.svh
../../rtl/snp/hwd_snoop_age.sv
../../rtl/snp/hwd_snoop_dbuf.sv
../../rtl/snp/hwd_snoop_eng.sv
hwd_snoop_eng_chk.sv
