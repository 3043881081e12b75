module qs_scheduler_chk
  import qs_pkg::*;
  import qs_sch_pkg::*;
#(
    parameter int unsigned READ_DEPTH  = RQ_DEPTH,
    parameter int unsigned WRITE_DEPTH = WQ_DEPTH,
    parameter int unsigned LEAVES      = (READ_DEPTH > WRITE_DEPTH) ? READ_DEPTH : WRITE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input qs_cq_entry_t    [     READ_DEPTH-1:0] cq_sch_rd_entry,
    input qs_cq_entry_t    [    WRITE_DEPTH-1:0] cq_sch_wr_entry,
    input qs_sch_cas_win_t [NUM_BANK_GROUPS-1:0] sch_il_cas_win,
    input qs_sch_act_win_t [NUM_BANK_GROUPS-1:0] sch_il_act_win,
    input qs_sch_pre_win_t [NUM_BANK_GROUPS-1:0] sch_il_pre_win,
    input logic                                  sch_il_drain,
    input logic            [         LEAVES-1:0] batch_drain_q,
    input logic            [         LEAVES-1:0] cross_drain_q,
    input logic            [      NUM_BANKS-1:0] te_cq_bank_open,
    input qs_sch_issue_t                         il_sch_issue,
    input qs_service_t                           sch_qa_service
);

  // the properties sample rst_n on clk while the design uses it as an asynchronous reset
  // verilator lint_off SYNCASYNCNET

  qs_cq_entry_t [NUM_ENT-1:0] ent_q;
  logic [NUM_BANKS-1:0] open_q;

  // entry numbers keep the layout of the full queues, writes from RQ_DEPTH on
  always_ff @(posedge clk) begin
    ent_q <= '0;
    for (int unsigned e = 0; e < READ_DEPTH; e++) ent_q[e] <= cq_sch_rd_entry[e];
    for (int unsigned e = 0; e < WRITE_DEPTH; e++) ent_q[RQ_DEPTH+e] <= cq_sch_wr_entry[e];
    open_q <= te_cq_bank_open;
  end

  for (genvar g = 0; g < NUM_BANK_GROUPS; g++) begin : g_group
    localparam logic [BANK_GROUP_W-1:0] GROUP_ID = BANK_GROUP_W'(unsigned'(g));

    // a cas winner is a waiting row hit of its own group and bank
    a_cas_win_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_cas_win[g].valid |->
        ent_q[sch_il_cas_win[g].entry].valid && ent_q[sch_il_cas_win[g].entry].row_hit &&
        {ent_q[sch_il_cas_win[g].entry].addr.rank, ent_q[sch_il_cas_win[g].entry].addr.bg} == GROUP_ID &&
        ent_q[sch_il_cas_win[g].entry].addr.ba == sch_il_cas_win[g].ba &&
        ent_q[sch_il_cas_win[g].entry].addr.row == sch_il_cas_win[g].row &&
        ent_q[sch_il_cas_win[g].entry].addr.col == sch_il_cas_win[g].col &&
        ent_q[sch_il_cas_win[g].entry].src == sch_il_cas_win[g].src);

    // a winner outside the batch direction is a command that crosses it
    a_cas_win_batch :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_cas_win[g].valid |->
        (sch_il_cas_win[g].any_batch ?
           (sch_il_drain ? ent_q[sch_il_cas_win[g].entry].rd_dep && sch_il_cas_win[g].entry < ENT_W'(RQ_DEPTH) :
                           sch_il_cas_win[g].entry >= ENT_W'(RQ_DEPTH) &&
                           (ent_q[sch_il_cas_win[g].entry].need_rd || ent_q[sch_il_cas_win[g].entry].wr_dep)) :
           (sch_il_cas_win[g].entry >= ENT_W'(RQ_DEPTH)) == sch_il_drain));

    // an rmw read never closes its row
    a_cas_win_rmw_ap :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_cas_win[g].valid && sch_il_cas_win[g].is_rd && sch_il_cas_win[g].entry >= ENT_W'(RQ_DEPTH) |->
        !sch_il_cas_win[g].ap);

    // an act winner is a waiting miss to a closed bank of its group
    a_act_win_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_act_win[g].valid |->
        ent_q[sch_il_act_win[g].entry].valid && !ent_q[sch_il_act_win[g].entry].row_hit &&
        {ent_q[sch_il_act_win[g].entry].addr.rank, ent_q[sch_il_act_win[g].entry].addr.bg} == GROUP_ID &&
        ent_q[sch_il_act_win[g].entry].addr.ba == sch_il_act_win[g].ba &&
        ent_q[sch_il_act_win[g].entry].addr.row == sch_il_act_win[g].row &&
        ent_q[sch_il_act_win[g].entry].src == sch_il_act_win[g].src &&
        !open_q[{GROUP_ID, sch_il_act_win[g].ba}]);

    // a precharge winner names an open bank
    a_pre_win_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_pre_win[g].valid |-> open_q[{GROUP_ID, sch_il_pre_win[g].ba}]);
  end

  // CAS kinds issued by each entry in its present allocation
  // An entry is free for at least one cycle of the summary between two allocations, so an
  // allocation starts where the summary valid bit rises. A CAS of an entry's earlier allocation
  // that issues after the entry was freed, refilled or not, therefore finds its kind recorded.
  logic [NUM_ENT-1:0] ent_valid;
  logic [NUM_ENT-1:0] ent_valid_q;
  logic [NUM_ENT-1:0] rd_issued_q;
  logic [NUM_ENT-1:0] wr_issued_q;
  logic issued_before;

  always_comb begin
    ent_valid = '0;
    for (int unsigned e = 0; e < READ_DEPTH; e++) ent_valid[e] = cq_sch_rd_entry[e].valid;
    for (int unsigned e = 0; e < WRITE_DEPTH; e++) ent_valid[RQ_DEPTH+e] = cq_sch_wr_entry[e].valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= '0;
      rd_issued_q <= '0;
      wr_issued_q <= '0;
    end else begin
      ent_valid_q <= ent_valid;
      for (int unsigned e = 0; e < NUM_ENT; e++) begin
        if (il_sch_issue.cas_valid && il_sch_issue.cas_entry == ENT_W'(e)) begin
          if (il_sch_issue.cas_rd) rd_issued_q[e] <= 1'b1;
          else wr_issued_q[e] <= 1'b1;
        end else if (ent_valid[e] && !ent_valid_q[e]) begin
          rd_issued_q[e] <= 1'b0;
          wr_issued_q[e] <= 1'b0;
        end
      end
    end
  end

  assign issued_before = il_sch_issue.cas_rd ? rd_issued_q[il_sch_issue.cas_entry] :
                                               wr_issued_q[il_sch_issue.cas_entry];

  // a read entry issues one RD, and a write entry at most one RMW read and one WR
  a_cas_once_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) il_sch_issue.cas_valid |-> !issued_before);

  a_read_entry_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    il_sch_issue.cas_valid && il_sch_issue.cas_entry < ENT_W'(RQ_DEPTH) |-> il_sch_issue.cas_rd);

  // every leaf sees the direction of the drain flop
  a_drain_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    batch_drain_q == {LEAVES{sch_il_drain}} && cross_drain_q == {LEAVES{sch_il_drain}});

  // the refresh unit fills the rfm fields, never the scheduler
  a_no_rfm_billing :
  assert property (@(posedge clk) disable iff (!rst_n) !sch_qa_service.rfm_valid);

endmodule
