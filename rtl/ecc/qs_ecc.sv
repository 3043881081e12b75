module qs_ecc
  import qs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input qs_cfg_t cfg,
    input qs_mark_t [NUM_RANKS-1:0] ras_sc_mark,

    // write side: tag at WR issue, write-buffer fetch, encoded burst to the phy interface
    input  logic                     cq_ecc_wr_tag_valid,
    input  qs_wr_tag_t               cq_ecc_wr_tag,
    output qs_wbuf_ref_t             ecc_wbuf_rd,
    input  qs_wbuf_data_t            hp_ecc_wbuf_data,
    output logic                     ecc_phy_wr_valid,
    output logic          [CW_W-1:0] ecc_phy_wr_burst,

    // read side: burst from the phy interface with its tag
    input logic                  phy_ecc_rd_valid,
    input logic       [CW_W-1:0] phy_ecc_rd_burst,
    input qs_rd_tag_t            phy_ecc_rd_tag,

    // correction-buffer credit for RD issue
    output logic ecc_sch_rd_credit_ok,
    input  logic sch_ecc_rd_issue,

    // read-modify-write old data landed in the merge buffer
    output qs_merge_done_t ecc_cq_merge_done,

    // forwarded lines
    input  qs_fwd_t cq_ecc_fwd,
    output logic    ecc_cq_fwd_ready,

    // return stream and error events
    output qs_ret_data_t   sc_rr_data,
    output qs_ret_status_t sc_rr_status,
    output qs_ecc_event_t  sc_ras_event,

    // nothing in flight
    output logic ecc_idle
);

  logic merge_wr_en;
  logic [MERGE_IDX_W-1:0] merge_wr_slot;
  logic [LINE_W-1:0] merge_wr_line;
  logic merge_wr_poison;
  logic wr_idle;
  logic rd_idle;

  // only the ecc mode is taken from the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  qs_cfg_t unused_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cfg = cfg;

  qs_ecc_wr u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .cq_ecc_wr_tag_valid(cq_ecc_wr_tag_valid),
      .cq_ecc_wr_tag      (cq_ecc_wr_tag),
      .ecc_wbuf_rd        (ecc_wbuf_rd),
      .hp_ecc_wbuf_data   (hp_ecc_wbuf_data),
      .ecc_phy_wr_valid   (ecc_phy_wr_valid),
      .ecc_phy_wr_burst   (ecc_phy_wr_burst),
      .merge_wr_en        (merge_wr_en),
      .merge_wr_slot      (merge_wr_slot),
      .merge_wr_line      (merge_wr_line),
      .merge_wr_poison    (merge_wr_poison),
      .idle               (wr_idle)
  );

  qs_ecc_rd u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ecc_mode            (cfg.ecc_mode),
      .ras_sc_mark         (ras_sc_mark),
      .phy_ecc_rd_valid    (phy_ecc_rd_valid),
      .phy_ecc_rd_burst    (phy_ecc_rd_burst),
      .phy_ecc_rd_tag      (phy_ecc_rd_tag),
      .ecc_sch_rd_credit_ok(ecc_sch_rd_credit_ok),
      .sch_ecc_rd_issue    (sch_ecc_rd_issue),
      .ecc_cq_merge_done   (ecc_cq_merge_done),
      .cq_ecc_fwd          (cq_ecc_fwd),
      .ecc_cq_fwd_ready    (ecc_cq_fwd_ready),
      .hp_ecc_wbuf_line    (hp_ecc_wbuf_data.data),
      .sc_rr_data          (sc_rr_data),
      .sc_rr_status        (sc_rr_status),
      .sc_ras_event        (sc_ras_event),
      .merge_wr_en         (merge_wr_en),
      .merge_wr_slot       (merge_wr_slot),
      .merge_wr_line       (merge_wr_line),
      .merge_wr_poison     (merge_wr_poison),
      .idle                (rd_idle)
  );

  assign ecc_idle = wr_idle && rd_idle;

endmodule
