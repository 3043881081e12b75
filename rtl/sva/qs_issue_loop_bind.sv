bind qs_issue_loop qs_issue_loop_chk u_qs_issue_loop_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sch_te_req      (sch_te_req),
    .te_sch_placed   (te_sch_placed),
    .ip_run          (ip_run),
    .rh_sch_maint    (rh_sch_maint),
    .sch_cq_cas      (sch_cq_cas),
    .sch_cq_bank_evt (sch_cq_bank_evt),
    .sch_ecc_rd_issue(sch_ecc_rd_issue),
    .sch_rh_act      (sch_rh_act),
    .sch_rh_maint_ack(sch_rh_maint_ack),
    .sch_ip_maint_ack(sch_ip_maint_ack),
    .issue_q         (issue_q),
    .cas_entry       (cas_sel.entry)
);
