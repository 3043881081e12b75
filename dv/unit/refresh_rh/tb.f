dv/unit/refresh_rh/tb_refresh_rh.sv
