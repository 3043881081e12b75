bind qs_init_power qs_init_power_chk u_init_power_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (cfg.start),
    .dfi_reset_n     (dfi_reset_n),
    .dfi_init_start  (dfi_init_start),
    .ip_sch_maint    (ip_sch_maint),
    .sch_ip_maint_ack(sch_ip_maint_ack),
    .ip_run          (ip_run),
    .ip_init_done    (ip_init_done),
    .ip_qa_hold      (ip_qa_hold),
    .ip_sr_active    (ip_sr_active),
    .ip_rank_pwr     (ip_rank_pwr),
    .ip_rh_rank_asleep(ip_rh_rank_asleep),
    .ip_sch_act_block(ip_sch_act_block),
    .ip_sr_entry_pulse(ip_sr_entry_pulse),
    .ip_sr_exit_pulse(ip_sr_exit_pulse),
    .mr_rsp_done     (sc_reg_mr_rsp.done)
);
