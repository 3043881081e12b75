dv/tb/qs_tb_pkg.sv
dv/tb/tb_ddr5_subch.sv
dv/unit/scheduler/tb_scheduler.sv
