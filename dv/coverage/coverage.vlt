`verilator_config

// count the shipped rtl and the test plan's cover points only
coverage_off -file "*rtl/sva/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/tb/qs_tb_pkg.sv"
coverage_off -file "*dv/tb/tb_env_pkg.sv"
coverage_off -file "*dv/tb/tb_axi_if.sv"
coverage_off -file "*dv/tb/tb_apb_if.sv"
coverage_off -file "*dv/tb/tb_ddr5_subch.sv"
coverage_off -file "*dv/tb/tb_dfi_monitor.sv"
coverage_off -file "*dv/tb/tb_power_checker.sv"
coverage_off -file "*dv/tb/tb_top.sv"
coverage_off -file "*dv/tb/tb_tests*.svh"
