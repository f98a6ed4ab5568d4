# =============================================================================
# elab.tcl : structural checks of the whole design
# =============================================================================

yosys read_slang -D SYNTHESIS --top hwd_dcoh -f $::env(HWD_ROOT)/rtl/hwd_dcoh.f $::env(HWD_ROOT)/syn/hwd_macros_bb.sv
yosys hierarchy -check -top hwd_dcoh
yosys proc
yosys flatten
yosys opt_clean

# latches, combinational loops, conflicting drivers
yosys check -assert -nolatches

# undriven nets become anyconst cells, so none may appear
yosys setundef -undriven -anyconst
yosys select -assert-none t:\$anyconst
