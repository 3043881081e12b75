dv/tb/qs_tb_pkg.sv
dv/unit/timing_engine/tb_te_ref.sv
dv/unit/scheduler/tb_scheduler.sv
