`verilator_config

// the rtl has its own lint target, this build checks the testbench
lint_off -file "*rtl/*"

// class members, interface signals and covergroup arguments are reached through handles that lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNDRIVEN -file "*dv/tb/*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb_coverage.sv"

// testbench arithmetic mixes int with narrow register fields
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"

// the monitors and the device model update their state in place
lint_off -rule BLKSEQ -file "*dv/tb/tb_dfi_monitor.sv"

// one package holds every environment class
lint_off -rule DECLFILENAME -file "*dv/tb/tb_env_pkg.sv"

// rst_n is both the asynchronous reset of the models and a level the checkers sample
lint_off -rule SYNCASYNCNET -file "*dv/tb/tb_top.sv"
