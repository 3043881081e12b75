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

    // bank state and readiness for the next cycle
    input logic [NUM_BANKS-1:0]            rh_sch_act_block,
    input logic [NUM_BANKS-1:0]            te_sch_act_rdy,
    input logic [NUM_BANKS-1:0]            te_sch_rd_rdy,
    input logic [NUM_BANKS-1:0]            te_sch_wr_rdy,
    input logic [NUM_BANKS-1:0]            te_sch_pre_rdy,
    input logic [NUM_BANKS-1:0]            te_cq_bank_open,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row,

    // stage one winners to the issue loop, and what it placed
    output qs_sch_cas_win_t [     NUM_BANK_GROUPS-1:0] sch_il_cas_win,
    output qs_sch_act_win_t [     NUM_BANK_GROUPS-1:0] sch_il_act_win,
    output qs_sch_pre_win_t [     NUM_BANK_GROUPS-1:0] sch_il_pre_win,
    output logic                                  sch_il_drain,
    output logic            [NUM_RANKS-1:0][NUM_BA-1:0] sch_il_work,
    input  qs_sch_issue_t                         il_sch_issue,

    // hints and billing
    output logic        [NUM_BANKS-1:0] sch_rh_hi_work,
    output qs_service_t                 sch_qa_service
);

  localparam int unsigned BATCH_W = 6;
  // escalated, then turn or class, then the age tier
  localparam int unsigned GROUP_KEY_W = 2 + TIER_W;
  localparam logic [AGE_W-1:0] TIER_BASE = AGE_W'(4);

  localparam int unsigned HI_PHASES = 8;
  localparam int unsigned HI_PHASE_W = $clog2(HI_PHASES);
  localparam int unsigned HI_SLICE = NUM_ENT / HI_PHASES;
  localparam int unsigned LINE_KEY_W = BANK_W + ROW_W + COL_W;
  localparam int unsigned TURN_SUM_W = NCK_W + 2;
  localparam logic [TURN_SUM_W-1:0] TURN_MAX = TURN_SUM_W'({TURN_COST_W{1'b1}});

  typedef struct packed {
    logic [BA_W-1:0] ba;
    logic            high;
    logic            is_rd;
    logic            any_batch;
  } cas_pay_t;

  typedef struct packed {
    logic [BA_W-1:0] ba;
    logic            high;
  } miss_pay_t;

  // flat view of both queues
  qs_cq_entry_t [NUM_ENT-1:0] ent;
  always_comb begin
    for (int unsigned e = 0; e < RQ_DEPTH; e++) ent[e] = cq_sch_rd_entry[e];
    for (int unsigned e = 0; e < WQ_DEPTH; e++) ent[RQ_DEPTH+e] = cq_sch_wr_entry[e];
  end

  qs_sch_issue_t issue;
  assign issue = il_sch_issue;

  logic drain_q;
  logic hold_rd_q;
  logic hold_wr_q;
  logic [NUM_BANKS-1:0][HIT_W-1:0] hits_q;
  logic [NUM_BANKS-1:0] pre_want_q;
  logic [NUM_BANKS-1:0] pre_urgent_q;
  logic [NUM_BANK_GROUPS-1:0][ENT_W-1:0] last_served_q;
  qs_sch_cas_win_t [NUM_BANK_GROUPS-1:0] cas_win_q;
  qs_sch_act_win_t [NUM_BANK_GROUPS-1:0] act_win_q;
  qs_sch_pre_win_t [NUM_BANK_GROUPS-1:0] pre_win_q;

  // per-bank readiness
  logic [NUM_BANKS-1:0] bank_capped;
  logic [NUM_BANKS-1:0] bank_rd_ok;
  logic [NUM_BANKS-1:0] bank_wr_ok;
  logic [NUM_BANKS-1:0] bank_miss_ok;
  logic [NUM_BANKS-1:0] bank_miss_urgent_ok;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic blocked;
      logic [BANK_GROUP_W-1:0] group;
      logic cas_here;
      logic pre_base;
      logic pre_ok;
      logic act_ok;
      logic streak_end;

      group = BANK_GROUP_W'(b >> BA_W);
      blocked = issue.changed[b] || issue.close[b];
      bank_capped[b] = (cfg.sched.hit_cap != '0) && (hits_q[b] >= cfg.sched.hit_cap);

      // a capped streak, or any streak an escalated miss waits behind, stops taking hits
      // once the miss wants the bank
      streak_end = pre_want_q[b] && (bank_capped[b] || pre_urgent_q[b]);
      bank_rd_ok[b] = te_cq_bank_open[b] && te_sch_rd_rdy[b] && !blocked && !streak_end;
      bank_wr_ok[b] = te_cq_bank_open[b] && te_sch_wr_rdy[b] && !blocked && !streak_end;

      // an open row closes for a miss once it has served a hit and no better hit waits on it.
      // A capped row takes the miss before its PRE hint is set, because its streak only stops
      // once a miss wants the bank and the hint waits for tRTP after the streak.
      cas_here = cas_win_q[group].valid && (cas_win_q[group].ba == BA_W'(b));
      pre_base = !blocked && te_cq_bank_open[b] && ((hits_q[b] != '0) || !cas_win_q[group].valid);
      pre_ok = pre_base && (bank_capped[b] || (te_sch_pre_rdy[b] && !cas_here));
      act_ok = !blocked && !te_cq_bank_open[b] && te_sch_act_rdy[b] && !rh_sch_act_block[b];
      bank_miss_ok[b] = act_ok || pre_ok;
      // an escalated miss may close a row early, but only one that has served its own ACT
      bank_miss_urgent_ok[b] = act_ok || pre_ok ||
                               (!blocked && te_cq_bank_open[b] && (hits_q[b] != '0));
    end
  end

  // per-entry eligibility and priority
  logic [NUM_ENT-1:0] ent_cas;
  logic [NUM_ENT-1:0] ent_miss;
  logic [NUM_ENT-1:0][BANK_GROUP_W-1:0] ent_group;
  logic [NUM_ENT-1:0] ent_urgent;
  logic [NUM_ENT-1:0] ent_high;
  logic [NUM_ENT-1:0][TIER_W-1:0] ent_tier;
  logic [NUM_ENT-1:0][$bits(cas_pay_t)-1:0] ent_cas_pay;
  logic [NUM_ENT-1:0][$bits(miss_pay_t)-1:0] ent_miss_pay;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENT; e++) begin
      logic is_wq;
      logic is_rd;
      logic dir_ok;
      logic masked;
      logic base;
      logic [BANK_W-1:0] bank;
      cas_pay_t pay;
      miss_pay_t miss_pay;

      is_wq = (e >= RQ_DEPTH);
      bank = {ent[e].addr.rank, ent[e].addr.bg, ent[e].addr.ba};
      is_rd = !is_wq || ent[e].need_rd;

      // reads follow the batch, rmw reads go any time, dependencies cross it
      if (!is_wq) dir_ok = ent[e].need_rd && (!drain_q || ent[e].rd_dep);
      else if (ent[e].need_rd) dir_ok = 1'b1;
      else dir_ok = drain_q || ent[e].wr_dep;

      // hold the batch direction for a dependency that waits on the other one
      if (is_rd ? hold_rd_q : hold_wr_q) dir_ok = 1'b0;

      masked = issue.cas_valid && (issue.cas_entry == ENT_W'(e));
      base = ent[e].valid && ent[e].cas_ok && dir_ok && !masked;

      ent_cas[e] = base && ent[e].row_hit && (is_rd ? bank_rd_ok[bank] : bank_wr_ok[bank]);
      ent_miss[e] = base && !ent[e].row_hit &&
                    (ent[e].urgent ? bank_miss_urgent_ok[bank] : bank_miss_ok[bank]);
      ent_group[e] = bank[BANK_W-1:BA_W];
      ent_urgent[e] = ent[e].urgent;
      ent_high[e] = (ent[e].cls == CLS_HIGH);
      // one tier per doubling of the age from 8 cycles up
      ent_tier[e] = '0;
      for (int unsigned t = 1; t < (1 << TIER_W); t++) begin
        if (ent[e].age >= (TIER_BASE << t)) ent_tier[e] = TIER_W'(t);
      end
      miss_pay = '{ba: ent[e].addr.ba, high: ent_high[e]};
      ent_miss_pay[e] = miss_pay;
      pay = '{
          ba: ent[e].addr.ba,
          high: ent_high[e],
          is_rd: is_rd,
          any_batch: is_wq ? (ent[e].need_rd || ent[e].wr_dep) : ent[e].rd_dep
      };
      ent_cas_pay[e] = pay;
    end
  end

  // stage one: best cas and miss per bank group
  qs_sch_cas_win_t cas_win_d[NUM_BANK_GROUPS];
  qs_sch_act_win_t act_win_d[NUM_BANK_GROUPS];
  qs_sch_pre_win_t pre_win_d[NUM_BANK_GROUPS];
  logic [NUM_BA-1:0] pre_want_d[NUM_BANK_GROUPS];
  logic pre_urgent_d[NUM_BANK_GROUPS];

  for (genvar g = 0; g < NUM_BANK_GROUPS; g++) begin : g_group
    localparam logic [BANK_GROUP_W-1:0] GROUP_ID = BANK_GROUP_W'(unsigned'(g));

    logic [NUM_ENT-1:0] cas_valid;
    logic [NUM_ENT-1:0] miss_valid;
    logic [NUM_ENT-1:0][GROUP_KEY_W-1:0] group_key;
    logic cas_found;
    logic cas_multi;
    logic [GROUP_KEY_W-1:0] cas_prio;
    logic [ENT_W-1:0] cas_idx;
    cas_pay_t cas_pay;
    logic [$bits(cas_pay_t)-1:0] cas_pay_bits;
    logic miss_found;
    /* verilator lint_off UNUSEDSIGNAL */
    logic miss_multi;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [GROUP_KEY_W-1:0] miss_prio;
    logic [ENT_W-1:0] miss_idx;
    miss_pay_t miss_pay;
    logic [$bits(miss_pay_t)-1:0] miss_pay_bits;
    logic [BA_W-1:0] miss_ba;

    // escalated entries take turns below the group's last served entry, so refills
    // at a high index cannot starve a low one. The others go by class and age tier.
    always_comb begin
      for (int unsigned e = 0; e < NUM_ENT; e++) begin
        cas_valid[e]  = ent_cas[e] && (ent_group[e] == GROUP_ID);
        miss_valid[e] = ent_miss[e] && (ent_group[e] == GROUP_ID);
        group_key[e]  = ent_urgent[e] ? {1'b1, ENT_W'(e) < last_served_q[g], ent_tier[e]} :
                                         {1'b0, ent_high[e], ent_tier[e]};
      end
    end

    qs_sch_pick #(
        .N    (NUM_ENT),
        .KEY_W(GROUP_KEY_W),
        .PAY_W($bits(cas_pay_t))
    ) u_cas_pick (
        .valid       (cas_valid),
        .key         (group_key),
        .payload     (ent_cas_pay),
        .found       (cas_found),
        .multi       (cas_multi),
        .best_key    (cas_prio),
        .idx         (cas_idx),
        .best_payload(cas_pay_bits)
    );

    qs_sch_pick #(
        .N    (NUM_ENT),
        .KEY_W(GROUP_KEY_W),
        .PAY_W($bits(miss_pay_t))
    ) u_miss_pick (
        .valid       (miss_valid),
        .key         (group_key),
        .payload     (ent_miss_pay),
        .found       (miss_found),
        .multi       (miss_multi),
        .best_key    (miss_prio),
        .idx         (miss_idx),
        .best_payload(miss_pay_bits)
    );

    always_comb begin
      logic rmw_rd;
      logic ap;
      logic miss_open;
      logic [BANK_W-1:0] miss_bank;

      cas_pay = cas_pay_t'(cas_pay_bits);
      miss_pay = miss_pay_t'(miss_pay_bits);
      miss_ba = miss_pay.ba;

      // adaptive closes the row when no other hit in the group is ready
      rmw_rd = (cas_idx >= ENT_W'(RQ_DEPTH)) && cas_pay.is_rd;
      case (cfg.sched.page_policy)
        PAGE_CLOSED: ap = 1'b1;
        PAGE_ADAPTIVE: ap = !cas_multi;
        PAGE_OPEN: ap = 1'b0;
        default: ap = 1'b0;
      endcase

      cas_win_d[g] = '{
          valid: cas_found,
          prio: {cas_prio[GROUP_KEY_W-1], cas_pay.high},
          tier: cas_prio[TIER_W-1:0],
          entry: cas_idx,
          ba: cas_pay.ba,
          is_rd: cas_pay.is_rd,
          any_batch: cas_pay.any_batch,
          ap: ap && !rmw_rd,
          row: te_cq_open_row[{GROUP_ID, cas_pay.ba}]
      };

      miss_bank = {GROUP_ID, miss_ba};
      miss_open = te_cq_bank_open[miss_bank];
      act_win_d[g] = '{valid: miss_found && !miss_open, prio: {miss_prio[GROUP_KEY_W-1], miss_pay.high},
          tier: miss_prio[TIER_W-1:0],
          entry: miss_idx, ba: miss_ba};

      // banks a refresh needs closed go first, then the miss winner's open row
      pre_win_d[g] = '0;
      for (int unsigned a = NUM_BA; a > 0; a--) begin
        logic [BANK_W-1:0] b;
        b = {GROUP_ID, BA_W'(a - 1)};
        if (issue.close[b] && te_cq_bank_open[b] && te_sch_pre_rdy[b] && !issue.changed[b]) begin
          pre_win_d[g] = '{valid: 1'b1, forced: 1'b1, urgent: 1'b1, ba: BA_W'(a - 1)};
        end
      end
      if (!pre_win_d[g].valid && miss_found && miss_open && te_sch_pre_rdy[miss_bank]) begin
        pre_win_d[g] = '{valid: 1'b1, forced: 1'b0, urgent: miss_prio[GROUP_KEY_W-1], ba: miss_ba};
      end

      for (int unsigned a = 0; a < NUM_BA; a++) begin
        pre_want_d[g][a] = miss_found && miss_open && (miss_ba == BA_W'(a));
      end
      pre_urgent_d[g] = miss_prio[GROUP_KEY_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cas_win_q  <= '0;
      act_win_q  <= '0;
      pre_win_q  <= '0;
      pre_want_q <= '0;
      pre_urgent_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NUM_BANK_GROUPS; g++) begin
        cas_win_q[g] <= cas_win_d[g];
        act_win_q[g] <= act_win_d[g];
        pre_win_q[g] <= pre_win_d[g];
        pre_want_q[g*NUM_BA+:NUM_BA] <= pre_want_d[g];
        pre_urgent_q[g*NUM_BA+:NUM_BA] <= {NUM_BA{pre_urgent_d[g]}};
      end
    end
  end

  assign sch_il_cas_win = cas_win_q;
  assign sch_il_act_win = act_win_q;
  assign sch_il_pre_win = pre_win_q;

  // last served entry per bank group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_served_q <= '0;
    end else if (issue.cas_valid) begin
      last_served_q[issue.cas_bank[BANK_W-1:BA_W]] <= issue.cas_entry;
    end
  end

  // row-hit streaks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (issue.act_valid && issue.act_bank == BANK_W'(b)) hits_q[b] <= '0;
        else if (issue.cas_valid && issue.cas_bank == BANK_W'(b) && hits_q[b] != '1)
          hits_q[b] <= hits_q[b] + 1'b1;
      end
    end
  end

  // queue occupancy for batching and maintenance
  logic [Q_CNT_W-1:0] wocc;
  logic rd_pending;
  logic hi_rd_pending;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] work;

  logic dep_wr_ready;
  logic dep_rd_ready;

  always_comb begin
    wocc = '0;
    rd_pending = 1'b0;
    hi_rd_pending = 1'b0;
    work = '0;
    dep_wr_ready = 1'b0;
    dep_rd_ready = 1'b0;
    for (int unsigned e = 0; e < NUM_ENT; e++) begin
      if (ent[e].valid) work[ent[e].addr.rank][ent[e].addr.ba] = 1'b1;
      if (e < RQ_DEPTH) begin
        if (ent[e].valid && ent[e].need_rd && ent[e].rd_dep && ent[e].cas_ok && ent[e].row_hit)
          dep_rd_ready = 1'b1;
      end else if (ent[e].valid && !ent[e].need_rd && ent[e].wr_dep && ent[e].cas_ok && ent[e].row_hit) begin
        dep_wr_ready = 1'b1;
      end
      if (e < RQ_DEPTH) begin
        if (ent[e].valid && ent[e].need_rd && !ent[e].rd_blocked) begin
          rd_pending = 1'b1;
          if (ent[e].cls == CLS_HIGH || ent[e].urgent) hi_rd_pending = 1'b1;
        end
      end else if (ent[e].valid && !ent[e].rd_blocked) begin
        wocc = wocc + 1'b1;
      end
    end
  end

  // write batching
  logic [Q_CNT_W-1:0] wocc_q;
  logic rd_pending_q;
  logic hi_rd_pending_q;
  logic cut_hold_q;
  logic [BATCH_W-1:0] batch_q;
  logic wr_prev_q;
  logic drain_d;
  logic cut_hold_d;
  logic wq_full;
  logic wr_done;
  logic [Q_CNT_W-1:0] wocc_now;

  always_comb begin
    // the summary lags the last two cycles of issue
    wr_done = issue.cas_valid && !issue.cas_rd;
    wocc_now = wocc_q - Q_CNT_W'(wr_done) - Q_CNT_W'(wr_prev_q);
    if (wocc_now > wocc_q) wocc_now = '0;
    wq_full = (wocc_now >= Q_CNT_W'(WQ_DEPTH));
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wocc_q <= '0;
      rd_pending_q <= 1'b0;
      hi_rd_pending_q <= 1'b0;
      drain_q <= 1'b0;
      cut_hold_q <= 1'b0;
      batch_q <= '0;
      wr_prev_q <= 1'b0;
      sch_il_work <= '0;
      hold_rd_q <= 1'b0;
      hold_wr_q <= 1'b0;
    end else begin
      wocc_q <= wocc;
      rd_pending_q <= rd_pending;
      hi_rd_pending_q <= hi_rd_pending;
      drain_q <= drain_d;
      cut_hold_q <= cut_hold_d;
      wr_prev_q <= wr_done;
      sch_il_work <= work;

      // a continuous stream in the batch direction leaves no turnaround gap, so a dependency
      // whose row is open stops that stream until it has issued
      hold_rd_q <= dep_wr_ready && !drain_d;
      hold_wr_q <= dep_rd_ready && drain_d;
      if (drain_d && !drain_q) batch_q <= '0;
      else if (wr_done && drain_q && batch_q != '1) batch_q <= batch_q + 1'b1;
    end
  end

  assign sch_il_drain = drain_q;

  // high-class work per bank, gathered over several cycles because it is only a hint
  logic [HI_PHASE_W-1:0] hi_phase_q;
  logic [NUM_BANKS-1:0] hi_acc_q;
  logic [NUM_BANKS-1:0] hi_acc_d;

  always_comb begin
    hi_acc_d = (hi_phase_q == '0) ? '0 : hi_acc_q;
    for (int unsigned i = 0; i < HI_SLICE; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      qs_cq_entry_t slice_ent;
      /* verilator lint_on UNUSEDSIGNAL */
      slice_ent = ent[ENT_W'(hi_phase_q)*ENT_W'(HI_SLICE)+ENT_W'(i)];
      if (slice_ent.valid && slice_ent.cls == CLS_HIGH) begin
        hi_acc_d[{slice_ent.addr.rank, slice_ent.addr.bg, slice_ent.addr.ba}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_phase_q <= '0;
      hi_acc_q <= '0;
      sch_rh_hi_work <= '0;
    end else begin
      hi_phase_q <= (hi_phase_q == HI_PHASE_W'(HI_PHASES - 1)) ? '0 : hi_phase_q + 1'b1;
      hi_acc_q <= hi_acc_d;
      if (hi_phase_q == HI_PHASE_W'(HI_PHASES - 1)) sch_rh_hi_work <= hi_acc_d;
    end
  end

  // billing of the cycle's placed cas and act, one cycle after placement
  /* verilator lint_off UNUSEDSIGNAL */
  qs_cq_entry_t wr_ent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WQ_IDX_W-1:0] wr_idx;
  logic [LINE_KEY_W-1:0] wr_line;
  logic turn_due;
  logic turn_found;
  logic [SRC_W-1:0] turn_src;
  logic [TURN_SUM_W-1:0] turn_nck;
  logic [TURN_COST_W-1:0] turn_cycles;
  logic drain_prev_q;

  always_comb begin
    wr_idx = WQ_IDX_W'(issue.cas_entry - ENT_W'(RQ_DEPTH));
    wr_ent = cq_sch_wr_entry[wr_idx];
    wr_line = {wr_ent.addr.rank, wr_ent.addr.bg, wr_ent.addr.ba, wr_ent.addr.row, wr_ent.addr.col};

    // a write let out of batch order for a waiting read costs the turnaround
    turn_due = issue.cas_valid && !issue.cas_rd && (issue.cas_entry >= ENT_W'(RQ_DEPTH)) &&
               wr_ent.wr_dep && !drain_prev_q;
    turn_found = 1'b0;
    turn_src = '0;
    for (int unsigned e = 0; e < RQ_DEPTH; e++) begin
      if (!turn_found && ent[e].valid && ent[e].rd_blocked &&
          {ent[e].addr.rank, ent[e].addr.bg, ent[e].addr.ba, ent[e].addr.row, ent[e].addr.col} == wr_line) begin
        turn_found = 1'b1;
        turn_src = ent[e].src;
      end
    end

    // bus idle before the write burst (tRTW + CWL - CL - BL/2) and after it up to the next
    // read burst of the rank (tWTR_S + CL), in whole cycles
    turn_nck = TURN_SUM_W'(cfg.timing.rtw) + TURN_SUM_W'(cfg.timing.cwl) + TURN_SUM_W'(cfg.timing.wtr_s) +
               TURN_SUM_W'(NUM_SLOTS - 1) - TURN_SUM_W'(BURST_BEATS / 2);
    turn_nck = (turn_nck >= TURN_SUM_W'(NUM_SLOTS - 1)) ? turn_nck >> SLOT_W : '0;
    turn_cycles = (turn_nck > TURN_MAX) ? '1 : TURN_COST_W'(turn_nck);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_prev_q <= 1'b0;
      sch_qa_service <= '0;
    end else begin
      drain_prev_q <= drain_q;
      sch_qa_service.cas_valid <= issue.cas_valid;
      sch_qa_service.cas_src <= ent[issue.cas_entry].src;
      sch_qa_service.act_valid <= issue.act_valid;
      sch_qa_service.act_src <= ent[issue.act_entry].src;
      sch_qa_service.turn_valid <= turn_due && turn_found;
      sch_qa_service.turn_src <= turn_src;
      sch_qa_service.turn_cycles <= turn_cycles;
      sch_qa_service.rfm_valid <= 1'b0;
      sch_qa_service.rfm_src <= '0;
      sch_qa_service.rfm_cycles <= '0;
    end
  end

endmodule
