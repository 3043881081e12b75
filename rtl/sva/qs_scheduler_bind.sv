bind qs_scheduler qs_scheduler_chk #(
    .READ_DEPTH (READ_DEPTH),
    .WRITE_DEPTH(WRITE_DEPTH)
) u_qs_scheduler_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cq_sch_rd_entry(cq_sch_rd_entry),
    .cq_sch_wr_entry(cq_sch_wr_entry),
    .sch_il_cas_win (sch_il_cas_win),
    .sch_il_act_win (sch_il_act_win),
    .sch_il_pre_win (sch_il_pre_win),
    .sch_il_drain   (sch_il_drain),
    .batch_drain_q  (batch_drain_q),
    .cross_drain_q  (cross_drain_q),
    .te_cq_bank_open(te_cq_bank_open),
    .il_sch_issue   (il_sch_issue),
    .sch_qa_service (sch_qa_service),
    .hit_cap        (cfg.sched.hit_cap)
);
