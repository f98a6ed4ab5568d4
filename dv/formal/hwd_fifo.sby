# =============================================================================
# hwd_fifo.sby : FIFO proof at depths 3 and 4
# =============================================================================

[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D SYNTHESIS -G Depth=3 --top hwd_fifo_chk hwd_fifo.sv hwd_fifo_chk.sv
depth4: read_slang -D SYNTHESIS -G Depth=4 --top hwd_fifo_chk hwd_fifo.sv hwd_fifo_chk.sv
prep -top hwd_fifo_chk

[files]
../../rtl/common/hwd_fifo.sv
../../rtl/common/hwd_assert.svh
hwd_fifo_chk.sv
