bind qs_phy_if qs_phy_if_chk #(
    .WR_DEPTH (WR_DEPTH),
    .TAG_DEPTH(TAG_DEPTH)
) u_phy_if_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .il_phy_slots       (il_phy_slots),
    .cq_phy_rd_tag_valid(cq_phy_rd_tag_valid),
    .cas_rd_valid       (cas_rd_valid),
    .cas_wr_valid       (cas_wr_valid),
    .target_push_ready  (target_push_ready),
    .target_pop_valid   (target_pop_valid),
    .target_cycle       (target_head.cycle),
    .cycle_q            (cycle_q),
    .burst_ram_write    (burst_ram_write),
    .burst_ram_count_q  (burst_ram_count_q),
    .burst_inflight_q   (burst_inflight_q),
    .prefetch_count_q   (prefetch_count_q),
    .wr_late            (wr_late),
    .wr_head_en         (wr_head_en),
    .wr_tail_en         (wr_tail_en),
    .tag_count_q        (tag_count_q),
    .tag_push           (tag_push),
    .rd_done            (rd_done)
);
