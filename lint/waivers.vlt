`verilator_config

// the macro blackboxes hold ports only, one module per macro, for lint and synthesis
lint_off -rule DECLFILENAME -file "*rtl/common/mt_macro_blackboxes.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mt_macro_blackboxes.v"
lint_off -rule UNDRIVEN -file "*rtl/common/mt_macro_blackboxes.v"

// the synchronized reset also feeds the ready register, a stage after it
lint_off -rule SYNCASYNCNET -file "*rtl/common/mt_rst_sync.v" -match "*sync_q*"
