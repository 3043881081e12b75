bind qs_refresh_rh qs_refresh_rh_chk u_refresh_rh_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ip_rh_run       (ip_rh_run),
    .rank2           (cfg.rank2),
    .postpone_max    (cfg.rh.postpone_max),
    .pullin_max      (cfg.rh.pullin_max),
    .credit0         (credit_q[0]),
    .credit1         (credit_q[1]),
    .maint_valid     (rh_sch_maint.valid),
    .maint_urgent    (rh_sch_maint.urgent),
    .maint_cmd       (rh_sch_maint.cmd),
    .maint_rank      (rh_sch_maint.rank),
    .sch_rh_maint_ack(sch_rh_maint_ack),
    .rh_sch_act_block(rh_sch_act_block),
    .rh_refsb_pulse  (rh_refsb_pulse),
    .rh_rfm_pulse    (rh_rfm_pulse)
);
