`verilator_config
// Behavioral macro models keep the platform's pin names.
lint_off -rule DECLFILENAME -file "*/rtl/macros/*"
