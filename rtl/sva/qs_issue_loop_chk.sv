module qs_issue_loop_chk
  import qs_pkg::*;
  import qs_sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input qs_dfi_cmd_t   [  TE_NUM_REQ-1:0] sch_te_req,
    input logic          [  TE_NUM_REQ-1:0] te_sch_placed,
    input logic                             ip_run,
    input qs_maint_req_t                    rh_sch_maint,
    input qs_cas_issue_t                    sch_cq_cas,
    input qs_bank_evt_t  [NUM_BANK_EVT-1:0] sch_cq_bank_evt,
    input logic                             sch_ecc_rd_issue,
    input qs_act_evt_t                      sch_rh_act,
    input logic                             sch_rh_maint_ack,
    input logic                             sch_ip_maint_ack,
    input qs_sch_issue_t                    issue_q,
    input logic          [     ENT_W-1:0]   cas_entry
);

  // the properties sample rst_n on clk while the design uses it as an asynchronous reset
  // verilator lint_off SYNCASYNCNET

  // each request position carries its own kind
  a_cas_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_te_req[TE_REQ_CAS].valid |-> sch_te_req[TE_REQ_CAS].cmd inside {CMD_RD, CMD_WR});

  a_act_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_te_req[TE_REQ_ACT].valid |-> sch_te_req[TE_REQ_ACT].cmd == CMD_ACT);

  a_pre_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_te_req[TE_REQ_PRE].valid |-> sch_te_req[TE_REQ_PRE].cmd == CMD_PRE);

  // queue work stops while the init unit holds the run
  a_no_queue_work_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ip_run |-> !sch_te_req[TE_REQ_CAS].valid && !sch_te_req[TE_REQ_ACT].valid);

  // an urgent refresh blocks new activates to its rank
  a_urgent_ref_blocks_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    rh_sch_maint.valid && !sch_rh_maint_ack && rh_sch_maint.urgent &&
    rh_sch_maint.cmd inside {CMD_REFAB, CMD_RFMAB} && ip_run &&
    sch_te_req[TE_REQ_ACT].valid |-> sch_te_req[TE_REQ_ACT].rank != rh_sch_maint.rank);

  // and new column commands to it, so its open rows can close
  a_urgent_ref_blocks_cas :
  assert property (@(posedge clk) disable iff (!rst_n)
    rh_sch_maint.valid && !sch_rh_maint_ack && rh_sch_maint.urgent &&
    rh_sch_maint.cmd inside {CMD_REFAB, CMD_RFMAB} && ip_run &&
    sch_te_req[TE_REQ_CAS].valid |-> sch_te_req[TE_REQ_CAS].rank != rh_sch_maint.rank);

  // an entry's cas is never issued twice in a row
  a_cas_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_cq_cas.valid |=> !(sch_cq_cas.valid && sch_cq_cas.idx == $past(
      sch_cq_cas.idx
  ) && sch_cq_cas.is_write_q == $past(
      sch_cq_cas.is_write_q
  ) && sch_cq_cas.is_rd == $past(
      sch_cq_cas.is_rd
  )));

  a_rd_issue_matches_cas :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_ecc_rd_issue == (sch_cq_cas.valid && sch_cq_cas.is_rd));

  a_act_event_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rh_act.valid == sch_cq_bank_evt[0].valid);

  a_auto_precharge_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_cq_bank_evt[2].valid == (sch_cq_cas.valid && sch_cq_cas.ap));

  a_rmw_read_keeps_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_cq_cas.valid && sch_cq_cas.is_write_q && sch_cq_cas.is_rd |-> !sch_cq_cas.ap);

  // acks are single pulses, one requester at a time
  a_rh_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sch_rh_maint_ack |=> !sch_rh_maint_ack);

  a_ip_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ip_maint_ack |=> !sch_ip_maint_ack);

  a_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !(sch_rh_maint_ack && sch_ip_maint_ack));

  // placed picks are requests
  a_placed_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_sch_placed[TE_REQ_MAINT] |-> sch_te_req[TE_REQ_MAINT].valid);

  // what was placed last cycle is masked from this cycle's picks
  a_mask_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_sch_placed[TE_REQ_CAS] && issue_q.cas_valid |-> cas_entry != issue_q.cas_entry);

  a_mask_cas_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_sch_placed[TE_REQ_CAS] |->
      !issue_q.changed[{sch_te_req[TE_REQ_CAS].rank, sch_te_req[TE_REQ_CAS].bg, sch_te_req[TE_REQ_CAS].ba}]);

  a_mask_act_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_sch_placed[TE_REQ_ACT] |->
      !issue_q.changed[{sch_te_req[TE_REQ_ACT].rank, sch_te_req[TE_REQ_ACT].bg, sch_te_req[TE_REQ_ACT].ba}]);

  a_mask_pre_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_sch_placed[TE_REQ_PRE] |->
      !issue_q.changed[{sch_te_req[TE_REQ_PRE].rank, sch_te_req[TE_REQ_PRE].bg, sch_te_req[TE_REQ_PRE].ba}]);

  // a bank group takes one cas per cycle pair, as tCCD_L allows no more
  a_cas_group_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_sch_placed[TE_REQ_CAS] && issue_q.cas_valid |->
      {sch_te_req[TE_REQ_CAS].rank, sch_te_req[TE_REQ_CAS].bg} != issue_q.cas_bank[BANK_W-1:BA_W]);

endmodule
