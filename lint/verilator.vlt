`verilator_config
// Behavioral macro models keep the platform's module and pin names.
lint_off -rule DECLFILENAME -file "*/rtl/macros/*"

// Assertions disable on the synchronized reset, which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously.
lint_off -rule SYNCASYNCNET

// Field helpers take a whole line address and use only their own bits.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/hwd_pkg.sv"

// The tag array is 576 bits wide on three 256-bit macros, so the top 192
// read bits of the last macro are unused.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/hwd_sram_sp.sv" -match "*rdata_pad*"

// The shared round-robin arbiter gives both a grant vector and an index, and
// each user leaves open the form it does not need.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/axi/hwd_axi_port.sv"
lint_off -rule PINCONNECTEMPTY -file "*/rtl/chan/hwd_d2h_tx.sv"

// Parked snoops are answered by the completion's own result, so the snoop
// engine keeps the retire inputs of the top-level wiring but reads neither.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/snp/hwd_snoop_eng.sv" -match "*retire_*"
