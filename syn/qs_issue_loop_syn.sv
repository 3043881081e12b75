module qs_issue_loop_syn
  import qs_pkg::*;
  import qs_sch_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input qs_cfg_t cfg,

    input qs_cq_entry_t [RQ_DEPTH-1:0] cq_sch_rd_entry,
    input qs_cq_entry_t [WQ_DEPTH-1:0] cq_sch_wr_entry,
    input logic                        ecc_sch_rd_credit_ok,

    input  qs_maint_req_t        rh_sch_maint,
    input  logic [NUM_BANKS-1:0] rh_sch_act_block,
    output logic                 sch_rh_maint_ack,
    input  qs_maint_req_t        ip_sch_maint,
    input  logic                 ip_run,
    output logic                 sch_ip_maint_ack,

    output qs_cas_issue_t                    sch_cq_cas,
    output qs_bank_evt_t  [NUM_BANK_EVT-1:0] sch_cq_bank_evt,
    output logic                             sch_ecc_rd_issue,
    output qs_act_evt_t                      sch_rh_act,
    output qs_service_t                      sch_qa_service,

    output qs_dfi_cmd_t [NUM_SLOTS-1:0]            te_phy_slots,
    output logic        [NUM_BANKS-1:0]            te_cq_bank_open,
    output logic        [NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row,
    output logic                                   te_all_idle
);

  qs_dfi_cmd_t [TE_NUM_REQ-1:0] sch_te_req;
  logic        [TE_NUM_REQ-1:0] te_sch_placed;
  logic        [ NUM_BANKS-1:0] te_sch_act_rdy;
  logic        [ NUM_BANKS-1:0] te_sch_rd_rdy;
  logic        [ NUM_BANKS-1:0] te_sch_wr_rdy;
  logic        [ NUM_BANKS-1:0] te_sch_pre_rdy;

  qs_scheduler u_scheduler (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .cq_sch_rd_entry     (cq_sch_rd_entry),
      .cq_sch_wr_entry     (cq_sch_wr_entry),
      .ecc_sch_rd_credit_ok(ecc_sch_rd_credit_ok),
      .rh_sch_maint        (rh_sch_maint),
      .rh_sch_act_block    (rh_sch_act_block),
      .sch_rh_maint_ack    (sch_rh_maint_ack),
      .ip_sch_maint        (ip_sch_maint),
      .ip_run              (ip_run),
      .sch_ip_maint_ack    (sch_ip_maint_ack),
      .sch_te_req          (sch_te_req),
      .te_sch_placed       (te_sch_placed),
      .te_sch_act_rdy      (te_sch_act_rdy),
      .te_sch_rd_rdy       (te_sch_rd_rdy),
      .te_sch_wr_rdy       (te_sch_wr_rdy),
      .te_sch_pre_rdy      (te_sch_pre_rdy),
      .te_cq_bank_open     (te_cq_bank_open),
      .sch_cq_cas          (sch_cq_cas),
      .sch_cq_bank_evt     (sch_cq_bank_evt),
      .sch_ecc_rd_issue    (sch_ecc_rd_issue),
      .sch_rh_act          (sch_rh_act),
      .sch_qa_service      (sch_qa_service)
  );

  qs_timing_engine u_timing_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .sch_te_req     (sch_te_req),
      .te_sch_placed  (te_sch_placed),
      .te_sch_act_rdy (te_sch_act_rdy),
      .te_sch_rd_rdy  (te_sch_rd_rdy),
      .te_sch_wr_rdy  (te_sch_wr_rdy),
      .te_sch_pre_rdy (te_sch_pre_rdy),
      .te_phy_slots   (te_phy_slots),
      .te_cq_bank_open(te_cq_bank_open),
      .te_cq_open_row (te_cq_open_row),
      .te_all_idle    (te_all_idle)
  );

endmodule
