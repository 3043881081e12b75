dv/unit/cmd_queue/tb_cmd_queue.sv
