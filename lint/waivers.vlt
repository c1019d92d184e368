`verilator_config

// the macro blackboxes hold ports only, one module per macro, for lint and synthesis
lint_off -rule DECLFILENAME -file "*rtl/common/mt_macro_blackboxes.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mt_macro_blackboxes.v"
lint_off -rule UNDRIVEN -file "*rtl/common/mt_macro_blackboxes.v"
