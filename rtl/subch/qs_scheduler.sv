module qs_scheduler
  import qs_pkg::*;
  import qs_sch_pkg::*;
#(
    parameter int unsigned READ_DEPTH  = RQ_DEPTH,
    parameter int unsigned WRITE_DEPTH = WQ_DEPTH
) (
    input logic    clk,
    input logic    rst_n,
    // the bundle goes to every unit whole, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // queue summaries
    input qs_cq_entry_t [ READ_DEPTH-1:0] cq_sch_rd_entry,
    input qs_cq_entry_t [WRITE_DEPTH-1:0] cq_sch_wr_entry,

    // bank state and readiness for the cycle after the coming one
    input logic [NUM_BANKS-1:0]            rh_sch_act_block,
    input logic [NUM_BANKS-1:0]            te_sch_act_rdy,
    input logic [NUM_BANKS-1:0]            te_sch_rd_rdy,
    input logic [NUM_BANKS-1:0]            te_sch_wr_rdy,
    input logic [NUM_BANKS-1:0]            te_sch_pre_rdy,
    input logic [NUM_BANKS-1:0]            te_cq_bank_open,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row,

    // stage one winners to the issue loop, and what it issued
    output qs_sch_cas_win_t [NUM_BANK_GROUPS-1:0]             sch_il_cas_win,
    output qs_sch_act_win_t [NUM_BANK_GROUPS-1:0]             sch_il_act_win,
    output qs_sch_pre_win_t [NUM_BANK_GROUPS-1:0]             sch_il_pre_win,
    output logic                                              sch_il_drain,
    output logic            [      NUM_RANKS-1:0][NUM_BA-1:0] sch_il_work,
    output logic            [      NUM_BANKS-1:0]             sch_il_row_held,
    input  qs_sch_issue_t                                     il_sch_issue,

    // hints and billing
    output logic        [NUM_BANKS-1:0] sch_rh_hi_work,
    output qs_service_t                 sch_qa_service
);

  localparam int unsigned WRITE_IDX_W = $clog2(WRITE_DEPTH);
  localparam int unsigned WRITE_CNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned LEAVES = (READ_DEPTH > WRITE_DEPTH) ? READ_DEPTH : WRITE_DEPTH;
  localparam int unsigned LEAF_W = $clog2(LEAVES);
  localparam int unsigned PRIO_KEY_W = PRIO_W + CQ_TIER_W;
  localparam int unsigned PRIO_LEVELS = 1 << PRIO_KEY_W;

  // a CAS tree serves one of two bank groups and a miss tree one of four, in turn
  localparam int unsigned CAS_PHASES = 2;
  localparam int unsigned CAS_PHASE_W = 1;
  localparam int unsigned CAS_TREES = NUM_BANK_GROUPS / CAS_PHASES;
  localparam int unsigned MISS_PHASES = 4;
  localparam int unsigned MISS_PHASE_W = 2;
  localparam int unsigned MISS_TREES = NUM_BANK_GROUPS / MISS_PHASES;
  localparam int unsigned SLICE = 16;
  localparam int unsigned SLICES = (LEAVES + SLICE - 1) / SLICE;

  localparam int unsigned HI_PHASES = 8;
  localparam int unsigned HI_PHASE_W = $clog2(HI_PHASES);
  localparam int unsigned HI_SLICE = (READ_DEPTH + WRITE_DEPTH + HI_PHASES - 1) / HI_PHASES;
  localparam int unsigned BATCH_W = 6;
  localparam int unsigned TURN_SUM_W = NCK_W + 2;
  localparam logic [TURN_SUM_W-1:0] TURN_MAX = TURN_SUM_W'({TURN_COST_W{1'b1}});

  // entry numbers on the ports keep the queues' own layout, writes from RQ_DEPTH on
  if (READ_DEPTH < 2 || READ_DEPTH > RQ_DEPTH || WRITE_DEPTH < 2 || WRITE_DEPTH > WQ_DEPTH)
  begin : g_bad_depth
    $error("READ_DEPTH and WRITE_DEPTH must lie from 2 to the queue depths of the package");
  end

  typedef struct packed {
    logic [COL_W-1:0] col;
    logic [SRC_W-1:0] src;
    logic [BA_W-1:0]  ba;
    logic             is_rd;
  } cas_pay_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [SRC_W-1:0] src;
    logic [BA_W-1:0]  ba;
  } miss_pay_t;

  typedef struct packed {
    logic [BANK_GROUP_W-1:0] group;
    logic                    opener;
    cas_pay_t                pay;
  } cross_cas_pay_t;

  // the registered CAS record, whose row is selected after the flops
  typedef struct packed {
    logic              valid;
    logic [PRIO_W-1:0] prio;
    logic [TIER_W-1:0] tier;
    logic [ENT_W-1:0]  entry;
    logic [BA_W-1:0]   ba;
    logic              is_rd;
    logic              any_batch;
    logic              opener;
    logic              ap;
    logic [COL_W-1:0]  col;
    logic [SRC_W-1:0]  src;
  } cas_rec_t;

  typedef struct packed {
    logic [BANK_GROUP_W-1:0] group;
    miss_pay_t               pay;
  } cross_miss_pay_t;

  qs_sch_issue_t issue;
  assign issue = il_sch_issue;

  logic drain_q;
  logic drain_d;
  logic hold_rd_q;
  logic hold_wr_q;
  logic [CAS_PHASE_W-1:0] cas_phase_q;
  logic [MISS_PHASE_W-1:0] miss_phase_q;
  logic [NUM_BANKS-1:0][HIT_W-1:0] hits_q;
  logic [NUM_BANKS-1:0] pre_want_q;
  logic [NUM_BANKS-1:0] bank_work_q;
  logic [NUM_BANKS-1:0] pre_urgent_q;
  logic [NUM_BANK_GROUPS-1:0][LEAF_W-1:0] last_cas_q;
  logic [NUM_BANK_GROUPS-1:0][LEAF_W-1:0] last_act_q;
  cas_rec_t [NUM_BANK_GROUPS-1:0] cas_win_q;
  qs_sch_act_win_t [NUM_BANK_GROUPS-1:0] miss_rec_q;
  qs_sch_act_win_t [NUM_BANK_GROUPS-1:0] act_win_q;
  qs_sch_pre_win_t [NUM_BANK_GROUPS-1:0] pre_win_q;

  // A CAS to a bank group holds its other banks by tCCD_L, which can end on either parity of
  // the two-cycle tree turn. In the cycle after such a CAS a bank whose soon bit was set before
  // it counts as ready, so the winner is in place when the rule ends. Stage two still requires
  // the legal bit.
  logic [NUM_BANKS-1:0] rd_rdy_q;
  logic [NUM_BANKS-1:0] wr_rdy_q;
  logic [NUM_BANKS-1:0] bank_rd_soon;
  logic [NUM_BANKS-1:0] bank_wr_soon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rdy_q <= '0;
      wr_rdy_q <= '0;
    end else begin
      rd_rdy_q <= te_sch_rd_rdy;
      wr_rdy_q <= te_sch_wr_rdy;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic group_cas;
      group_cas = issue.cas_valid && (issue.cas_bank[BANK_W-1:BA_W] == BANK_GROUP_W'(b >> BA_W));
      bank_rd_soon[b] = te_sch_rd_rdy[b] || (group_cas && rd_rdy_q[b]);
      bank_wr_soon[b] = te_sch_wr_rdy[b] || (group_cas && wr_rdy_q[b]);
    end
  end

  // Row-hit streaks. The counters follow the issue record, which is a cycle old, and stage one
  // registers a new winner before its last one has issued, so up to two CASes to a bank are not
  // yet counted. The cap compares are registered for the count plus zero, one and two CASes, and
  // each bank adds the CASes in flight in this cycle.
  localparam int unsigned AHEAD = 3;

  logic [NUM_BANKS-1:0][HIT_W-1:0] hits_d;
  logic [AHEAD-1:0][HIT_W-1:0] cap_less;
  logic [NUM_BANKS-1:0][AHEAD-1:0] cap_ahead_d;
  logic [NUM_BANKS-1:0][AHEAD-1:0] cap_ahead_q;

  always_comb begin
    for (int unsigned k = 0; k < AHEAD; k++) begin
      cap_less[k] = (cfg.sched.hit_cap > HIT_W'(k)) ? cfg.sched.hit_cap - HIT_W'(k) : '0;
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      hits_d[b] = hits_q[b];
      if (issue.act_valid && issue.act_bank == BANK_W'(b)) hits_d[b] = '0;
      else if (issue.cas_valid && issue.cas_bank == BANK_W'(b) && hits_q[b] != '1) hits_d[b] = hits_q[b] + 1'b1;
      for (int unsigned k = 0; k < AHEAD; k++) begin
        cap_ahead_d[b][k] = (cfg.sched.hit_cap != '0) && (hits_d[b] >= cap_less[k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits_q <= '0;
      cap_ahead_q <= '0;
    end else begin
      hits_q <= hits_d;
      cap_ahead_q <= cap_ahead_d;
    end
  end

  // A row keeps its PRE back until the first CAS to the bank after its ACT, so a miss to another
  // row cannot close it while the opener waits for its RD or WR (tRCD can end after tRAS). An
  // opener of the batch view cannot issue while the batch has turned to the other table, so its
  // hold is suspended then. A crossing opener can issue in either direction and keeps its hold.
  // The hold ends on the third tick of 64 cycles after the ACT.
  //
  // A second hold per bank ignores the direction and ends with a CAS of an entry that opened the
  // row, or when the row reaches its hit cap, not with any CAS. A soft close for an RFM keeps the
  // row under it, because the opener may then cross the batch, and a row hit of the batch table
  // must not take the row's last CAS before the opener. A bank whose ACTs the refresh unit blocks
  // also keeps its row under it against misses, because a miss could not open its row before the
  // RFM anyway.
  localparam int unsigned TICK_W = 6;
  localparam int unsigned HOLD_AGE_W = 2;

  logic [TICK_W-1:0] hold_tick_q;
  logic drain_prev_q;
  logic [NUM_BANKS-1:0] opener_wr_q;
  logic [NUM_BANKS-1:0] opener_cross_q;
  logic [NUM_BANKS-1:0][HOLD_AGE_W-1:0] hold_age_q;
  logic [NUM_BANKS-1:0] pre_hold_q;
  logic [NUM_BANKS-1:0] row_held_q;
  logic [NUM_BANKS-1:0] hold_over_q;
  logic [NUM_BANKS-1:0] opener_wait_q;
  logic [NUM_BANKS-1:0] opener_wait_d;
  logic cas_by_opener;
  logic [NUM_BANKS-1:0] opener_wr_d;
  logic [NUM_BANKS-1:0] opener_cross_d;
  logic [NUM_BANKS-1:0][HOLD_AGE_W-1:0] hold_age_d;

  // Miss records are dropped when the batch turns, so the ACT of cycle t was chosen in the
  // direction of cycle t - 1, which is the direction a cycle before the issue record.
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      opener_wr_d[b] = opener_wr_q[b];
      opener_cross_d[b] = opener_cross_q[b];
      hold_age_d[b] = hold_age_q[b];
      opener_wait_d[b] = opener_wait_q[b];
      if (issue.cas_valid && issue.cas_bank == BANK_W'(b) && cas_by_opener) opener_wait_d[b] = 1'b0;
      if (issue.act_valid && issue.act_bank == BANK_W'(b)) begin
        opener_wait_d[b] = 1'b1;
        opener_wr_d[b] = (issue.act_entry >= ENT_W'(RQ_DEPTH));
        opener_cross_d[b] = ((issue.act_entry >= ENT_W'(RQ_DEPTH)) != drain_prev_q);
        hold_age_d[b] = '0;
      end else if (hold_tick_q == '1 && hold_age_q[b] != '1) begin
        hold_age_d[b] = hold_age_q[b] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_tick_q <= '0;
      drain_prev_q <= 1'b0;
      opener_wr_q <= '0;
      opener_cross_q <= '0;
      hold_age_q <= '0;
      pre_hold_q <= '0;
      row_held_q <= '0;
      hold_over_q <= '0;
      opener_wait_q <= '0;
    end else begin
      hold_tick_q <= hold_tick_q + 1'b1;
      drain_prev_q <= drain_q;
      opener_wr_q <= opener_wr_d;
      opener_cross_q <= opener_cross_d;
      hold_age_q <= hold_age_d;
      opener_wait_q <= opener_wait_d;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        hold_over_q[b] <= (hits_d[b] != '0) || (hold_age_d[b] == '1);
        row_held_q[b] <= opener_wait_d[b] && (hold_age_d[b] != '1) && !cap_ahead_d[b][0];
        pre_hold_q[b] <= (hold_age_d[b] != '1) &&
                         (((hits_d[b] == '0) && (opener_cross_d[b] || (opener_wr_d[b] == drain_d))) ||
                          (opener_wait_d[b] && rh_sch_act_block[b]));
      end
    end
  end

  // banks that held a miss leaf when their group last passed its miss tree
  logic [NUM_BANKS-1:0] miss_seen_q;
  logic [NUM_BANKS-1:0] miss_seen_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_seen_q <= '0;
    end else begin
      miss_seen_q <= miss_seen_d;
    end
  end

  assign sch_il_row_held = row_held_q;

  // per-bank conditions, in two kinds where a CAS winner may already be in flight: for a new
  // winner and for the held one
  logic [NUM_BANKS-1:0] bank_blocked;
  logic [NUM_BANKS-1:0] cas_blocked;
  logic [NUM_BANKS-1:0] soft_hold;
  logic [NUM_BANKS-1:0] bank_rd_ok;
  logic [NUM_BANKS-1:0] bank_wr_ok;
  logic [NUM_BANKS-1:0] bank_held_rd_ok;
  logic [NUM_BANKS-1:0] bank_held_wr_ok;
  logic [NUM_BANKS-1:0] bank_cross_rd_ok;
  logic [NUM_BANKS-1:0] bank_cross_wr_ok;
  logic [NUM_BANKS-1:0] bank_held_cross_rd_ok;
  logic [NUM_BANKS-1:0] bank_held_cross_wr_ok;
  logic [NUM_BANKS-1:0] bank_act_ok;
  logic [NUM_BANKS-1:0] bank_pre_ok;
  logic [NUM_BANKS-1:0] bank_pre_urgent_ok;
  logic [NUM_BANKS-1:0] bank_miss_ok;
  logic [NUM_BANKS-1:0] bank_miss_urgent_ok;

  // The previous cycle's CAS is an input that arrives late, so every cap term is formed from
  // registers for both cases and the CAS to the bank selects between them last. A held record
  // that was kept in the previous cycle and whose bank took that CAS is the CAS itself.
  logic [NUM_BANK_GROUPS-1:0] held_kept_q;
  logic [NUM_BANK_GROUPS-1:0] held_kept_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_kept_q <= '0;
    end else begin
      held_kept_q <= held_kept_d;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic [BANK_GROUP_W-1:0] group;
      logic cas_here;
      logic cas_issued;
      logic miss_waits;
      logic end_none;
      logic end_one;
      logic cap_end;
      logic capped_held;
      logic end_held;
      logic capped_soon;
      logic urgent_end;
      logic rd_base;
      logic wr_base;
      logic pre_base;

      group = BANK_GROUP_W'(b >> BA_W);
      bank_blocked[b] = issue.changed[b] || issue.close[b];
      cas_here = cas_win_q[group].valid && (cas_win_q[group].ba == BA_W'(b));
      cas_issued = issue.cas_valid && (issue.cas_bank == BANK_W'(b));

      // Stage two passes every CAS of a soft bank, so a held row takes its CAS winners here only
      // while it is held, and none in the cycle after a CAS to the bank. The hold shows the
      // opener's CAS a cycle late, and one winner registered before it was seen can still follow.
      soft_hold[b] = issue.soft_close[b] && row_held_q[b];
      cas_blocked[b] = issue.changed[b] || (issue.close[b] && !(soft_hold[b] && !cas_issued));

      // A capped streak stops once a miss waits for the bank. The cap counts the previous
      // cycle's CAS, and for a new winner also the held one.
      miss_waits = pre_want_q[b] || miss_seen_q[b];
      end_none = miss_waits && (cap_ahead_q[b][0] || (cas_here && cap_ahead_q[b][1]));
      end_one = miss_waits && (cap_ahead_q[b][1] || (cas_here && !held_kept_q[group] && cap_ahead_q[b][2]));
      cap_end = cas_issued ? end_one : end_none;
      capped_held = cas_issued ? cap_ahead_q[b][1] : cap_ahead_q[b][0];
      end_held = miss_waits && capped_held;
      capped_soon = cap_ahead_q[b][1] || (cas_here && cap_ahead_q[b][2]);

      // A streak also stops for an escalated miss once the row has served a CAS or its hold
      // has run out, so an opener that keeps losing stage two cannot hold the escalated miss
      // back beyond the bound.
      urgent_end = pre_want_q[b] && pre_urgent_q[b] && hold_over_q[b];
      rd_base = te_cq_bank_open[b] && bank_rd_soon[b] && !cas_blocked[b];
      wr_base = te_cq_bank_open[b] && bank_wr_soon[b] && !cas_blocked[b];
      bank_cross_rd_ok[b] = rd_base && !cap_end;
      bank_cross_wr_ok[b] = wr_base && !cap_end;
      bank_held_cross_rd_ok[b] = rd_base && !end_held;
      bank_held_cross_wr_ok[b] = wr_base && !end_held;
      bank_rd_ok[b] = bank_cross_rd_ok[b] && !urgent_end;
      bank_wr_ok[b] = bank_cross_wr_ok[b] && !urgent_end;
      bank_held_rd_ok[b] = bank_held_cross_rd_ok[b] && !urgent_end;
      bank_held_wr_ok[b] = bank_held_cross_wr_ok[b] && !urgent_end;

      // An open row closes for a miss once its hold has ended and no hit of the group's CAS
      // winner waits on it. A row near its cap lets the miss leaf in before its PRE is ready,
      // because its streak only stops once a miss waits. That early term counts the previous
      // cycle's CAS whether or not it was to the bank, to keep the late input off the trees.
      pre_base = !bank_blocked[b] && te_cq_bank_open[b] && !pre_hold_q[b];
      bank_pre_ok[b] = pre_base && te_sch_pre_rdy[b] && (capped_held || !cas_here);
      bank_act_ok[b] = !bank_blocked[b] && !te_cq_bank_open[b] && te_sch_act_rdy[b] &&
                       !rh_sch_act_block[b];
      bank_miss_ok[b] = bank_act_ok[b] || (pre_base && (capped_soon || (te_sch_pre_rdy[b] && !cas_here)));

      // an escalated miss may close any row whose hold has ended
      bank_pre_urgent_ok[b] = bank_pre_ok[b] || (pre_base && te_sch_pre_rdy[b]);
      bank_miss_urgent_ok[b] = bank_miss_ok[b] || pre_base;
    end
  end

  // the entry whose CAS issued last cycle, which the summary still shows
  logic [ READ_DEPTH-1:0] rd_masked;
  logic [WRITE_DEPTH-1:0] wr_masked;

  // The entry number is decoded in two halves, so each leaf ANDs one bit of each instead of
  // comparing the whole number.
  localparam int unsigned MASK_LOW_W = 4;
  localparam int unsigned MASK_HIGH_N = 1 << (ENT_W - MASK_LOW_W);

  logic [(1<<MASK_LOW_W)-1:0] cas_entry_low;
  logic [MASK_HIGH_N-1:0] cas_entry_high;

  always_comb begin
    for (int unsigned l = 0; l < (1 << MASK_LOW_W); l++) begin
      cas_entry_low[l] = (issue.cas_entry[MASK_LOW_W-1:0] == MASK_LOW_W'(l));
    end
    for (int unsigned h = 0; h < MASK_HIGH_N; h++) begin
      cas_entry_high[h] = issue.cas_valid && (issue.cas_entry[ENT_W-1:MASK_LOW_W] == (ENT_W - MASK_LOW_W)'(h));
    end
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      rd_masked[i] = cas_entry_high[i>>MASK_LOW_W] && cas_entry_low[i%(1<<MASK_LOW_W)];
    end
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      wr_masked[j] = cas_entry_high[(RQ_DEPTH+j)>>MASK_LOW_W] && cas_entry_low[(RQ_DEPTH+j)%(1<<MASK_LOW_W)];
    end
  end

  // Entries that opened their row and have not issued a CAS since. Under a soft close such an
  // entry joins the crossing view, so a row opened in one batch serves its opener in the next
  // one before the RFM closes it. A flag is also cleared when its entry won the crossing pick for
  // a bank that no longer holds its row, because that entry would otherwise keep the pick.
  logic [(1<<MASK_LOW_W)-1:0] act_entry_low;
  logic [MASK_HIGH_N-1:0] act_entry_high;
  logic [(1<<MASK_LOW_W)-1:0] stale_entry_low;
  logic [MASK_HIGH_N-1:0] stale_entry_high;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] soft_index;
  logic cross_stale;
  logic cross_stale_q;
  logic [ENT_W-1:0] cross_stale_entry;
  logic [ENT_W-1:0] cross_stale_entry_q;
  logic [ READ_DEPTH-1:0] rd_opened_d;
  logic [WRITE_DEPTH-1:0] wr_opened_d;
  logic [ READ_DEPTH-1:0] rd_opened_q;
  logic [WRITE_DEPTH-1:0] wr_opened_q;
  logic [ READ_DEPTH-1:0] rd_cross_open_d;
  logic [WRITE_DEPTH-1:0] wr_cross_open_d;
  logic [ READ_DEPTH-1:0] rd_cross_open_q;
  logic [WRITE_DEPTH-1:0] wr_cross_open_q;

  // a soft close covers whole bank indexes of a rank
  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        logic [NUM_BG-1:0] at_group;
        for (int unsigned g = 0; g < NUM_BG; g++) at_group[g] = issue.soft_close[(r*NUM_BG+g)*NUM_BA+a];
        soft_index[r][a] = |at_group;
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < (1 << MASK_LOW_W); l++) begin
      act_entry_low[l] = (issue.act_entry[MASK_LOW_W-1:0] == MASK_LOW_W'(l));
      stale_entry_low[l] = (cross_stale_entry_q[MASK_LOW_W-1:0] == MASK_LOW_W'(l));
    end
    for (int unsigned h = 0; h < MASK_HIGH_N; h++) begin
      act_entry_high[h] = issue.act_valid && (issue.act_entry[ENT_W-1:MASK_LOW_W] == (ENT_W - MASK_LOW_W)'(h));
      stale_entry_high[h] = cross_stale_q &&
                            (cross_stale_entry_q[ENT_W-1:MASK_LOW_W] == (ENT_W - MASK_LOW_W)'(h));
    end
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      logic set;
      logic stale;
      set = act_entry_high[i>>MASK_LOW_W] && act_entry_low[i%(1<<MASK_LOW_W)];
      stale = stale_entry_high[i>>MASK_LOW_W] && stale_entry_low[i%(1<<MASK_LOW_W)];
      rd_opened_d[i] = cq_sch_rd_entry[i].valid && (set || (rd_opened_q[i] && !rd_masked[i] && !stale));
      rd_cross_open_d[i] = rd_opened_d[i] && soft_index[cq_sch_rd_entry[i].addr.rank][cq_sch_rd_entry[i].addr.ba];
    end
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      logic set;
      logic stale;
      set = act_entry_high[(RQ_DEPTH+j)>>MASK_LOW_W] && act_entry_low[(RQ_DEPTH+j)%(1<<MASK_LOW_W)];
      stale = stale_entry_high[(RQ_DEPTH+j)>>MASK_LOW_W] && stale_entry_low[(RQ_DEPTH+j)%(1<<MASK_LOW_W)];
      wr_opened_d[j] = cq_sch_wr_entry[j].valid && (set || (wr_opened_q[j] && !wr_masked[j] && !stale));
      wr_cross_open_d[j] = wr_opened_d[j] && soft_index[cq_sch_wr_entry[j].addr.rank][cq_sch_wr_entry[j].addr.ba];
    end
  end

  // the CAS in the issue record is an opener's
  assign cas_by_opener = |(rd_masked & rd_opened_q) || |(wr_masked & wr_opened_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_opened_q <= '0;
      wr_opened_q <= '0;
      rd_cross_open_q <= '0;
      wr_cross_open_q <= '0;
      cross_stale_q <= 1'b0;
      cross_stale_entry_q <= '0;
    end else begin
      rd_opened_q <= rd_opened_d;
      wr_opened_q <= wr_opened_d;
      rd_cross_open_q <= rd_cross_open_d;
      wr_cross_open_q <= wr_cross_open_d;
      cross_stale_q <= cross_stale;
      cross_stale_entry_q <= cross_stale_entry;
    end
  end

  // leaves: the batch view holds the entries of the current direction, the crossing view the
  // entries that may issue against it (rmw reads and writes a read waits on in a read batch,
  // reads a write waits on in a drain)
  logic [LEAVES-1:0] batch_cas;
  logic [LEAVES-1:0] batch_miss;
  logic [LEAVES-1:0] batch_is_rd;
  logic [LEAVES-1:0] batch_urgent;
  logic [LEAVES-1:0][(1<<PRIO_W)-1:0] batch_level_high;
  logic [LEAVES-1:0][(1<<CQ_TIER_W)-1:0] batch_level_low;
  logic [LEAVES-1:0][PRIO_LEVELS-2:0] batch_over;
  logic [LEAVES-1:0][BANK_GROUP_W-1:0] batch_group;
  logic [LEAVES-1:0][BA_W-1:0] batch_ba;
  logic [LEAVES-1:0][$bits(cas_pay_t)-1:0] batch_cas_pay;
  logic [LEAVES-1:0][$bits(miss_pay_t)-1:0] batch_miss_pay;
  logic [LEAVES-1:0] cross_cas;
  logic [LEAVES-1:0] cross_miss;
  logic [LEAVES-1:0][1:0] cross_level_high;
  logic [LEAVES-1:0][0:0] cross_level_low;
  logic [LEAVES-1:0][0:0] cross_over;
  logic [LEAVES-1:0] cross_high;
  logic [LEAVES-1:0][$bits(cross_cas_pay_t)-1:0] cross_cas_pay;
  logic [LEAVES-1:0][$bits(cross_miss_pay_t)-1:0] cross_miss_pay;

  // The direction flop selects the read or the write table for every field of every leaf. Each
  // leaf takes its own copies for the batch and the crossing view, because one flop with that
  // fanout is mapped to a buffer chain that took a third of the cycle.
  logic [LEAVES-1:0] batch_drain_q;
  logic [LEAVES-1:0] cross_drain_q;

  for (genvar i = 0; i < LEAVES; i++) begin : g_drain_copy
    qs_sch_drain_copy u_batch_drain (
        .clk    (clk),
        .rst_n  (rst_n),
        .state_d(drain_d),
        .state_q(batch_drain_q[i])
    );

    qs_sch_drain_copy u_cross_drain (
        .clk    (clk),
        .rst_n  (rst_n),
        .state_d(drain_d),
        .state_q(cross_drain_q[i])
    );
  end

  always_comb begin
    for (int unsigned i = 0; i < LEAVES; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      qs_cq_entry_t rd;
      qs_cq_entry_t wr;
      qs_cq_entry_t batch;
      qs_cq_entry_t crossing;
      /* verilator lint_on UNUSEDSIGNAL */
      logic rd_here;
      logic wr_here;
      logic batch_base;
      logic cross_base;
      logic cross_dep;
      logic cross_open;
      logic cross_is_rd;
      cas_pay_t cas_pay;
      miss_pay_t miss_pay;
      cross_cas_pay_t cross_cas_rec;
      cross_miss_pay_t cross_miss_rec;

      rd = '0;
      rd_here = 1'b0;
      if (i < READ_DEPTH) begin
        rd = cq_sch_rd_entry[i];
        rd_here = rd_masked[i];
      end
      wr = '0;
      wr_here = 1'b0;
      if (i < WRITE_DEPTH) begin
        wr = cq_sch_wr_entry[i];
        wr_here = wr_masked[i];
      end

      // batch view
      batch = batch_drain_q[i] ? wr : rd;
      batch_is_rd[i] = !batch_drain_q[i] || wr.need_rd;
      batch_base = batch.valid && batch.cas_ok && !(batch_drain_q[i] ? wr_here : rd_here);
      batch_cas[i] = batch_base && batch.row_hit && !(batch_is_rd[i] ? hold_rd_q : hold_wr_q);
      batch_miss[i] = batch_base && !batch.row_hit;
      batch_urgent[i] = batch.urgent;
      batch_level_high[i] = (1 << PRIO_W)'(1'b1) << {batch.urgent, batch.high};
      batch_level_low[i] = (1 << CQ_TIER_W)'(1'b1) << batch.tier;
      for (int unsigned l = 0; l + 1 < PRIO_LEVELS; l++) begin
        batch_over[i][l] = ({batch.urgent, batch.high, batch.tier} > PRIO_KEY_W'(l));
      end
      batch_group[i] = {batch.addr.rank, batch.addr.bg};
      batch_ba[i] = batch.addr.ba;
      cas_pay = '{col: batch.addr.col, src: batch.src, ba: batch.addr.ba, is_rd: batch_is_rd[i]};
      batch_cas_pay[i] = cas_pay;
      miss_pay = '{row: batch.addr.row, src: batch.src, ba: batch.addr.ba};
      batch_miss_pay[i] = miss_pay;

      // crossing view
      crossing = cross_drain_q[i] ? rd : wr;
      cross_is_rd = cross_drain_q[i] || wr.need_rd;
      cross_dep = cross_drain_q[i] ? rd.rd_dep : (wr.need_rd || wr.wr_dep);
      cross_open = 1'b0;
      if (i < READ_DEPTH && cross_drain_q[i]) cross_open = rd_cross_open_q[i];
      if (i < WRITE_DEPTH && !cross_drain_q[i]) cross_open = wr_cross_open_q[i];
      cross_base = crossing.valid && crossing.cas_ok && !(cross_drain_q[i] ? rd_here : wr_here);
      cross_cas[i] = cross_base && crossing.row_hit && (cross_dep || cross_open) &&
                     !(!cross_drain_q[i] && wr.need_rd && hold_rd_q);
      cross_miss[i] = cross_base && cross_dep && !crossing.row_hit;
      cross_level_high[i] = crossing.urgent ? 2'b10 : 2'b01;
      cross_level_low[i] = 1'b1;
      cross_over[i] = crossing.urgent;
      cross_high[i] = crossing.high;
      cross_cas_rec = '{
          group: {crossing.addr.rank, crossing.addr.bg},
          opener: !cross_dep,
          pay: '{col: crossing.addr.col, src: crossing.src, ba: crossing.addr.ba, is_rd: cross_is_rd}
      };
      cross_cas_pay[i] = cross_cas_rec;
      cross_miss_rec = '{
          group: {crossing.addr.rank, crossing.addr.bg},
          pay: '{row: crossing.addr.row, src: crossing.src, ba: crossing.addr.ba}
      };
      cross_miss_pay[i] = cross_miss_rec;
    end
  end

  // Every tree takes its own copies of the phase, one per slice of leaves, and every bank group
  // its own copy for its record, so no phase flop drives the whole table. The copies load the
  // next phase, which is known a cycle ahead.
  logic [CAS_PHASE_W-1:0] cas_phase_d;
  logic [MISS_PHASE_W-1:0] miss_phase_d;
  logic [NUM_BANK_GROUPS-1:0] cas_served_q;
  logic [NUM_BANK_GROUPS-1:0] miss_served_q;

  assign cas_phase_d = cas_phase_q + 1'b1;
  assign miss_phase_d = miss_phase_q + 1'b1;

  for (genvar g = 0; g < NUM_BANK_GROUPS; g++) begin : g_served_copy
    qs_sch_drain_copy #(
        .RESET_VALUE(g % CAS_PHASES == 0)
    ) u_cas_served (
        .clk    (clk),
        .rst_n  (rst_n),
        .state_d(cas_phase_d == CAS_PHASE_W'(unsigned'(g))),
        .state_q(cas_served_q[g])
    );

    qs_sch_drain_copy #(
        .RESET_VALUE(g % MISS_PHASES == 0)
    ) u_miss_served (
        .clk    (clk),
        .rst_n  (rst_n),
        .state_d(miss_phase_d == MISS_PHASE_W'(unsigned'(g))),
        .state_q(miss_served_q[g])
    );
  end

  // last served index per bank group, as an index of its own table
  function automatic logic [LEAF_W-1:0] table_index(logic [ENT_W-1:0] entry);
    return (entry >= ENT_W'(RQ_DEPTH)) ? LEAF_W'(entry - ENT_W'(RQ_DEPTH)) : LEAF_W'(entry);
  endfunction

  logic [NUM_BANK_GROUPS-1:0][LEAF_W-1:0] last_cas_d;
  logic [NUM_BANK_GROUPS-1:0][LEAF_W-1:0] last_act_d;

  always_comb begin
    last_cas_d = last_cas_q;
    last_act_d = last_act_q;
    if (issue.cas_valid) last_cas_d[issue.cas_bank[BANK_W-1:BA_W]] = table_index(issue.cas_entry);
    if (issue.act_valid) last_act_d[issue.act_bank[BANK_W-1:BA_W]] = table_index(issue.act_entry);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cas_q <= '0;
    end else if (issue.cas_valid) begin
      last_cas_q <= last_cas_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_act_q <= '0;
    end else if (issue.act_valid) begin
      last_act_q <= last_act_d;
    end
  end

  // batch trees
  logic [CAS_TREES-1:0] cas_found;
  logic [CAS_TREES-1:0] cas_multi;
  logic [CAS_TREES-1:0][PRIO_KEY_W-1:0] cas_prio;
  logic [CAS_TREES-1:0][LEAF_W-1:0] cas_idx;
  logic [CAS_TREES-1:0][$bits(cas_pay_t)-1:0] cas_pay_bits;

  for (genvar k = 0; k < CAS_TREES; k++) begin : g_cas_tree
    logic [SLICES-1:0][CAS_PHASE_W-1:0] phase;
    logic [CAS_PHASES-1:0][NUM_BA-1:0] wr_ok;
    logic [CAS_PHASES-1:0][NUM_BA-1:0] rd_ok;
    logic [LEAF_W-1:0] last_next;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NUM_BA-1:0] bank_any;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar s = 0; s < SLICES; s++) begin : g_phase_copy
      qs_sch_drain_copy #(
          .WIDTH(CAS_PHASE_W)
      ) u_phase (
          .clk    (clk),
          .rst_n  (rst_n),
          .state_d(cas_phase_d),
          .state_q(phase[s])
      );
    end

    for (genvar p = 0; p < CAS_PHASES; p++) begin : g_group
      assign wr_ok[p] = bank_wr_ok[(k*CAS_PHASES+p)*NUM_BA+:NUM_BA];
      assign rd_ok[p] = bank_rd_ok[(k*CAS_PHASES+p)*NUM_BA+:NUM_BA];
    end

    assign last_next = last_cas_d[{BANK_GROUP_W'(k) << CAS_PHASE_W} | BANK_GROUP_W'(cas_phase_d)];

    qs_sch_group_pick #(
        .N         (LEAVES),
        .PAY_W     ($bits(cas_pay_t)),
        .IDX_W     (LEAF_W),
        .PHASE_W   (CAS_PHASE_W),
        .SLICE     (SLICE),
        .GROUP_BASE(k),
        .BANK_ANY  (1'b0),
        .MULTI     (1'b1)
    ) u_pick (
        .clk        (clk),
        .rst_n      (rst_n),
        .leaf_valid (batch_cas),
        .leaf_group (batch_group),
        .leaf_ba    (batch_ba),
        .leaf_alt   (batch_is_rd),
        .leaf_level_high(batch_level_high),
        .leaf_level_low (batch_level_low),
        .leaf_over  (batch_over),
        .leaf_pay   (batch_cas_pay),
        .phase      (phase),
        .bank_ok    (wr_ok),
        .bank_alt_ok(rd_ok),
        .last_next  (last_next),
        .found      (cas_found[k]),
        .multi      (cas_multi[k]),
        .bank_any   (bank_any),
        .best_prio  (cas_prio[k]),
        .idx        (cas_idx[k]),
        .best_pay   (cas_pay_bits[k])
    );
  end

  logic [MISS_TREES-1:0] miss_found;
  logic [MISS_TREES-1:0][PRIO_KEY_W-1:0] miss_prio;
  logic [MISS_TREES-1:0][LEAF_W-1:0] miss_idx;
  logic [MISS_TREES-1:0][$bits(miss_pay_t)-1:0] miss_pay_bits;
  logic [MISS_TREES-1:0][NUM_BA-1:0] miss_bank_any;

  for (genvar k = 0; k < MISS_TREES; k++) begin : g_miss_tree
    logic [SLICES-1:0][MISS_PHASE_W-1:0] phase;
    logic [MISS_PHASES-1:0][NUM_BA-1:0] miss_ok;
    logic [MISS_PHASES-1:0][NUM_BA-1:0] urgent_ok;
    logic [LEAF_W-1:0] last_next;
    /* verilator lint_off UNUSEDSIGNAL */
    logic multi;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar s = 0; s < SLICES; s++) begin : g_phase_copy
      qs_sch_drain_copy #(
          .WIDTH(MISS_PHASE_W)
      ) u_phase (
          .clk    (clk),
          .rst_n  (rst_n),
          .state_d(miss_phase_d),
          .state_q(phase[s])
      );
    end

    for (genvar p = 0; p < MISS_PHASES; p++) begin : g_group
      assign miss_ok[p] = bank_miss_ok[(k*MISS_PHASES+p)*NUM_BA+:NUM_BA];
      assign urgent_ok[p] = bank_miss_urgent_ok[(k*MISS_PHASES+p)*NUM_BA+:NUM_BA];
    end

    assign last_next = last_act_d[{BANK_GROUP_W'(k) << MISS_PHASE_W} | BANK_GROUP_W'(miss_phase_d)];

    qs_sch_group_pick #(
        .N         (LEAVES),
        .PAY_W     ($bits(miss_pay_t)),
        .IDX_W     (LEAF_W),
        .PHASE_W   (MISS_PHASE_W),
        .SLICE     (SLICE),
        .GROUP_BASE(k),
        .BANK_ANY  (1'b1),
        .MULTI     (1'b0)
    ) u_pick (
        .clk        (clk),
        .rst_n      (rst_n),
        .leaf_valid (batch_miss),
        .leaf_group (batch_group),
        .leaf_ba    (batch_ba),
        .leaf_alt   (batch_urgent),
        .leaf_level_high(batch_level_high),
        .leaf_level_low (batch_level_low),
        .leaf_over  (batch_over),
        .leaf_pay   (batch_miss_pay),
        .phase      (phase),
        .bank_ok    (miss_ok),
        .bank_alt_ok(urgent_ok),
        .last_next  (last_next),
        .found      (miss_found[k]),
        .multi      (multi),
        .bank_any   (miss_bank_any[k]),
        .best_prio  (miss_prio[k]),
        .idx        (miss_idx[k]),
        .best_pay   (miss_pay_bits[k])
    );
  end

  // crossing picks, one CAS and one miss a cycle over all bank groups. Their bank is checked
  // after the pick, so a crossing command that is not ready holds the pick until it is.
  logic cross_cas_found;
  logic cross_miss_found;
  logic [PRIO_W-1:0] cross_cas_prio;
  logic [PRIO_W-1:0] cross_miss_prio;
  logic [LEAF_W-1:0] cross_cas_idx;
  logic [LEAF_W-1:0] cross_miss_idx;
  logic [$bits(cross_cas_pay_t)-1:0] cross_cas_bits;
  logic [$bits(cross_miss_pay_t)-1:0] cross_miss_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cross_cas_multi;
  logic cross_miss_multi;
  /* verilator lint_on UNUSEDSIGNAL */


  qs_sch_prio_pick #(
      .N     (LEAVES),
      .LEVELS(2),
      .PAY_W ($bits(cross_cas_pay_t)),
      .IDX_W (LEAF_W),
      .MULTI (1'b0)
  ) u_cross_cas_pick (
      .valid       (cross_cas),
      .level_high  (cross_level_high),
      .level_low   (cross_level_low),
      .over        (cross_over),
      .low         (cross_high),
      .payload     (cross_cas_pay),
      .found       (cross_cas_found),
      .multi       (cross_cas_multi),
      .best_level  (cross_cas_prio[1]),
      .best_low    (cross_cas_prio[0]),
      .idx         (cross_cas_idx),
      .best_payload(cross_cas_bits)
  );


  qs_sch_prio_pick #(
      .N     (LEAVES),
      .LEVELS(2),
      .PAY_W ($bits(cross_miss_pay_t)),
      .IDX_W (LEAF_W),
      .MULTI (1'b0)
  ) u_cross_miss_pick (
      .valid       (cross_miss),
      .level_high  (cross_level_high),
      .level_low   (cross_level_low),
      .over        (cross_over),
      .low         (cross_high),
      .payload     (cross_miss_pay),
      .found       (cross_miss_found),
      .multi       (cross_miss_multi),
      .best_level  (cross_miss_prio[1]),
      .best_low    (cross_miss_prio[0]),
      .idx         (cross_miss_idx),
      .best_payload(cross_miss_bits)
  );

  // winner records of the bank groups
  function automatic logic [ENT_W-1:0] batch_entry(logic [LEAF_W-1:0] leaf, logic writes);
    return writes ? ENT_W'(leaf) + ENT_W'(RQ_DEPTH) : ENT_W'(leaf);
  endfunction

  cas_rec_t [NUM_BANK_GROUPS-1:0] cas_win_d;
  qs_sch_act_win_t [NUM_BANK_GROUPS-1:0] miss_rec_d;
  qs_sch_act_win_t [NUM_BANK_GROUPS-1:0] act_win_d;
  qs_sch_pre_win_t [NUM_BANK_GROUPS-1:0] pre_win_d;
  logic [NUM_BANKS-1:0] pre_want_d;
  logic [NUM_BANKS-1:0] pre_urgent_d;

  // no CAS winner is registered in the cycle the batch turns, because stage two will see
  // the new direction
  logic batch_turn;
  assign batch_turn = (drain_d != drain_q);

  // lowest candidate bank of a group, over a balanced tree
  function automatic logic [BA_W:0] lowest_bank(logic [NUM_BA-1:0] candidate);
    qs_sch_or_tree_t node_any;
    logic [BA_W:0][NUM_BA-1:0][BA_W-1:0] node_ba;
    node_any = or_tree(OR_TREE_W'(candidate), BA_W);
    node_ba = '0;
    for (int unsigned j = 1; j <= BA_W; j++) begin
      for (int unsigned n = 0; n < (NUM_BA >> j); n++) begin
        node_ba[j][n] = node_any[j-1][2*n] ? node_ba[j-1][2*n] : node_ba[j-1][2*n+1];
        node_ba[j][n][j-1] = !node_any[j-1][2*n];
      end
    end
    return {node_any[BA_W][0], node_ba[BA_W][0]};
  endfunction

  // ACT and PRE readiness of a miss record from the conditions of its group's banks
  function automatic logic [1:0] miss_go(logic valid, logic urgent, logic [BA_W-1:0] ba,
                                         logic [NUM_BA-1:0] act, logic [NUM_BA-1:0] pre,
                                         logic [NUM_BA-1:0] pre_urgent);
    return {valid && act[ba], valid && (urgent ? pre_urgent[ba] : pre[ba])};
  endfunction

  always_comb begin
    cross_cas_pay_t cross_cas_rec;
    cross_miss_pay_t cross_miss_rec;
    cas_rec_t cross_cas_win;
    qs_sch_act_win_t cross_miss_win;

    cross_cas_rec = cross_cas_pay_t'(cross_cas_bits);
    cross_miss_rec = cross_miss_pay_t'(cross_miss_bits);

    cross_cas_win = '0;
    cross_cas_win.valid = cross_cas_found;
    cross_cas_win.prio = cross_cas_prio;
    cross_cas_win.entry = batch_entry(cross_cas_idx, !drain_q);
    cross_cas_win.ba = cross_cas_rec.pay.ba;
    cross_cas_win.is_rd = cross_cas_rec.pay.is_rd;
    cross_cas_win.any_batch = 1'b1;
    cross_cas_win.opener = cross_cas_rec.opener;
    cross_cas_win.ap = !cross_cas_rec.pay.is_rd && (cfg.sched.page_policy == PAGE_CLOSED);
    cross_cas_win.col = cross_cas_rec.pay.col;
    cross_cas_win.src = cross_cas_rec.pay.src;

    cross_miss_win = '0;
    cross_miss_win.valid = cross_miss_found;
    cross_miss_win.prio = cross_miss_prio;
    cross_miss_win.entry = batch_entry(cross_miss_idx, !drain_q);
    cross_miss_win.ba = cross_miss_rec.pay.ba;
    cross_miss_win.row = cross_miss_rec.pay.row;
    cross_miss_win.src = cross_miss_rec.pay.src;

    pre_want_d = '0;
    pre_urgent_d = '0;
    miss_seen_d = miss_seen_q;
    cross_stale = 1'b0;
    cross_stale_entry = cross_cas_win.entry;

    for (int unsigned g = 0; g < NUM_BANK_GROUPS; g++) begin
      cas_rec_t cas_held;
      cas_rec_t cas_tree;
      cas_rec_t cas_base;
      cas_rec_t cas_next;
      qs_sch_act_win_t miss_held;
      qs_sch_act_win_t miss_tree;
      qs_sch_act_win_t miss_base;
      qs_sch_act_win_t miss_next;
      logic [BANK_W-1:0] held_cas_bank;
      logic [BANK_W-1:0] held_miss_bank;
      logic [BANK_W-1:0] cross_bank;
      logic cross_ready;
      logic cross_take;
      logic held_ready;
      logic rmw_rd;
      logic ap;
      logic miss_urgent;
      logic miss_act;
      logic miss_pre;
      logic [1:0] tree_go;
      logic [1:0] held_go;
      logic [1:0] cross_go;
      logic [NUM_BA-1:0] bank_open;
      logic [NUM_BA-1:0] bank_act;
      logic [NUM_BA-1:0] bank_pre;
      logic [NUM_BA-1:0] bank_pre_urgent;
      logic [NUM_BA-1:0] forced_pre;
      logic [NUM_BA-1:0] forced_first;
      logic [NUM_BA-1:0] idle_pre;
      logic [BA_W:0] first_pick;
      logic [BA_W:0] forced_pick;
      logic [BA_W:0] idle_pick;
      int unsigned k;
      cas_pay_t pay;
      miss_pay_t mpay;

      // A held record is dropped once its entry issued, its bank changed or the batch turned.
      // Batch records come from the write table in a drain, crossing records from the other one.
      // Only a held record is checked against its bank here, because the trees and the crossing
      // pick look at the bank before they choose.
      cas_held = cas_win_q[g];
      held_cas_bank = {BANK_GROUP_W'(g), cas_held.ba};
      if (cas_held.any_batch) begin
        held_ready = cas_held.is_rd ? bank_held_cross_rd_ok[held_cas_bank] : bank_held_cross_wr_ok[held_cas_bank];
      end else begin
        held_ready = cas_held.is_rd ? bank_held_rd_ok[held_cas_bank] : bank_held_wr_ok[held_cas_bank];
      end
      if ((issue.cas_valid && issue.cas_entry == cas_held.entry) || !held_ready ||
          ((cas_held.entry >= ENT_W'(RQ_DEPTH)) != (drain_q != cas_held.any_batch)) ||
          (cas_held.is_rd ? hold_rd_q : hold_wr_q)) begin
        cas_held.valid = 1'b0;
      end

      // new record from the tree that serves the group
      k = g / CAS_PHASES;
      pay = cas_pay_t'(cas_pay_bits[k]);
      rmw_rd = drain_q && pay.is_rd;
      case (cfg.sched.page_policy)
        PAGE_CLOSED: ap = 1'b1;
        PAGE_ADAPTIVE: ap = !cas_multi[k];
        PAGE_OPEN: ap = 1'b0;
        default: ap = 1'b0;
      endcase
      cas_tree = '0;
      cas_tree.valid = cas_found[k];
      cas_tree.prio = cas_prio[k][PRIO_KEY_W-1-:PRIO_W];
      cas_tree.tier = TIER_W'(cas_prio[k][CQ_TIER_W-1:0]);
      cas_tree.entry = batch_entry(cas_idx[k], drain_q);
      cas_tree.ba = pay.ba;
      cas_tree.is_rd = pay.is_rd;
      cas_tree.ap = ap && !rmw_rd;
      cas_tree.col = pay.col;
      cas_tree.src = pay.src;
      cas_base = cas_served_q[g] ? cas_tree : cas_held;

      // A ready crossing command takes its group unless it would pass an escalated one. Its
      // bank is looked up within each group, so no lookup spans the 64 banks. An opener crosses
      // only while its bank is soft and still held, and one whose soft bank has let the row go
      // gives up its flag.
      cross_bank = {BANK_GROUP_W'(g), cross_cas_rec.pay.ba};
      cross_ready = cross_cas_rec.pay.is_rd ? bank_cross_rd_ok[cross_bank] : bank_cross_wr_ok[cross_bank];
      if (cross_cas_rec.opener) begin
        cross_ready = cross_ready && soft_hold[cross_bank];
        if (cross_cas_win.valid && cross_cas_rec.group == BANK_GROUP_W'(g) && issue.soft_close[cross_bank] &&
            !soft_hold[cross_bank]) begin
          cross_stale = 1'b1;
        end
      end
      cross_take = cross_cas_win.valid && cross_ready && cross_cas_rec.group == BANK_GROUP_W'(g) &&
                   (!cas_base.valid || !cas_base.prio[PRIO_W-1] || cross_cas_win.prio[PRIO_W-1]);
      cas_next = cross_take ? cross_cas_win : cas_base;
      held_kept_d[g] = !cas_served_q[g] && !cross_take;

      cas_win_d[g] = cas_next;
      cas_win_d[g].valid = cas_next.valid && !batch_turn;

      // miss record, held until its ACT issues or its bank changes
      miss_held = miss_rec_q[g];
      held_miss_bank = {BANK_GROUP_W'(g), miss_held.ba};
      if ((issue.act_valid && issue.act_entry == miss_held.entry) || bank_blocked[held_miss_bank]) begin
        miss_held.valid = 1'b0;
      end

      k = g / MISS_PHASES;
      mpay = miss_pay_t'(miss_pay_bits[k]);
      miss_tree = '0;
      miss_tree.valid = miss_found[k];
      miss_tree.prio = miss_prio[k][PRIO_KEY_W-1-:PRIO_W];
      miss_tree.tier = TIER_W'(miss_prio[k][CQ_TIER_W-1:0]);
      miss_tree.entry = batch_entry(miss_idx[k], drain_q);
      miss_tree.ba = mpay.ba;
      miss_tree.row = mpay.row;
      miss_tree.src = mpay.src;
      if (miss_served_q[g]) miss_seen_d[g*NUM_BA+:NUM_BA] = miss_bank_any[k];
      miss_base = miss_served_q[g] ? miss_tree : miss_held;

      cross_bank = {BANK_GROUP_W'(g), cross_miss_rec.pay.ba};
      cross_ready = bank_act_ok[cross_bank] || bank_pre_urgent_ok[cross_bank];
      cross_take = cross_miss_win.valid && cross_ready && cross_miss_rec.group == BANK_GROUP_W'(g) &&
                   (!miss_base.valid || !miss_base.prio[PRIO_W-1] || cross_miss_win.prio[PRIO_W-1]);
      miss_next = cross_take ? cross_miss_win : miss_base;

      // A record chosen for one direction does not outlive a turn of the batch. The PRE of the
      // turn cycle may still go, because it serves either direction.
      miss_rec_d[g] = miss_next;
      miss_rec_d[g].valid = miss_next.valid && !batch_turn;

      // The bank conditions of the group are formed for its four banks ahead of the record,
      // whose bank arrives late from the trees, and the record's bank selects among them last.
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        logic [BANK_W-1:0] b;
        b = {BANK_GROUP_W'(g), BA_W'(a)};
        bank_open[a] = te_cq_bank_open[b];
        bank_act[a] = !te_cq_bank_open[b] && bank_act_ok[b];
        bank_pre[a] = te_cq_bank_open[b] && bank_pre_ok[b];
        bank_pre_urgent[a] = te_cq_bank_open[b] && bank_pre_urgent_ok[b];
        forced_pre[a] = issue.close[b] && te_cq_bank_open[b] && te_sch_pre_rdy[b] && !issue.changed[b] &&
                        !soft_hold[b] && (!issue.close_rank[b] || issue.soft_close[b]);
        forced_first[a] = forced_pre[a] && issue.close_first[b];
        idle_pre[a] = cfg.hold && !bank_work_q[b] && te_cq_bank_open[b] && te_sch_pre_rdy[b] && !bank_blocked[b];
      end
      // every candidate looks up its own bank, so the tree's late bank meets one select and
      // the choice among the candidates comes last
      miss_urgent = miss_next.prio[PRIO_W-1];
      tree_go = miss_go(miss_tree.valid, miss_tree.prio[PRIO_W-1], miss_tree.ba, bank_act, bank_pre, bank_pre_urgent);
      held_go = miss_go(miss_held.valid, miss_held.prio[PRIO_W-1], miss_held.ba, bank_act, bank_pre, bank_pre_urgent);
      cross_go = miss_go(cross_miss_win.valid, cross_miss_win.prio[PRIO_W-1], cross_miss_win.ba, bank_act, bank_pre, bank_pre_urgent);
      {miss_act, miss_pre} = cross_take ? cross_go : (miss_served_q[g] ? tree_go : held_go);

      // the miss is an ACT on a closed bank and a PRE on an open one
      act_win_d[g] = miss_next;
      act_win_d[g].valid = miss_act && !batch_turn;

      // Banks a refresh needs closed go first, those of the chosen request ahead of the other
      // urgent targets, which the urgent bit marks for stage two. A soft bank that no longer
      // holds its row closes alone even when a PREab will close its rank, so that its row hits
      // leave the crossing pick to the opener that the PREab waits for. Under HOLD a row with
      // nothing queued for its bank closes next, ahead of the misses, so that quiescence does not
      // wait for a refresh.
      first_pick = lowest_bank(forced_first);
      forced_pick = first_pick[BA_W] ? first_pick : lowest_bank(forced_pre);
      idle_pick = lowest_bank(idle_pre);
      if (forced_pick[BA_W]) begin
        pre_win_d[g] = '{valid: 1'b1, forced: 1'b1, urgent: first_pick[BA_W], ba: forced_pick[BA_W-1:0]};
      end else if (idle_pick[BA_W]) begin
        pre_win_d[g] = '{valid: 1'b1, forced: 1'b0, urgent: 1'b1, ba: idle_pick[BA_W-1:0]};
      end else begin
        pre_win_d[g] = '{valid: miss_pre, forced: 1'b0, urgent: miss_pre && miss_urgent, ba: miss_pre ? miss_next.ba : '0};
      end

      for (int unsigned a = 0; a < NUM_BA; a++) begin
        pre_want_d[g*NUM_BA+a] = miss_next.valid && (miss_next.ba == BA_W'(a)) && bank_open[a];
        pre_urgent_d[g*NUM_BA+a] = miss_next.valid && (miss_next.ba == BA_W'(a)) && bank_open[a] && miss_urgent;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cas_win_q <= '0;
      miss_rec_q <= '0;
      act_win_q <= '0;
      pre_win_q <= '0;
      pre_want_q <= '0;
      pre_urgent_q <= '0;
      cas_phase_q <= '0;
      miss_phase_q <= '0;
    end else begin
      cas_win_q <= cas_win_d;
      miss_rec_q <= miss_rec_d;
      act_win_q <= act_win_d;
      pre_win_q <= pre_win_d;
      pre_want_q <= pre_want_d;
      pre_urgent_q <= pre_urgent_d;
      cas_phase_q <= cas_phase_d;
      miss_phase_q <= miss_phase_d;
    end
  end

  // The open rows are registered whole and the winner's row is selected after the flops,
  // because the bank of a new winner arrives from the trees too late for the row select. The
  // port sees the same row in every cycle as with the row registered in the record.
  logic [NUM_BANKS-1:0][ROW_W-1:0] open_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_row_q <= '0;
    end else begin
      open_row_q <= te_cq_open_row;
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NUM_BANK_GROUPS; g++) begin
      sch_il_cas_win[g] = '{
          valid: cas_win_q[g].valid,
          prio: cas_win_q[g].prio,
          tier: cas_win_q[g].tier,
          entry: cas_win_q[g].entry,
          ba: cas_win_q[g].ba,
          is_rd: cas_win_q[g].is_rd,
          any_batch: cas_win_q[g].any_batch,
          ap: cas_win_q[g].ap,
          row: open_row_q[{BANK_GROUP_W'(g), cas_win_q[g].ba}],
          col: cas_win_q[g].col,
          src: cas_win_q[g].src
      };
    end
  end
  assign sch_il_act_win = act_win_q;
  assign sch_il_pre_win = pre_win_q;

  // queue occupancy for batching and maintenance. Entries that wait on the other direction
  // count for neither, so a drain never waits on reads it cannot issue.
  logic [WRITE_CNT_W-1:0] wocc;
  logic rd_pending;
  logic hi_rd_pending;
  logic urgent_wr;
  logic dep_wr_ready;
  logic dep_rd_ready;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] work;
  logic [NUM_BANKS-1:0] bank_work;

  // per-entry terms, then balanced reductions over the entries
  localparam int unsigned COUNT_SIZE = 1 << $clog2(WRITE_DEPTH);

  logic [ READ_DEPTH-1:0] rd_pend;
  logic [ READ_DEPTH-1:0] rd_hi_pend;
  logic [ READ_DEPTH-1:0] rd_dep_ready;
  logic [WRITE_DEPTH-1:0] wr_pend;
  logic [WRITE_DEPTH-1:0] wr_urgent;
  logic [WRITE_DEPTH-1:0] wr_dep_ready;
  logic [ READ_DEPTH-1:0][BANK_W-1:0] rd_bank;
  logic [WRITE_DEPTH-1:0][BANK_W-1:0] wr_bank;
  logic [ READ_DEPTH-1:0] rd_valid;
  logic [WRITE_DEPTH-1:0] wr_valid;

  always_comb begin
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      qs_cq_entry_t rd;
      /* verilator lint_on UNUSEDSIGNAL */
      rd = cq_sch_rd_entry[i];
      rd_pend[i] = rd.valid && !rd.rd_blocked;
      rd_hi_pend[i] = rd_pend[i] && (rd.high || rd.urgent);
      rd_dep_ready[i] = rd.valid && (rd.rd_dep || rd_cross_open_q[i]) && rd.cas_ok && rd.row_hit;
      rd_valid[i] = rd.valid;
      rd_bank[i] = {rd.addr.rank, rd.addr.bg, rd.addr.ba};
    end
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      qs_cq_entry_t wr;
      /* verilator lint_on UNUSEDSIGNAL */
      wr = cq_sch_wr_entry[j];
      wr_pend[j] = wr.valid && !wr.rd_blocked;
      wr_urgent[j] = wr_pend[j] && wr.urgent;
      wr_dep_ready[j] = wr.valid && !wr.need_rd && (wr.wr_dep || wr_cross_open_q[j]) && wr.cas_ok && wr.row_hit;
      wr_valid[j] = wr.valid;
      wr_bank[j] = {wr.addr.rank, wr.addr.bg, wr.addr.ba};
    end
  end

  // The bank number of every entry is decoded in two halves, so each bank ANDs one bit of
  // each instead of comparing six bits per entry.
  localparam int unsigned WORK_LOW_W = BANK_W / 2;
  localparam int unsigned WORK_HIGH_W = BANK_W - WORK_LOW_W;

  logic [READ_DEPTH+WRITE_DEPTH-1:0][(1<<WORK_HIGH_W)-1:0] work_high;
  logic [READ_DEPTH+WRITE_DEPTH-1:0][(1<<WORK_LOW_W)-1:0] work_low;

  always_comb begin
    for (int unsigned i = 0; i < READ_DEPTH + WRITE_DEPTH; i++) begin
      logic valid;
      logic [BANK_W-1:0] bank;
      valid = (i < READ_DEPTH) ? rd_valid[i] : wr_valid[i-READ_DEPTH];
      bank = (i < READ_DEPTH) ? rd_bank[i] : wr_bank[i-READ_DEPTH];
      work_high[i] = valid ? ((1 << WORK_HIGH_W)'(1'b1) << bank[BANK_W-1:WORK_LOW_W]) : '0;
      work_low[i] = (1 << WORK_LOW_W)'(1'b1) << bank[WORK_LOW_W-1:0];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_work
    logic [READ_DEPTH+WRITE_DEPTH-1:0] here;

    always_comb begin
      for (int unsigned i = 0; i < READ_DEPTH + WRITE_DEPTH; i++) begin
        here[i] = work_high[i][b>>WORK_LOW_W] && work_low[i][b%(1<<WORK_LOW_W)];
      end
    end

    assign bank_work[b] = |here;
  end

  always_comb begin
    rd_pending = |rd_pend;
    hi_rd_pending = |rd_hi_pend;
    dep_rd_ready = |rd_dep_ready;
    urgent_wr = |wr_urgent;
    dep_wr_ready = |wr_dep_ready;
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        logic [NUM_BG-1:0] at_group;
        for (int unsigned g = 0; g < NUM_BG; g++) at_group[g] = bank_work[(r*NUM_BG+g)*NUM_BA+a];
        work[r][a] = |at_group;
      end
    end
  end

  // write occupancy by an adder tree, leaves at the top half of the array
  logic [2*COUNT_SIZE-1:0][WRITE_CNT_W-1:0] count_node;

  always_comb begin
    count_node = '0;
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      count_node[COUNT_SIZE+j] = WRITE_CNT_W'(wr_pend[j]);
    end
    for (int unsigned n = COUNT_SIZE - 1; n > 0; n--) begin
      count_node[n] = count_node[2*n] + count_node[2*n+1];
    end
    wocc = count_node[1];
  end

  // write batching
  logic [WRITE_CNT_W-1:0] wocc_q;
  logic rd_pending_q;
  logic hi_rd_pending_q;
  logic urgent_wr_q;
  logic cut_hold_q;
  logic [BATCH_W-1:0] batch_q;
  logic wr_prev_q;
  logic cut_hold_d;
  logic wq_full;
  logic wr_done;
  logic cut_held;
  logic [WRITE_CNT_W-1:0] wocc_now;

  always_comb begin
    // the summary lags the last two cycles of issue
    wr_done = issue.cas_valid && !issue.cas_rd;
    wocc_now = wocc_q - WRITE_CNT_W'(wr_done) - WRITE_CNT_W'(wr_prev_q);
    if (wocc_now > wocc_q) wocc_now = '0;
    wq_full = (wocc_now >= WRITE_CNT_W'(WRITE_DEPTH));
    cut_held = cut_hold_q && hi_rd_pending_q;
    drain_d = drain_q;
    cut_hold_d = cut_held;
    if (!drain_q) begin
      if (wq_full || (wocc_now != '0 && !rd_pending_q) ||
          (!cut_held && (wocc_now >= cfg.sched.wq_high || urgent_wr_q))) begin
        drain_d = 1'b1;
      end
    end else if (wocc_now == '0) begin
      drain_d = 1'b0;
    end else if (rd_pending_q && !wq_full) begin
      if (hi_rd_pending_q && batch_q >= cfg.sched.min_batch) begin
        drain_d = 1'b0;
        cut_hold_d = 1'b1;
      end else if (wocc_now <= cfg.sched.wq_low && !urgent_wr_q) begin
        drain_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wocc_q <= '0;
      rd_pending_q <= 1'b0;
      hi_rd_pending_q <= 1'b0;
      urgent_wr_q <= 1'b0;
      drain_q <= 1'b0;
      cut_hold_q <= 1'b0;
      batch_q <= '0;
      wr_prev_q <= 1'b0;
      sch_il_work <= '0;
      bank_work_q <= '0;
      hold_rd_q <= 1'b0;
      hold_wr_q <= 1'b0;
    end else begin
      wocc_q <= wocc;
      rd_pending_q <= rd_pending;
      hi_rd_pending_q <= hi_rd_pending;
      urgent_wr_q <= urgent_wr;
      drain_q <= drain_d;
      cut_hold_q <= cut_hold_d;
      wr_prev_q <= wr_done;
      sch_il_work <= work;
      bank_work_q <= bank_work;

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

  logic [NUM_BANKS-1:0][HI_SLICE-1:0] hi_at_bank;
  logic [HI_PHASES-1:0][HI_SLICE-1:0] hi_entry_high;
  logic [HI_PHASES-1:0][HI_SLICE-1:0][BANK_W-1:0] hi_entry_bank;

  // both tables in one row per phase, reads first, then one select by the phase
  always_comb begin
    hi_entry_high = '0;
    hi_entry_bank = '0;
    for (int unsigned p = 0; p < HI_PHASES; p++) begin
      for (int unsigned i = 0; i < HI_SLICE; i++) begin
        if (p * HI_SLICE + i < READ_DEPTH) begin
          hi_entry_high[p][i] = cq_sch_rd_entry[p*HI_SLICE+i].valid && cq_sch_rd_entry[p*HI_SLICE+i].high;
          hi_entry_bank[p][i] = {cq_sch_rd_entry[p*HI_SLICE+i].addr.rank, cq_sch_rd_entry[p*HI_SLICE+i].addr.bg,
                                 cq_sch_rd_entry[p*HI_SLICE+i].addr.ba};
        end else if (p * HI_SLICE + i < READ_DEPTH + WRITE_DEPTH) begin
          hi_entry_high[p][i] = cq_sch_wr_entry[p*HI_SLICE+i-READ_DEPTH].valid &&
                                cq_sch_wr_entry[p*HI_SLICE+i-READ_DEPTH].high;
          hi_entry_bank[p][i] = {cq_sch_wr_entry[p*HI_SLICE+i-READ_DEPTH].addr.rank,
                                 cq_sch_wr_entry[p*HI_SLICE+i-READ_DEPTH].addr.bg,
                                 cq_sch_wr_entry[p*HI_SLICE+i-READ_DEPTH].addr.ba};
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < HI_SLICE; i++) begin
      logic high;
      logic [BANK_W-1:0] bank;
      high = hi_entry_high[hi_phase_q][i];
      bank = hi_entry_bank[hi_phase_q][i];
      for (int unsigned b = 0; b < NUM_BANKS; b++) hi_at_bank[b][i] = high && (bank == BANK_W'(b));
    end
  end

  always_comb begin
    hi_acc_d = (hi_phase_q == '0) ? '0 : hi_acc_q;
    for (int unsigned b = 0; b < NUM_BANKS; b++) hi_acc_d[b] = hi_acc_d[b] || |hi_at_bank[b];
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

  // billing of the cycle's CAS and ACT, one cycle after issue, from the winners that issued
  logic [NUM_BANK_GROUPS-1:0][SRC_W-1:0] cas_src_q;
  logic [NUM_BANK_GROUPS-1:0][SRC_W-1:0] act_src_q;
  logic [NUM_BANK_GROUPS-1:0] cas_turn_q;
  logic [WRITE_IDX_W-1:0] turn_idx;
  logic turn_due;
  logic turn_open_q;
  logic [TURN_SUM_W-1:0] turn_nck;
  logic [TURN_COST_W-1:0] turn_cycles;

  always_comb begin
    // a write let out of its batch for waiting reads costs the turnaround, billed to their
    // sources. Writes let out with no read between them share one turnaround.
    turn_idx = WRITE_IDX_W'(issue.cas_entry - ENT_W'(RQ_DEPTH));
    turn_due = issue.cas_valid && !issue.cas_rd && (issue.cas_entry >= ENT_W'(RQ_DEPTH)) &&
               cas_turn_q[issue.cas_bank[BANK_W-1:BA_W]] && !turn_open_q;

    // bus idle before the write burst (tRTW + CWL - CL - BL/2) and after it up to the next
    // read burst of the rank (tWTR_S + CL), in whole cycles
    turn_nck = TURN_SUM_W'(cfg.timing.rtw) + TURN_SUM_W'(cfg.timing.cwl) + TURN_SUM_W'(cfg.timing.wtr_s) +
               TURN_SUM_W'(NUM_SLOTS - 1) - TURN_SUM_W'(BURST_BEATS / 2);
    turn_nck = (turn_nck >= TURN_SUM_W'(NUM_SLOTS - 1)) ? turn_nck >> SLOT_W : '0;
    turn_cycles = (turn_nck > TURN_MAX) ? '1 : TURN_COST_W'(turn_nck);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cas_src_q <= '0;
      act_src_q <= '0;
      cas_turn_q <= '0;
      turn_open_q <= 1'b0;
      sch_qa_service <= '0;
    end else begin
      if (turn_due) turn_open_q <= 1'b1;
      else if (issue.cas_valid && issue.cas_rd) turn_open_q <= 1'b0;
      for (int unsigned g = 0; g < NUM_BANK_GROUPS; g++) begin
        cas_src_q[g] <= cas_win_q[g].src;
        act_src_q[g] <= act_win_q[g].src;
        cas_turn_q[g] <= cas_win_q[g].any_batch && !cas_win_q[g].opener && !cas_win_q[g].is_rd;
      end
      sch_qa_service.cas_valid <= issue.cas_valid;
      sch_qa_service.cas_src <= cas_src_q[issue.cas_bank[BANK_W-1:BA_W]];
      sch_qa_service.act_valid <= issue.act_valid;
      sch_qa_service.act_src <= act_src_q[issue.act_bank[BANK_W-1:BA_W]];
      sch_qa_service.turn_valid <= turn_due;
      sch_qa_service.turn_srcs <= cq_sch_wr_entry[turn_idx].dep_srcs;
      sch_qa_service.turn_cycles <= turn_cycles;
      sch_qa_service.rfm_valid <= 1'b0;
      sch_qa_service.rfm_cycles <= '0;
    end
  end

endmodule
