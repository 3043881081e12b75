dv/unit/qos_admit/tb_qos_admit.sv
