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
    input qs_service_t                           sch_qa_service,
    input logic            [          HIT_W-1:0] hit_cap
);

  // the properties sample rst_n on clk while the design uses it as an asynchronous reset
  // verilator lint_off SYNCASYNCNET

  qs_cq_entry_t [NUM_ENT-1:0] ent_q;
  logic [NUM_BANKS-1:0] open_q;
  logic [NUM_ENT-1:0] opened_q;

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

    // a winner outside the batch direction is a command that crosses it, or an entry that opened
    // its row
    a_cas_win_batch :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_cas_win[g].valid |->
        (sch_il_cas_win[g].any_batch ?
           (sch_il_drain ? (ent_q[sch_il_cas_win[g].entry].rd_dep || opened_q[sch_il_cas_win[g].entry]) &&
                           sch_il_cas_win[g].entry < ENT_W'(RQ_DEPTH) :
                           sch_il_cas_win[g].entry >= ENT_W'(RQ_DEPTH) &&
                           (ent_q[sch_il_cas_win[g].entry].need_rd || ent_q[sch_il_cas_win[g].entry].wr_dep ||
                            opened_q[sch_il_cas_win[g].entry])) :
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
      opened_q <= '0;
    end else begin
      ent_valid_q <= ent_valid;
      for (int unsigned e = 0; e < NUM_ENT; e++) begin
        if (il_sch_issue.act_valid && il_sch_issue.act_entry == ENT_W'(e)) opened_q[e] <= 1'b1;
        else if (ent_valid[e] && !ent_valid_q[e]) opened_q[e] <= 1'b0;
      end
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

  // Only the previous cycle's CAS is masked from the leaves, so its entry must leave the summary in
  // the next cycle, or lack cas_ok after its RMW read.
  logic [NUM_ENT-1:0] ent_cas_ok;
  logic cas_prev_valid_q;
  logic [ENT_W-1:0] cas_prev_entry_q;

  always_comb begin
    ent_cas_ok = '0;
    for (int unsigned e = 0; e < READ_DEPTH; e++) ent_cas_ok[e] = cq_sch_rd_entry[e].cas_ok;
    for (int unsigned e = 0; e < WRITE_DEPTH; e++) ent_cas_ok[RQ_DEPTH+e] = cq_sch_wr_entry[e].cas_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cas_prev_valid_q <= 1'b0;
      cas_prev_entry_q <= '0;
    end else begin
      cas_prev_valid_q <= il_sch_issue.cas_valid;
      cas_prev_entry_q <= il_sch_issue.cas_entry;
    end
  end

  a_cas_entry_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
    cas_prev_valid_q |-> !ent_valid[cas_prev_entry_q] || !ent_cas_ok[cas_prev_entry_q]);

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

  // rows opened and not yet served, and CASes per ACT, from the issue record
  localparam int unsigned HOLD_MIN = 128;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned RUN_W = 3;
  localparam int unsigned MISS_RUN = 4;

  logic drain_p1;
  logic [NUM_BANKS-1:0] unserved_q;
  logic [NUM_BANKS-1:0] opener_wr_q;
  logic [NUM_BANKS-1:0] opener_cross_q;
  logic [NUM_BANKS-1:0][AGE_W-1:0] open_age_q;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] cas_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_p1 <= 1'b0;
      unserved_q <= '0;
      opener_wr_q <= '0;
      opener_cross_q <= '0;
      open_age_q <= '0;
      cas_count_q <= '0;
    end else begin
      drain_p1 <= sch_il_drain;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (open_age_q[b] != '1) open_age_q[b] <= open_age_q[b] + 1'b1;
        if (il_sch_issue.act_valid && il_sch_issue.act_bank == BANK_W'(b)) begin
          unserved_q[b] <= 1'b1;
          opener_wr_q[b] <= (il_sch_issue.act_entry >= ENT_W'(RQ_DEPTH));
          opener_cross_q[b] <= ((il_sch_issue.act_entry >= ENT_W'(RQ_DEPTH)) != drain_p1);
          open_age_q[b] <= '0;
          cas_count_q[b] <= '0;
        end else if (il_sch_issue.cas_valid && il_sch_issue.cas_bank == BANK_W'(b)) begin
          unserved_q[b] <= 1'b0;
          if (cas_count_q[b] != '1) cas_count_q[b] <= cas_count_q[b] + 1'b1;
        end
      end
    end
  end

  // A row held for its opener: not served, the hold younger than its shortest bound, and the
  // opener able to issue, because its table is the batch direction or it opened the row as a
  // crossing command. An ACT in cycle t was chosen in the direction of cycle t - 1, because the
  // miss records are dropped when the batch turns.
  logic [NUM_BANKS-1:0] held_q;
  logic [NUM_BANKS-1:0] held_any_q;
  logic [NUM_BANKS-1:0] soft_p1;
  logic [NUM_BANKS-1:0] rank_close_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_any_q <= '0;
      soft_p1 <= '0;
      rank_close_p1 <= '0;
    end else begin
      soft_p1 <= il_sch_issue.soft_close;
      rank_close_p1 <= il_sch_issue.close_rank;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        held_q[b] <= unserved_q[b] && (opener_cross_q[b] || opener_wr_q[b] == sch_il_drain) &&
                     (open_age_q[b] < AGE_W'(HOLD_MIN));
        held_any_q[b] <= unserved_q[b] && (open_age_q[b] < AGE_W'(HOLD_MIN));
      end
    end
  end

  for (genvar g = 0; g < NUM_BANK_GROUPS; g++) begin : g_group_hold
    localparam logic [BANK_GROUP_W-1:0] GROUP_ID = BANK_GROUP_W'(unsigned'(g));

    // no PRE for a miss closes a row before it has served the entry it was opened for
    a_pre_after_opener :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_pre_win[g].valid && !sch_il_pre_win[g].forced |-> !held_q[{GROUP_ID, sch_il_pre_win[g].ba}]);

    // nor does a forced PRE of a soft close, whatever the batch direction
    a_soft_pre_after_opener :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_pre_win[g].valid && sch_il_pre_win[g].forced && soft_p1[{GROUP_ID, sch_il_pre_win[g].ba}] |->
        !held_any_q[{GROUP_ID, sch_il_pre_win[g].ba}]);

    // a rank that the chosen PREab closes takes no single forced PRE, unless the close is soft
    a_no_forced_pre_under_preab :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_il_pre_win[g].valid && sch_il_pre_win[g].forced |->
        !rank_close_p1[{GROUP_ID, sch_il_pre_win[g].ba}] || soft_p1[{GROUP_ID, sch_il_pre_win[g].ba}]);
  end

  // Cycles in a row with a miss leaf of the batch direction (valid, cas_ok, no row hit) for each
  // bank. A leaf present for four cycles has been seen by its group's miss tree, so the bank's
  // streak stops at the cap.
  logic [NUM_BANKS-1:0] miss_now;
  logic [NUM_BANKS-1:0][RUN_W-1:0] miss_run_q;
  logic [NUM_BANKS-1:0][RUN_W-1:0] miss_run_p1;
  logic [NUM_BANKS-1:0][RUN_W-1:0] miss_run_p2;
  logic [HIT_W-1:0] cap_p1;
  logic [HIT_W-1:0] cap_p2;
  logic [HIT_W-1:0] cap_p3;

  always_comb begin
    miss_now = '0;
    for (int unsigned e = 0; e < READ_DEPTH; e++) begin
      if (!sch_il_drain && cq_sch_rd_entry[e].valid && cq_sch_rd_entry[e].cas_ok && !cq_sch_rd_entry[e].row_hit)
        miss_now[{cq_sch_rd_entry[e].addr.rank, cq_sch_rd_entry[e].addr.bg, cq_sch_rd_entry[e].addr.ba}] = 1'b1;
    end
    for (int unsigned e = 0; e < WRITE_DEPTH; e++) begin
      if (sch_il_drain && cq_sch_wr_entry[e].valid && cq_sch_wr_entry[e].cas_ok && !cq_sch_wr_entry[e].row_hit)
        miss_now[{cq_sch_wr_entry[e].addr.rank, cq_sch_wr_entry[e].addr.bg, cq_sch_wr_entry[e].addr.ba}] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_run_q <= '0;
      miss_run_p1 <= '0;
      miss_run_p2 <= '0;
      cap_p1 <= '0;
      cap_p2 <= '0;
      cap_p3 <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (!miss_now[b]) miss_run_q[b] <= '0;
        else if (miss_run_q[b] != '1) miss_run_q[b] <= miss_run_q[b] + 1'b1;
      end
      miss_run_p1 <= miss_run_q;
      miss_run_p2 <= miss_run_p1;
      cap_p1 <= hit_cap;
      cap_p2 <= cap_p1;
      cap_p3 <= cap_p2;
    end
  end

  // A CAS seen in the issue record was chosen two cycles earlier against the cap of the cycle
  // before. It may not pass the cap while a miss had waited four cycles by then.
  a_hit_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    il_sch_issue.cas_valid && cap_p3 != '0 && cas_count_q[il_sch_issue.cas_bank] >= COUNT_W'(cap_p3) |->
      miss_run_p2[il_sch_issue.cas_bank] < RUN_W'(MISS_RUN));

  // the refresh unit fills the rfm fields, never the scheduler
  a_no_rfm_billing :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sch_qa_service.rfm_valid && sch_qa_service.rfm_cycles == '0);

endmodule
