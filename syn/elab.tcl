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

# undriven nets become anyconst cells, so none may appear; the undefined
# defaults that proc leaves in if/else trees are folded away first
yosys opt_expr -mux_undef
yosys opt_muxtree
yosys opt_clean
yosys setundef -undriven -anyconst
yosys select -assert-none t:\$anyconst
