bind qs_timing_engine qs_timing_engine_chk u_qs_timing_engine_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sch_te_req   (sch_te_req),
    .te_sch_placed(te_sch_placed),
    .te_phy_slots (te_phy_slots)
);
