rtl/pkg/qs_pkg.sv
dv/tb/qs_tb_pkg.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_apb_if.sv
dv/tb/tb_env_pkg.sv
dv/tb/tb_coverage_flush.cpp
dv/unit/ref_model/tb_ref_model.sv
