module qs_scheduler
  import qs_pkg::*;
  import qs_sch_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    // the bundle goes to every unit whole, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // queue summaries
    input qs_cq_entry_t [RQ_DEPTH-1:0] cq_sch_rd_entry,
    input qs_cq_entry_t [WQ_DEPTH-1:0] cq_sch_wr_entry,
    input logic                        ecc_sch_rd_credit_ok,

    // maintenance requesters
    input  qs_maint_req_t                 rh_sch_maint,
    input  logic          [NUM_BANKS-1:0] rh_sch_act_block,
    output logic                          sch_rh_maint_ack,
    input  qs_maint_req_t                 ip_sch_maint,
    input  logic                          ip_run,
    output logic                          sch_ip_maint_ack,

    // issue loop with the timing engine
    output qs_dfi_cmd_t [TE_NUM_REQ-1:0] sch_te_req,
    input  logic        [TE_NUM_REQ-1:0] te_sch_placed,
    input  logic        [ NUM_BANKS-1:0] te_sch_act_rdy,
    input  logic        [ NUM_BANKS-1:0] te_sch_rd_rdy,
    input  logic        [ NUM_BANKS-1:0] te_sch_wr_rdy,
    input  logic        [ NUM_BANKS-1:0] te_sch_pre_rdy,
    input  logic        [ NUM_BANKS-1:0] te_cq_bank_open,

    // issue results, registered
    output qs_cas_issue_t                    sch_cq_cas,
    output qs_bank_evt_t  [NUM_BANK_EVT-1:0] sch_cq_bank_evt,
    output logic                             sch_ecc_rd_issue,
    output qs_act_evt_t                      sch_rh_act,
    output qs_service_t                      sch_qa_service
);

  localparam int unsigned NUM_ENT = RQ_DEPTH + WQ_DEPTH;
  localparam int unsigned ENT_W = $clog2(NUM_ENT);
  localparam int unsigned NUM_GROUPS = NUM_RANKS * NUM_BG;
  localparam int unsigned GROUP_W = RANK_W + BG_W;
  localparam int unsigned HIT_W = 6;
  localparam int unsigned BATCH_W = 6;
  localparam int unsigned SWITCH_W = 4;

  // urgent, class, under the hit cap, age
  localparam int unsigned ENT_KEY_W = 1 + 2 + 1 + AGE_W;
  // urgent, rank preference, entry key, round robin
  localparam int unsigned CAS_KEY_W = 1 + 1 + ENT_KEY_W + 1;
  // entry key, round robin
  localparam int unsigned ACT_KEY_W = ENT_KEY_W + 1;
  // forced close, urgent miss
  localparam int unsigned PRE_KEY_W = 2;

  typedef struct packed {
    logic                 valid;
    logic [ENT_W-1:0]     entry;
    logic                 is_write_q;
    logic                 is_rd;
    logic                 ap;
    logic                 any_batch;
    logic [BA_W-1:0]      ba;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [SRC_W-1:0]     src;
    logic [ENT_KEY_W-1:0] key;
  } cas_win_t;

  typedef struct packed {
    logic                 valid;
    logic [BA_W-1:0]      ba;
    logic [ROW_W-1:0]     row;
    logic [SRC_W-1:0]     src;
    logic [ENT_KEY_W-1:0] key;
  } act_win_t;

  typedef struct packed {
    logic            valid;
    logic            forced;
    logic            urgent;
    logic [BA_W-1:0] ba;
  } pre_win_t;

  // flat view of both queues
  qs_cq_entry_t [NUM_ENT-1:0] ent;
  always_comb begin
    for (int unsigned e = 0; e < RQ_DEPTH; e++) ent[e] = cq_sch_rd_entry[e];
    for (int unsigned e = 0; e < WQ_DEPTH; e++) ent[RQ_DEPTH+e] = cq_sch_wr_entry[e];
  end

  // registered state
  cas_win_t cas_win_q[NUM_GROUPS];
  act_win_t act_win_q[NUM_GROUPS];
  pre_win_t pre_win_q[NUM_GROUPS];
  logic [NUM_BANKS-1:0] bank_work_q;
  logic [NUM_BANKS-1:0] changed_bank_q;
  logic [NUM_BANKS-1:0] close_mask_q;
  logic prev_cas_q;
  logic [ENT_W-1:0] prev_cas_entry_q;
  logic [GROUP_W-1:0] prev_cas_group_q;
  logic prev_act_q;
  logic [GROUP_W-1:0] prev_act_group_q;
  logic [NUM_BANKS-1:0][HIT_W-1:0] hits_q;
  logic drain_q;
  logic cut_hold_q;
  logic [BATCH_W-1:0] batch_q;
  logic [Q_CNT_W-1:0] wocc_q;
  logic rd_pending_q;
  logic hi_rd_pending_q;
  logic [RANK_W-1:0] last_cas_rank_q;
  logic [GROUP_W-1:0] last_cas_group_q;
  logic [GROUP_W-1:0] last_act_group_q;
  logic [SWITCH_W-1:0] switch_count_q;

  // per-entry decode
  logic [NUM_ENT-1:0] ent_dir_ok;
  logic [NUM_ENT-1:0] ent_is_rd;
  logic [NUM_ENT-1:0] ent_cas_elig;
  logic [NUM_ENT-1:0] ent_act_elig;
  logic [NUM_ENT-1:0][BANK_W-1:0] ent_bank;
  logic [NUM_ENT-1:0][ENT_KEY_W-1:0] ent_key;

  // per-bank summaries
  logic [NUM_BANKS-1:0] bank_hit_wait;
  logic [NUM_BANKS-1:0] bank_miss_wait;
  logic [NUM_BANKS-1:0] bank_miss_urgent;
  logic [NUM_BANKS-1:0] bank_hit_any;
  logic [NUM_BANKS-1:0] bank_hit_multi;
  logic [NUM_BANKS-1:0] bank_work;
  logic [NUM_BANKS-1:0] bank_capped;
  logic [NUM_BANKS-1:0] bank_pre_cand;

  // queue occupancy for batching
  logic [Q_CNT_W-1:0] wocc;
  logic rd_pending;
  logic hi_rd_pending;

  // hit cap of zero leaves streaks unlimited
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_capped[b] = (cfg.sched.hit_cap != '0) && (hits_q[b] >= cfg.sched.hit_cap);
    end
  end

  // stage one: entry eligibility
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENT; e++) begin
      logic is_wq;
      logic masked;
      logic [BANK_W-1:0] b;

      is_wq = (e >= RQ_DEPTH);
      b = {ent[e].addr.rank, ent[e].addr.bg, ent[e].addr.ba};
      ent_bank[e] = b;
      ent_is_rd[e] = !is_wq || ent[e].need_rd;

      // read entries follow the batch, rmw reads go any time
      if (!is_wq) ent_dir_ok[e] = ent[e].need_rd && (!drain_q || ent[e].rd_dep);
      else if (ent[e].need_rd) ent_dir_ok[e] = 1'b1;
      else ent_dir_ok[e] = drain_q || ent[e].wr_dep;

      masked = (prev_cas_q && prev_cas_entry_q == ENT_W'(e)) || changed_bank_q[b] || close_mask_q[b];
      ent_dir_ok[e] = ent_dir_ok[e] && ent[e].valid && ent[e].cas_ok && !masked;

      ent_act_elig[e] = ent_dir_ok[e] && !ent[e].row_hit && !te_cq_bank_open[b] &&
                        te_sch_act_rdy[b] && !rh_sch_act_block[b];
      ent_key[e] = {ent[e].urgent, ent[e].cls, !bank_capped[b], ent[e].age};
    end
  end

  // stage one: bank summaries and batching counts
  always_comb begin
    bank_hit_wait = '0;
    bank_miss_wait = '0;
    bank_miss_urgent = '0;
    bank_hit_any = '0;
    bank_hit_multi = '0;
    bank_work = '0;
    wocc = '0;
    rd_pending = 1'b0;
    hi_rd_pending = 1'b0;
    for (int unsigned e = 0; e < NUM_ENT; e++) begin
      logic [BANK_W-1:0] b;
      b = ent_bank[e];
      if (ent[e].valid) begin
        bank_work[b] = 1'b1;
        if (ent[e].row_hit) begin
          bank_hit_multi[b] = bank_hit_multi[b] | bank_hit_any[b];
          bank_hit_any[b]   = 1'b1;
        end
      end
      if (ent_dir_ok[e] && ent[e].row_hit) bank_hit_wait[b] = 1'b1;
      if (ent_dir_ok[e] && !ent[e].row_hit && te_cq_bank_open[b]) begin
        bank_miss_wait[b] = 1'b1;
        if (ent[e].urgent) bank_miss_urgent[b] = 1'b1;
      end
      if (e < RQ_DEPTH) begin
        if (ent[e].valid && ent[e].need_rd && !ent[e].rd_blocked) begin
          rd_pending = 1'b1;
          if (ent[e].cls == CLS_HIGH) hi_rd_pending = 1'b1;
        end
      end else if (ent[e].valid && !ent[e].rd_blocked) begin
        wocc = wocc + 1'b1;
      end
    end

    // a capped streak stops taking hits while a miss waits for the bank
    for (int unsigned e = 0; e < NUM_ENT; e++) begin
      logic [BANK_W-1:0] b;
      b = ent_bank[e];
      ent_cas_elig[e] = ent_dir_ok[e] && ent[e].row_hit && te_cq_bank_open[b] &&
                        (ent_is_rd[e] ? te_sch_rd_rdy[b] : te_sch_wr_rdy[b]) &&
                        !(bank_capped[b] && bank_miss_wait[b]);
    end

    // open rows with a waiting miss close once their hits are done or capped
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_pre_cand[b] = te_cq_bank_open[b] && te_sch_pre_rdy[b] && !changed_bank_q[b] &&
                         ((bank_miss_wait[b] && (!bank_hit_wait[b] || bank_capped[b])) || close_mask_q[b]);
    end
  end

  // stage one: per bank group winners
  cas_win_t cas_win_d[NUM_GROUPS];
  act_win_t act_win_d[NUM_GROUPS];
  pre_win_t pre_win_d[NUM_GROUPS];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic [NUM_ENT-1:0] cas_valid;
    logic [NUM_ENT-1:0] act_valid;
    localparam logic [GROUP_W-1:0] GROUP_ID = GROUP_W'(unsigned'(g));
    logic group_cas_found;
    logic group_act_found;
    logic [ENT_W-1:0] cas_idx;
    logic [ENT_W-1:0] act_idx;

    always_comb begin
      for (int unsigned e = 0; e < NUM_ENT; e++) begin
        logic in_group;
        in_group = (ent_bank[e][BANK_W-1:BA_W] == GROUP_ID);
        cas_valid[e] = ent_cas_elig[e] && in_group;
        act_valid[e] = ent_act_elig[e] && in_group;
      end
    end

    qs_sch_pick #(
        .N(NUM_ENT),
        .KEY_W(ENT_KEY_W)
    ) u_cas_pick (
        .valid(cas_valid),
        .key  (ent_key),
        .found(group_cas_found),
        .idx  (cas_idx)
    );

    qs_sch_pick #(
        .N(NUM_ENT),
        .KEY_W(ENT_KEY_W)
    ) u_act_pick (
        .valid(act_valid),
        .key  (ent_key),
        .found(group_act_found),
        .idx  (act_idx)
    );

    always_comb begin
      /* verilator lint_off UNUSEDSIGNAL */
      qs_cq_entry_t cas_ent;
      qs_cq_entry_t act_ent;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [BANK_W-1:0] win_bank;
      logic ap;

      cas_ent  = ent[cas_idx];
      act_ent  = ent[act_idx];
      win_bank = ent_bank[cas_idx];
      case (cfg.sched.page_policy)
        PAGE_CLOSED: ap = 1'b1;
        PAGE_ADAPTIVE: ap = !bank_hit_multi[win_bank];
        PAGE_OPEN: ap = 1'b0;
        default: ap = 1'b0;
      endcase

      cas_win_d[g].valid = group_cas_found;
      cas_win_d[g].entry = cas_idx;
      cas_win_d[g].is_write_q = (cas_idx >= ENT_W'(RQ_DEPTH));
      cas_win_d[g].is_rd = ent_is_rd[cas_idx];
      cas_win_d[g].ap = ap && !(cas_win_d[g].is_write_q && cas_ent.need_rd);
      cas_win_d[g].any_batch = cas_win_d[g].is_write_q ? (cas_ent.need_rd || cas_ent.wr_dep) : cas_ent.rd_dep;
      cas_win_d[g].ba = cas_ent.addr.ba;
      cas_win_d[g].row = cas_ent.addr.row;
      cas_win_d[g].col = cas_ent.addr.col;
      cas_win_d[g].src = cas_ent.src;
      cas_win_d[g].key = ent_key[cas_idx];

      act_win_d[g].valid = group_act_found;
      act_win_d[g].ba = act_ent.addr.ba;
      act_win_d[g].row = act_ent.addr.row;
      act_win_d[g].src = act_ent.src;
      act_win_d[g].key = ent_key[act_idx];

      // precharge: forced closes first, then banks with an urgent miss
      pre_win_d[g] = '0;
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        logic [BANK_W-1:0] b;
        b = {GROUP_ID, BA_W'(a)};
        if (bank_pre_cand[b] && (!pre_win_d[g].valid ||
            {close_mask_q[b], bank_miss_urgent[b]} > {pre_win_d[g].forced, pre_win_d[g].urgent})) begin
          pre_win_d[g].valid = 1'b1;
          pre_win_d[g].forced = close_mask_q[b];
          pre_win_d[g].urgent = bank_miss_urgent[b];
          pre_win_d[g].ba = BA_W'(a);
        end
      end
    end
  end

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
    // a requester that was acked last cycle still shows its old request
    rh_req = rh_sch_maint.valid && !sch_rh_maint_ack && ip_run;
    ip_req = ip_sch_maint.valid && !sch_ip_maint_ack;
    rh_target = maint_target(rh_sch_maint);
    ip_target = maint_target(ip_sch_maint);

    sel_ip = ip_req && (!ip_run || !(rh_req && rh_sch_maint.urgent));
    sel_rh = !sel_ip && rh_req && (rh_sch_maint.urgent || ((rh_target & bank_work_q) == '0));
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
  logic [NUM_GROUPS-1:0] cas_cand;
  logic [NUM_GROUPS-1:0] act_cand;
  logic [NUM_GROUPS-1:0] pre_cand;
  logic [NUM_GROUPS-1:0][CAS_KEY_W-1:0] cas_key;
  logic [NUM_GROUPS-1:0][ACT_KEY_W-1:0] act_key;
  logic [NUM_GROUPS-1:0][PRE_KEY_W-1:0] pre_key;
  logic cas_found;
  logic act_found;
  logic pre_found;
  logic [GROUP_W-1:0] cas_group;
  logic [GROUP_W-1:0] act_group;
  logic [GROUP_W-1:0] pre_group;
  logic switch_ok;

  always_comb begin
    switch_ok = (cfg.sched.rank_switch_limit == '0) || (switch_count_q < cfg.sched.rank_switch_limit);
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic [BANK_W-1:0] cb;
      logic [BANK_W-1:0] ab;
      logic [BANK_W-1:0] pb;
      logic [RANK_W-1:0] rank;

      rank = RANK_W'(g >> BG_W);
      cb = {g[GROUP_W-1:0], cas_win_q[g].ba};
      ab = {g[GROUP_W-1:0], act_win_q[g].ba};
      pb = {g[GROUP_W-1:0], pre_win_q[g].ba};

      cas_cand[g] = cas_win_q[g].valid && ip_run && !changed_bank_q[cb] && !close_mask[cb] &&
                    !(prev_cas_q && (prev_cas_entry_q == cas_win_q[g].entry || prev_cas_group_q == GROUP_W'(g))) &&
                    (!cas_win_q[g].is_rd || ecc_sch_rd_credit_ok) &&
                    (cas_win_q[g].any_batch || (cas_win_q[g].is_rd != drain_q));
      cas_key[g] = {
        cas_win_q[g].key[ENT_KEY_W-1],
        switch_ok || (rank == last_cas_rank_q),
        cas_win_q[g].key,
        GROUP_W'(g) > last_cas_group_q
      };

      act_cand[g] = act_win_q[g].valid && ip_run && !changed_bank_q[ab] && !act_block[ab] &&
                    !(prev_act_q && prev_act_group_q == GROUP_W'(g));
      act_key[g] = {act_win_q[g].key, GROUP_W'(g) > last_act_group_q};

      pre_cand[g] = pre_win_q[g].valid && !changed_bank_q[pb] && (ip_run || close_mask[pb]) &&
                    (!pre_win_q[g].forced || close_mask[pb]);
      pre_key[g] = {close_mask[pb], pre_win_q[g].urgent};
    end
  end

  qs_sch_pick #(
      .N(NUM_GROUPS),
      .KEY_W(CAS_KEY_W)
  ) u_cas_final (
      .valid(cas_cand),
      .key  (cas_key),
      .found(cas_found),
      .idx  (cas_group)
  );

  qs_sch_pick #(
      .N(NUM_GROUPS),
      .KEY_W(ACT_KEY_W)
  ) u_act_final (
      .valid(act_cand),
      .key  (act_key),
      .found(act_found),
      .idx  (act_group)
  );

  qs_sch_pick #(
      .N(NUM_GROUPS),
      .KEY_W(PRE_KEY_W)
  ) u_pre_final (
      .valid(pre_cand),
      .key  (pre_key),
      .found(pre_found),
      .idx  (pre_group)
  );

  // requests to the timing engine
  /* verilator lint_off UNUSEDSIGNAL */
  cas_win_t cas_sel;
  act_win_t act_sel;
  pre_win_t pre_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cas_sel = cas_win_q[cas_group];
    act_sel = act_win_q[act_group];
    pre_sel = pre_win_q[pre_group];

    sch_te_req = '0;
    sch_te_req[TE_REQ_CAS].valid = cas_found;
    sch_te_req[TE_REQ_CAS].cmd = cas_sel.is_rd ? CMD_RD : CMD_WR;
    sch_te_req[TE_REQ_CAS].rank = cas_group[GROUP_W-1:BG_W];
    sch_te_req[TE_REQ_CAS].bg = cas_group[BG_W-1:0];
    sch_te_req[TE_REQ_CAS].ba = cas_sel.ba;
    sch_te_req[TE_REQ_CAS].row = cas_sel.row;
    sch_te_req[TE_REQ_CAS].col = cas_sel.col;
    sch_te_req[TE_REQ_CAS].ap = cas_sel.ap;

    sch_te_req[TE_REQ_ACT].valid = act_found;
    sch_te_req[TE_REQ_ACT].cmd = CMD_ACT;
    sch_te_req[TE_REQ_ACT].rank = act_group[GROUP_W-1:BG_W];
    sch_te_req[TE_REQ_ACT].bg = act_group[BG_W-1:0];
    sch_te_req[TE_REQ_ACT].ba = act_sel.ba;
    sch_te_req[TE_REQ_ACT].row = act_sel.row;

    sch_te_req[TE_REQ_PRE].valid = pre_found;
    sch_te_req[TE_REQ_PRE].cmd = CMD_PRE;
    sch_te_req[TE_REQ_PRE].rank = pre_group[GROUP_W-1:BG_W];
    sch_te_req[TE_REQ_PRE].bg = pre_group[BG_W-1:0];
    sch_te_req[TE_REQ_PRE].ba = pre_sel.ba;

    sch_te_req[TE_REQ_MAINT] = maint_cmd;
  end

  // results of the placement
  logic cas_done;
  logic act_done;
  logic pre_done;
  logic maint_done;
  logic [BANK_W-1:0] cas_bank;
  logic [BANK_W-1:0] act_bank;
  logic [BANK_W-1:0] pre_bank;
  logic [NUM_BANKS-1:0] changed_bank_d;
  logic [NUM_BANKS-1:0][HIT_W-1:0] hits_d;
  logic [NUM_BANKS-1:0] hits_en;

  always_comb begin
    cas_done = te_sch_placed[TE_REQ_CAS];
    act_done = te_sch_placed[TE_REQ_ACT];
    pre_done = te_sch_placed[TE_REQ_PRE];
    maint_done = te_sch_placed[TE_REQ_MAINT];
    cas_bank = {cas_group, cas_sel.ba};
    act_bank = {act_group, act_sel.ba};
    pre_bank = {pre_group, pre_sel.ba};

    changed_bank_d = '0;
    if (act_done) changed_bank_d[act_bank] = 1'b1;
    if (pre_done) changed_bank_d[pre_bank] = 1'b1;
    if (cas_done && cas_sel.ap) changed_bank_d[cas_bank] = 1'b1;
    if (maint_done && maint_cmd.cmd == CMD_PREAB) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (RANK_W'(b >> (BG_W + BA_W)) == maint_cmd.rank) changed_bank_d[b] = 1'b1;
      end
    end

    hits_d  = hits_q;
    hits_en = '0;
    if (cas_done && hits_q[cas_bank] != '1) begin
      hits_d[cas_bank]  = hits_q[cas_bank] + 1'b1;
      hits_en[cas_bank] = 1'b1;
    end
    if (act_done) begin
      hits_d[act_bank]  = '0;
      hits_en[act_bank] = 1'b1;
    end
  end

  // write batching
  logic drain_d;
  logic cut_hold_d;
  logic wq_full;
  logic wr_done;
  logic [1:0] wr_recent_q;
  logic [Q_CNT_W-1:0] wocc_now;

  always_comb begin
    // the summary lags the last two cycles of issue
    wocc_now = wocc_q - Q_CNT_W'(wr_recent_q[0]) - Q_CNT_W'(wr_recent_q[1]);
    if (wocc_now > wocc_q) wocc_now = '0;
    wq_full = (wocc_now >= Q_CNT_W'(WQ_DEPTH));
    wr_done = cas_done && !cas_sel.is_rd;
    drain_d = drain_q;
    cut_hold_d = cut_hold_q && hi_rd_pending_q;
    if (!drain_q) begin
      if (wq_full || (wocc_now != '0 && !rd_pending_q) ||
          (wocc_now >= cfg.sched.wq_high && !(cut_hold_q && hi_rd_pending_q))) begin
        drain_d = 1'b1;
      end
    end else if (wocc_now == '0) begin
      drain_d = 1'b0;
    end else if (rd_pending_q && !wq_full) begin
      if (hi_rd_pending_q && batch_q >= cfg.sched.min_batch) begin
        drain_d = 1'b0;
        cut_hold_d = 1'b1;
      end else if (wocc_now <= cfg.sched.wq_low) begin
        drain_d = 1'b0;
      end
    end
  end

  // stage one and bookkeeping registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        cas_win_q[g] <= '0;
        act_win_q[g] <= '0;
        pre_win_q[g] <= '0;
      end
      bank_work_q <= '0;
      close_mask_q <= '0;
      changed_bank_q <= '0;
      wocc_q <= '0;
      rd_pending_q <= 1'b0;
      hi_rd_pending_q <= 1'b0;
    end else begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        cas_win_q[g] <= cas_win_d[g];
        act_win_q[g] <= act_win_d[g];
        pre_win_q[g] <= pre_win_d[g];
      end
      bank_work_q <= bank_work;
      close_mask_q <= close_mask;
      changed_bank_q <= changed_bank_d;
      wocc_q <= wocc;
      rd_pending_q <= rd_pending;
      hi_rd_pending_q <= hi_rd_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (hits_en[b]) hits_q[b] <= hits_d[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_cas_q <= 1'b0;
      prev_cas_entry_q <= '0;
      prev_cas_group_q <= '0;
      prev_act_q <= 1'b0;
      prev_act_group_q <= '0;
    end else begin
      prev_cas_q <= cas_done;
      prev_act_q <= act_done;
      if (cas_done) begin
        prev_cas_entry_q <= cas_sel.entry;
        prev_cas_group_q <= cas_group;
      end
      if (act_done) prev_act_group_q <= act_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
      cut_hold_q <= 1'b0;
      batch_q <= '0;
      wr_recent_q <= '0;
    end else begin
      drain_q <= drain_d;
      wr_recent_q <= {wr_recent_q[0], wr_done};
      cut_hold_q <= cut_hold_d;
      if (drain_d && !drain_q) batch_q <= '0;
      else if (wr_done && drain_q && batch_q != '1) batch_q <= batch_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cas_rank_q  <= '0;
      last_cas_group_q <= '0;
      last_act_group_q <= '0;
      switch_count_q   <= '0;
    end else begin
      if (cas_done) begin
        last_cas_rank_q  <= cas_group[GROUP_W-1:BG_W];
        last_cas_group_q <= cas_group;
        if (cas_group[GROUP_W-1:BG_W] != last_cas_rank_q) begin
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
      sch_qa_service <= '0;
    end else begin
      sch_cq_cas.valid <= cas_done;
      sch_cq_cas.is_write_q <= cas_sel.is_write_q;
      sch_cq_cas.is_rd <= cas_sel.is_rd;
      sch_cq_cas.ap <= cas_sel.ap;
      sch_cq_cas.idx <= cas_sel.is_write_q ? RQ_IDX_W'(cas_sel.entry - ENT_W'(RQ_DEPTH)) : RQ_IDX_W'(cas_sel.entry);

      sch_cq_bank_evt[0].valid <= act_done;
      sch_cq_bank_evt[0].kind <= BEV_ACT;
      sch_cq_bank_evt[0].bank <= '{
          rank: act_group[GROUP_W-1:BG_W],
          bg: act_group[BG_W-1:0],
          ba: act_sel.ba
      };
      sch_cq_bank_evt[0].row <= act_sel.row;
      sch_cq_bank_evt[1].valid <= pre_done;
      sch_cq_bank_evt[1].kind <= BEV_PRE;
      sch_cq_bank_evt[1].bank <= '{
          rank: pre_group[GROUP_W-1:BG_W],
          bg: pre_group[BG_W-1:0],
          ba: pre_sel.ba
      };
      sch_cq_bank_evt[1].row <= '0;
      sch_cq_bank_evt[2].valid <= cas_done && cas_sel.ap;
      sch_cq_bank_evt[2].kind <= BEV_PRE;
      sch_cq_bank_evt[2].bank <= '{
          rank: cas_group[GROUP_W-1:BG_W],
          bg: cas_group[BG_W-1:0],
          ba: cas_sel.ba
      };
      sch_cq_bank_evt[2].row <= cas_sel.row;
      sch_cq_bank_evt[3].valid <= maint_done && maint_cmd.cmd == CMD_PREAB;
      sch_cq_bank_evt[3].kind <= BEV_PRE_RANK;
      sch_cq_bank_evt[3].bank <= '{rank: maint_cmd.rank, bg: '0, ba: '0};
      sch_cq_bank_evt[3].row <= '0;

      sch_ecc_rd_issue <= cas_done && cas_sel.is_rd;
      sch_rh_maint_ack <= maint_done && !maint_internal && sel_rh;
      sch_ip_maint_ack <= maint_done && !maint_internal && sel_ip;

      sch_rh_act.valid <= act_done;
      sch_rh_act.bank <= '{
          rank: act_group[GROUP_W-1:BG_W],
          bg: act_group[BG_W-1:0],
          ba: act_sel.ba
      };
      sch_rh_act.row <= act_sel.row;
      sch_rh_act.src <= act_sel.src;

      sch_qa_service.cas_valid <= cas_done;
      sch_qa_service.cas_src <= cas_sel.src;
      sch_qa_service.act_valid <= act_done;
      sch_qa_service.act_src <= act_sel.src;
      sch_qa_service.rfm_valid <= 1'b0;
      sch_qa_service.rfm_src <= '0;
      sch_qa_service.rfm_cycles <= '0;
    end
  end

endmodule
