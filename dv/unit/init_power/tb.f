dv/unit/init_power/tb_init_power.sv
