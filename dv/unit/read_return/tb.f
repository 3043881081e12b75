dv/unit/read_return/tb_read_return.sv
