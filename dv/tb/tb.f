dv/tb/qs_tb_pkg.sv
dv/tb/tb_env_pkg.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_apb_if.sv
dv/tb/tb_ddr5_subch.sv
dv/tb/tb_dfi_monitor.sv
dv/tb/tb_power_checker.sv
dv/tb/tb_coverage.sv
dv/tb/tb_top.sv
dv/tb/tb_coverage_flush.cpp
