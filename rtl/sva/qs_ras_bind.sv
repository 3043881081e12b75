bind qs_ras qs_ras_chk u_ras_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ras_sc_mark      (ras_sc_mark),
    .ras_reg_first    (ras_reg_first),
    .reg_ras_log_clear(reg_ras_log_clear),
    .ras_reg_dev_cnt  (ras_reg_dev_cnt),
    .ras_reg_irq      (ras_reg_irq),
    .ras_qa_rd_valid  (ras_qa_rd_valid),
    .ras_qa_wr_valid  (ras_qa_wr_valid)
);
