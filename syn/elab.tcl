# =============================================================================
# elab.tcl : structural checks of the whole design
# =============================================================================

yosys read_slang -D SYNTHESIS --top hwd_dcoh -f $::env(HWD_ROOT)/rtl/hwd_dcoh.f $::env(HWD_ROOT)/syn/hwd_macros_bb.sv
yosys hierarchy -check -top hwd_dcoh
yosys proc
yosys flatten

# latches, combinational loops, conflicting drivers
yosys check -assert -nolatches

# Undriven bits that something reads. The undefined defaults that proc leaves
# in if/else trees are folded first, and a placeholder that drives nothing is
# swept before the count, so only a read of an undriven bit remains.
yosys opt_expr -mux_undef
yosys opt_muxtree
yosys opt_clean -purge
yosys setundef -undriven -anyconst
yosys opt_clean -purge
yosys select -assert-none t:\$anyconst
