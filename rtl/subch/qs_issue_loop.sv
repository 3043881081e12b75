module qs_issue_loop
  import qs_pkg::*;
  import qs_sch_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    // the bundle goes to every unit whole, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // queue summaries, for the address of the picked entries
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_cq_entry_t [RQ_DEPTH-1:0] cq_sch_rd_entry,
    input qs_cq_entry_t [WQ_DEPTH-1:0] cq_sch_wr_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        ecc_sch_rd_credit_ok,

    // stage one winners and the placement record back to stage one
    input  qs_sch_cas_win_t [NUM_BANK_GROUPS-1:0]              sch_il_cas_win,
    input  qs_sch_act_win_t [NUM_BANK_GROUPS-1:0]              sch_il_act_win,
    input  qs_sch_pre_win_t [NUM_BANK_GROUPS-1:0]              sch_il_pre_win,
    input  logic                                          sch_il_drain,
    input  logic            [ NUM_RANKS-1:0][NUM_BA-1:0] sch_il_work,
    output qs_sch_issue_t                                 il_sch_issue,

    // maintenance requesters
    input  qs_maint_req_t                 rh_sch_maint,
    input  logic          [NUM_BANKS-1:0] rh_sch_act_block,
    output logic                          sch_rh_maint_ack,
    input  qs_maint_req_t                 ip_sch_maint,
    input  logic                          ip_run,
    output logic                          sch_ip_maint_ack,

    // readiness hints for stage one
    output logic [NUM_BANKS-1:0] te_sch_act_rdy,
    output logic [NUM_BANKS-1:0] te_sch_rd_rdy,
    output logic [NUM_BANKS-1:0] te_sch_wr_rdy,
    output logic [NUM_BANKS-1:0] te_sch_pre_rdy,

    // issue results, registered
    output qs_cas_issue_t                    sch_cq_cas,
    output qs_bank_evt_t  [NUM_BANK_EVT-1:0] sch_cq_bank_evt,
    output logic                             sch_ecc_rd_issue,
    output qs_act_evt_t                      sch_rh_act,

    // timing engine outputs
    output qs_dfi_cmd_t [NUM_SLOTS-1:0]            te_phy_slots,
    output logic        [NUM_BANKS-1:0]            te_cq_bank_open,
    output logic        [NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row,
    output logic                                   te_all_idle
);

  localparam int unsigned SWITCH_W = 4;
  // urgent, rank switch allowed, high class, age tier, same rank, round robin
  localparam int unsigned CAS_KEY_W = 5 + TIER_W;
  // urgent, high class, age tier, round robin
  localparam int unsigned ACT_KEY_W = PRIO_W + TIER_W + 1;
  // forced close, urgent miss
  localparam int unsigned PRE_KEY_W = 2;

  // flat view of both queues
  qs_cq_entry_t [NUM_ENT-1:0] ent;
  always_comb begin
    for (int unsigned e = 0; e < RQ_DEPTH; e++) ent[e] = cq_sch_rd_entry[e];
    for (int unsigned e = 0; e < WQ_DEPTH; e++) ent[RQ_DEPTH+e] = cq_sch_wr_entry[e];
  end

  qs_sch_issue_t issue_q;
  logic [RANK_W-1:0] last_cas_rank_q;
  logic [BANK_GROUP_W-1:0] last_cas_group_q;
  logic [BANK_GROUP_W-1:0] last_act_group_q;
  logic [SWITCH_W-1:0] switch_count_q;
  logic [1:0] maint_refused_q;
  logic maint_yield;

  assign il_sch_issue = issue_q;

  // maintenance selection
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NUM_BANKS-1:0] maint_target(qs_maint_req_t req);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NUM_BANKS-1:0] mask;
    mask = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic [RANK_W-1:0] rank;
      logic [  BA_W-1:0] ba;
      rank = RANK_W'(b >> (BG_W + BA_W));
      ba   = BA_W'(b);
      if (req.cmd inside {CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_PREAB}) mask[b] = (rank == req.rank);
      else if (req.cmd inside {CMD_REFSB, CMD_RFMSB})
        mask[b] = (rank == req.rank) && (ba == req.ba);
      else mask[b] = 1'b0;
    end
    return mask;
  endfunction

  function automatic logic needs_close(qs_cmd_e cmd);
    return (cmd == CMD_REFAB) || (cmd == CMD_RFMAB) || (cmd == CMD_SRE) ||
           (cmd == CMD_REFSB) || (cmd == CMD_RFMSB);
  endfunction

  function automatic logic all_bank(qs_cmd_e cmd);
    return (cmd == CMD_REFAB) || (cmd == CMD_RFMAB) || (cmd == CMD_SRE);
  endfunction

  logic rh_req;
  logic ip_req;
  logic [NUM_BANKS-1:0] rh_target;
  logic [NUM_BANKS-1:0] ip_target;
  logic [NUM_BANKS-1:0] bank_work;
  logic sel_ip;
  logic sel_rh;
  /* verilator lint_off UNUSEDSIGNAL */
  qs_maint_req_t sel_maint;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0] close_mask;
  logic [NUM_BANKS-1:0] act_block;
  logic closing;
  logic maint_internal;
  qs_dfi_cmd_t maint_cmd;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_work[b] = sch_il_work[RANK_W'(b>>(BG_W+BA_W))][BA_W'(b)];
    end

    // a requester that was acked last cycle still shows its old request
    rh_req = rh_sch_maint.valid && !sch_rh_maint_ack && ip_run;
    ip_req = ip_sch_maint.valid && !sch_ip_maint_ack;
    rh_target = maint_target(rh_sch_maint);
    ip_target = maint_target(ip_sch_maint);

    sel_ip = ip_req && (!ip_run || !(rh_req && rh_sch_maint.urgent));
    sel_rh = !sel_ip && rh_req && (rh_sch_maint.urgent || ((rh_target & bank_work) == '0));
    sel_maint = sel_ip ? ip_sch_maint : rh_sch_maint;

    close_mask = '0;
    if ((sel_ip || sel_rh) && needs_close(sel_maint.cmd))
      close_mask = sel_ip ? ip_target : rh_target;
    act_block = close_mask | rh_sch_act_block;

    // close the target banks before the command itself
    closing = (close_mask & te_cq_bank_open) != '0;
    maint_internal = 1'b0;
    maint_cmd = '0;
    if ((sel_ip || sel_rh) && !closing) begin
      maint_cmd.valid = 1'b1;
      maint_cmd.cmd = sel_maint.cmd;
      maint_cmd.rank = sel_maint.rank;
      maint_cmd.bg = sel_maint.bg;
      maint_cmd.ba = sel_maint.ba;
      maint_cmd.mr_addr = sel_maint.mr_addr;
      maint_cmd.mr_data = sel_maint.mr_data;
      maint_cmd.mpc_op = sel_maint.mpc_op;
    end else if (closing && all_bank(sel_maint.cmd)) begin
      maint_cmd.valid = 1'b1;
      maint_cmd.cmd   = CMD_PREAB;
      maint_cmd.rank  = sel_maint.rank;
      maint_internal  = 1'b1;
    end
  end

  // stage two: pick among the bank group winners
  logic [NUM_BANK_GROUPS-1:0] cas_cand;
  logic [NUM_BANK_GROUPS-1:0] act_cand;
  logic [NUM_BANK_GROUPS-1:0] pre_cand;
  logic [NUM_BANK_GROUPS-1:0][CAS_KEY_W-1:0] cas_key;
  logic [NUM_BANK_GROUPS-1:0][ACT_KEY_W-1:0] act_key;
  logic [NUM_BANK_GROUPS-1:0][PRE_KEY_W-1:0] pre_key;
  logic switch_ok;

  // the timing engine places maintenance after the cycle's other picks, so a stream whose CAS
  // sits in the last slots would keep it out for ever; after two refusals of an urgent refresh
  // or an init command the queue commands stand aside for one cycle
  assign maint_yield = maint_cmd.valid && (maint_refused_q == 2'd2) && (sel_ip || sel_maint.urgent);

  always_comb begin
    switch_ok = (cfg.sched.rank_switch_limit == '0) || (switch_count_q < cfg.sched.rank_switch_limit);
    for (int unsigned g = 0; g < NUM_BANK_GROUPS; g++) begin
      logic [BANK_W-1:0] win_cas_bank;
      logic [BANK_W-1:0] win_act_bank;
      logic [BANK_W-1:0] win_pre_bank;
      logic [RANK_W-1:0] rank;
      logic cas_masked;

      rank = RANK_W'(g >> BG_W);
      win_cas_bank = {g[BANK_GROUP_W-1:0], sch_il_cas_win[g].ba};
      win_act_bank = {g[BANK_GROUP_W-1:0], sch_il_act_win[g].ba};
      win_pre_bank = {g[BANK_GROUP_W-1:0], sch_il_pre_win[g].ba};

      // stage one has not yet seen what was placed last cycle
      cas_masked = issue_q.changed[win_cas_bank] || close_mask[win_cas_bank] ||
                   (issue_q.cas_valid && (issue_q.cas_entry == sch_il_cas_win[g].entry ||
                                          issue_q.cas_bank[BANK_W-1:BA_W] == BANK_GROUP_W'(g)));
      cas_cand[g] = sch_il_cas_win[g].valid && ip_run && !cas_masked && !maint_yield &&
                    (!sch_il_cas_win[g].is_rd || ecc_sch_rd_credit_ok) &&
                    (sch_il_cas_win[g].any_batch || (sch_il_cas_win[g].is_rd != sch_il_drain));
      // staying on the rank saves the rank-to-rank gap, but only among equal age tiers
      cas_key[g] = {
        sch_il_cas_win[g].prio[1],
        switch_ok || (rank == last_cas_rank_q),
        sch_il_cas_win[g].prio[0],
        sch_il_cas_win[g].tier,
        rank == last_cas_rank_q,
        BANK_GROUP_W'(g) > last_cas_group_q
      };

      act_cand[g] = sch_il_act_win[g].valid && ip_run && !maint_yield &&
                    !issue_q.changed[win_act_bank] && !act_block[win_act_bank] &&
                    !(issue_q.act_valid && issue_q.act_bank[BANK_W-1:BA_W] == BANK_GROUP_W'(g));
      act_key[g] = {sch_il_act_win[g].prio, sch_il_act_win[g].tier, BANK_GROUP_W'(g) > last_act_group_q};

      pre_cand[g] = sch_il_pre_win[g].valid && !maint_yield && !issue_q.changed[win_pre_bank] &&
                    (ip_run || close_mask[win_pre_bank]) &&
                    (!sch_il_pre_win[g].forced || close_mask[win_pre_bank]);
      pre_key[g] = {close_mask[win_pre_bank], sch_il_pre_win[g].urgent};
    end
  end

  logic cas_found;
  logic act_found;
  logic pre_found;
  logic [BANK_GROUP_W-1:0] cas_group;
  logic [BANK_GROUP_W-1:0] act_group;
  logic [BANK_GROUP_W-1:0] pre_group;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cas_multi;
  logic act_multi;
  logic pre_multi;
  logic [CAS_KEY_W-1:0] cas_best;
  logic [ACT_KEY_W-1:0] act_best;
  logic [PRE_KEY_W-1:0] pre_best;
  logic cas_pay;
  logic act_pay;
  logic pre_pay;
  /* verilator lint_on UNUSEDSIGNAL */

  qs_sch_pick #(
      .N    (NUM_BANK_GROUPS),
      .KEY_W(CAS_KEY_W),
      .PAY_W(1)
  ) u_cas_pick (
      .valid       (cas_cand),
      .key         (cas_key),
      .payload     ('0),
      .found       (cas_found),
      .multi       (cas_multi),
      .best_key    (cas_best),
      .idx         (cas_group),
      .best_payload(cas_pay)
  );

  qs_sch_pick #(
      .N    (NUM_BANK_GROUPS),
      .KEY_W(ACT_KEY_W),
      .PAY_W(1)
  ) u_act_pick (
      .valid       (act_cand),
      .key         (act_key),
      .payload     ('0),
      .found       (act_found),
      .multi       (act_multi),
      .best_key    (act_best),
      .idx         (act_group),
      .best_payload(act_pay)
  );

  qs_sch_pick #(
      .N    (NUM_BANK_GROUPS),
      .KEY_W(PRE_KEY_W),
      .PAY_W(1)
  ) u_pre_pick (
      .valid       (pre_cand),
      .key         (pre_key),
      .payload     ('0),
      .found       (pre_found),
      .multi       (pre_multi),
      .best_key    (pre_best),
      .idx         (pre_group),
      .best_payload(pre_pay)
  );

  // requests to the timing engine
  /* verilator lint_off UNUSEDSIGNAL */
  qs_sch_cas_win_t cas_sel;
  qs_sch_act_win_t act_sel;
  qs_sch_pre_win_t pre_sel;
  qs_cq_entry_t cas_ent;
  qs_cq_entry_t act_ent;
  /* verilator lint_on UNUSEDSIGNAL */
  qs_dfi_cmd_t [TE_NUM_REQ-1:0] sch_te_req;
  logic [TE_NUM_REQ-1:0] te_sch_placed;

  always_comb begin
    cas_sel = sch_il_cas_win[cas_group];
    act_sel = sch_il_act_win[act_group];
    pre_sel = sch_il_pre_win[pre_group];
    cas_ent = ent[cas_sel.entry];
    act_ent = ent[act_sel.entry];

    sch_te_req = '0;
    sch_te_req[TE_REQ_CAS].valid = cas_found;
    sch_te_req[TE_REQ_CAS].cmd = cas_sel.is_rd ? CMD_RD : CMD_WR;
    sch_te_req[TE_REQ_CAS].rank = cas_group[BANK_GROUP_W-1:BG_W];
    sch_te_req[TE_REQ_CAS].bg = cas_group[BG_W-1:0];
    sch_te_req[TE_REQ_CAS].ba = cas_sel.ba;
    sch_te_req[TE_REQ_CAS].row = cas_sel.row;
    sch_te_req[TE_REQ_CAS].col = cas_ent.addr.col;
    sch_te_req[TE_REQ_CAS].ap = cas_sel.ap;

    sch_te_req[TE_REQ_ACT].valid = act_found;
    sch_te_req[TE_REQ_ACT].cmd = CMD_ACT;
    sch_te_req[TE_REQ_ACT].rank = act_group[BANK_GROUP_W-1:BG_W];
    sch_te_req[TE_REQ_ACT].bg = act_group[BG_W-1:0];
    sch_te_req[TE_REQ_ACT].ba = act_sel.ba;
    sch_te_req[TE_REQ_ACT].row = act_ent.addr.row;

    sch_te_req[TE_REQ_PRE].valid = pre_found;
    sch_te_req[TE_REQ_PRE].cmd = CMD_PRE;
    sch_te_req[TE_REQ_PRE].rank = pre_group[BANK_GROUP_W-1:BG_W];
    sch_te_req[TE_REQ_PRE].bg = pre_group[BG_W-1:0];
    sch_te_req[TE_REQ_PRE].ba = pre_sel.ba;

    sch_te_req[TE_REQ_MAINT] = maint_cmd;
  end

  // the loop crosses into the timing engine combinationally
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

  // results of the placement
  logic cas_done;
  logic act_done;
  logic pre_done;
  logic maint_done;
  logic preab_done;
  logic [BANK_W-1:0] cas_bank;
  logic [BANK_W-1:0] act_bank;
  logic [BANK_W-1:0] pre_bank;
  qs_sch_issue_t issue_d;

  always_comb begin
    cas_done = te_sch_placed[TE_REQ_CAS];
    act_done = te_sch_placed[TE_REQ_ACT];
    pre_done = te_sch_placed[TE_REQ_PRE];
    maint_done = te_sch_placed[TE_REQ_MAINT];
    preab_done = maint_done && (maint_cmd.cmd == CMD_PREAB);
    cas_bank = {cas_group, cas_sel.ba};
    act_bank = {act_group, act_sel.ba};
    pre_bank = {pre_group, pre_sel.ba};

    issue_d = '0;
    issue_d.cas_valid = cas_done;
    issue_d.cas_entry = cas_sel.entry;
    issue_d.cas_rd = cas_sel.is_rd;
    issue_d.cas_bank = cas_bank;
    issue_d.act_valid = act_done;
    issue_d.act_entry = act_sel.entry;
    issue_d.act_bank = act_bank;
    issue_d.close = close_mask;
    if (act_done) issue_d.changed[act_bank] = 1'b1;
    if (pre_done) issue_d.changed[pre_bank] = 1'b1;
    if (cas_done && cas_sel.ap) issue_d.changed[cas_bank] = 1'b1;
    if (preab_done) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (RANK_W'(b >> (BG_W + BA_W)) == maint_cmd.rank) issue_d.changed[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else begin
      issue_q <= issue_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_refused_q <= '0;
    end else if (!maint_cmd.valid || maint_done || maint_yield) begin
      maint_refused_q <= '0;
    end else begin
      maint_refused_q <= maint_refused_q + 1'b1;
    end
  end

  // rotation and rank switching
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cas_rank_q  <= '0;
      last_cas_group_q <= '0;
      last_act_group_q <= '0;
      switch_count_q   <= '0;
    end else begin
      if (cas_done) begin
        last_cas_rank_q  <= cas_group[BANK_GROUP_W-1:BG_W];
        last_cas_group_q <= cas_group;
        if (cas_group[BANK_GROUP_W-1:BG_W] != last_cas_rank_q) begin
          if (switch_count_q != '1) switch_count_q <= switch_count_q + 1'b1;
        end else begin
          switch_count_q <= '0;
        end
      end
      if (act_done) last_act_group_q <= act_group;
    end
  end

  // issue outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cq_cas <= '0;
      sch_cq_bank_evt <= '0;
      sch_ecc_rd_issue <= 1'b0;
      sch_rh_maint_ack <= 1'b0;
      sch_ip_maint_ack <= 1'b0;
      sch_rh_act <= '0;
    end else begin
      sch_cq_cas.valid <= cas_done;
      sch_cq_cas.is_write_q <= (cas_sel.entry >= ENT_W'(RQ_DEPTH));
      sch_cq_cas.is_rd <= cas_sel.is_rd;
      sch_cq_cas.ap <= cas_sel.ap;
      sch_cq_cas.idx <= (cas_sel.entry >= ENT_W'(RQ_DEPTH)) ? RQ_IDX_W'(cas_sel.entry - ENT_W'(RQ_DEPTH)) :
          RQ_IDX_W'(cas_sel.entry);

      sch_cq_bank_evt[0].valid <= act_done;
      sch_cq_bank_evt[0].kind <= BEV_ACT;
      sch_cq_bank_evt[0].bank <= '{rank: act_group[BANK_GROUP_W-1:BG_W], bg: act_group[BG_W-1:0], ba: act_sel.ba};
      sch_cq_bank_evt[0].row <= act_ent.addr.row;
      sch_cq_bank_evt[1].valid <= pre_done;
      sch_cq_bank_evt[1].kind <= BEV_PRE;
      sch_cq_bank_evt[1].bank <= '{rank: pre_group[BANK_GROUP_W-1:BG_W], bg: pre_group[BG_W-1:0], ba: pre_sel.ba};
      sch_cq_bank_evt[1].row <= '0;
      sch_cq_bank_evt[2].valid <= cas_done && cas_sel.ap;
      sch_cq_bank_evt[2].kind <= BEV_PRE;
      sch_cq_bank_evt[2].bank <= '{rank: cas_group[BANK_GROUP_W-1:BG_W], bg: cas_group[BG_W-1:0], ba: cas_sel.ba};
      sch_cq_bank_evt[2].row <= cas_sel.row;
      sch_cq_bank_evt[3].valid <= preab_done;
      sch_cq_bank_evt[3].kind <= BEV_PRE_RANK;
      sch_cq_bank_evt[3].bank <= '{rank: maint_cmd.rank, bg: '0, ba: '0};
      sch_cq_bank_evt[3].row <= '0;

      sch_ecc_rd_issue <= cas_done && cas_sel.is_rd;
      sch_rh_maint_ack <= maint_done && !maint_internal && sel_rh;
      sch_ip_maint_ack <= maint_done && !maint_internal && sel_ip;

      sch_rh_act.valid <= act_done;
      sch_rh_act.bank <= '{rank: act_group[BANK_GROUP_W-1:BG_W], bg: act_group[BG_W-1:0], ba: act_sel.ba};
      sch_rh_act.row <= act_ent.addr.row;
      sch_rh_act.src <= act_ent.src;
    end
  end

endmodule
