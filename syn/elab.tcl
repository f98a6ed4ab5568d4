# =============================================================================
# elab.tcl : structural checks of the whole design
# =============================================================================

yosys read_slang -D SYNTHESIS --top hwd_dcoh -f $::env(HWD_ROOT)/rtl/hwd_dcoh.f $::env(HWD_ROOT)/syn/hwd_macros_bb.sv
yosys hierarchy -check -top hwd_dcoh
yosys proc
yosys flatten

# latches, combinational loops, conflicting drivers, used nets with no driver
yosys check -assert -nolatches

# Bit-level undriven nets are left to Verilator's UNDRIVEN check in make lint.
# After proc, a struct whose fields are written from two processes shows
# placeholder bits in each, so counting them here would flag correct code.
