dv/unit/timing_engine/tb_te_ref.sv
dv/unit/timing_engine/tb_timing_engine.sv
