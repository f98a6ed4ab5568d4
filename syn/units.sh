# shellcheck shell=bash
# =============================================================================
# units.sh : unit list and synthesis sources
# =============================================================================

# Units of the top, longest layout first, each with the parameter that tells
# its copies apart. The small size layouts and gate-level checks take copy 0.
hwd_units="hwd_trk_slice=BankId hwd_bank_pipe=BankId hwd_snoop_eng hwd_victim_buf
           hwd_chan_ctrl hwd_axi_port=PortId hwd_data_array=BankId"

# sources of the file list for the flow, without the include folders
hwd_syn_files() {
  grep -v '^+incdir' "$HWD_ROOT/rtl/hwd_dcoh.f" | envsubst | tr '\n' ' '
}
