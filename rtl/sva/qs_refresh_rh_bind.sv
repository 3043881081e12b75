bind qs_refresh_rh qs_refresh_rh_chk u_refresh_rh_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ip_rh_run       (ip_rh_run),
    .rank2           (cfg.rank2),
    .ref_mode        (cfg.rh.ref_mode),
    .postpone_max    (cfg.rh.postpone_max),
    .pullin_max      (cfg.rh.pullin_max),
    .credit          (credit_q),
    .raa_block       (raa_block),
    .withdrawn       (withdrawn_q),
    .rh_sch_maint    (rh_sch_maint),
    .sch_rh_maint_ack(sch_rh_maint_ack),
    .sch_rh_act      (sch_rh_act),
    .rh_sch_act_block(rh_sch_act_block),
    .rh_qa_service   (rh_qa_service),
    .rh_rfm_pulse    (rh_rfm_pulse)
);
