rtl/pkg/qs_pkg.sv
dv/tb/qs_tb_pkg.sv
dv/tb/tb_ddr5_subch.sv
dv/unit/ddr5_model/tb_ddr5_model.sv
