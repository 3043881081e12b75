bind qs_rh_bill qs_rh_bill_chk #(
    .SUM_W(SUM_W)
) u_rh_bill_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (run),
    .ack_valid    (ack_valid),
    .ack_rfm      (ack_rfm),
    .rfm_cycles   (rfm_cycles),
    .total_valid  (s3_q.valid),
    .total        (s3_q.total),
    .rh_qa_service(rh_qa_service)
);
