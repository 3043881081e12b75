rtl/sva/qs_host_port_chk.sv
rtl/sva/qs_host_port_bind.sv
rtl/sva/qs_regs_chk.sv
rtl/sva/qs_regs_bind.sv
rtl/sva/qs_init_power_chk.sv
rtl/sva/qs_init_power_bind.sv
rtl/sva/qs_refresh_rh_chk.sv
rtl/sva/qs_refresh_rh_bind.sv
rtl/sva/qs_rh_bill_chk.sv
rtl/sva/qs_rh_bill_bind.sv
rtl/sva/qs_ecc_chk.sv
rtl/sva/qs_ecc_bind.sv
rtl/sva/qs_ras_chk.sv
rtl/sva/qs_ras_bind.sv
rtl/sva/qs_qos_admit_chk.sv
rtl/sva/qs_qos_admit_bind.sv
rtl/sva/qs_read_return_chk.sv
rtl/sva/qs_read_return_bind.sv
rtl/sva/qs_phy_if_chk.sv
rtl/sva/qs_phy_if_bind.sv
rtl/sva/qs_scheduler_chk.sv
rtl/sva/qs_scheduler_bind.sv
rtl/sva/qs_timing_engine_chk.sv
rtl/sva/qs_timing_engine_bind.sv
rtl/sva/qs_issue_loop_chk.sv
rtl/sva/qs_issue_loop_bind.sv
rtl/sva/qs_cmd_queue_chk.sv
rtl/sva/qs_cmd_queue_bind.sv
