bind qs_cmd_queue qs_cmd_queue_chk #(
    .READ_DEPTH (READ_DEPTH),
    .WRITE_DEPTH(WRITE_DEPTH)
) u_qs_cmd_queue_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .qa_cq_insert_valid(qa_cq_insert_valid),
    .qa_cq_insert      (qa_cq_insert),
    .sch_cq_cas        (sch_cq_cas),
    .ecc_cq_merge_done (ecc_cq_merge_done),
    .cq_ecc_fwd        (cq_ecc_fwd),
    .cq_fwd_wbuf_rd    (cq_fwd_wbuf_rd),
    .cq_hp_wbuf_rel    (cq_hp_wbuf_rel),
    .cq_qa_retire      (cq_qa_retire),
    .rd_valid_q        (rd_valid_q),
    .rd_state_q        (rd_state_q),
    .wr_valid_q        (wr_valid_q),
    .wr_state_q        (wr_state_q),
    .cq_sch_rd_entry   (cq_sch_rd_entry),
    .cq_sch_wr_entry   (cq_sch_wr_entry),
    .fwd_idx           (fwd_req_q.idx),
    .rd_free_idx       (rd_free_idx),
    .wr_free_idx       (wr_free_idx),
    .merge_free_q      (merge_free_q),
    .rel_push_ready    (rel_push_ready)
);
