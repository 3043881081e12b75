module tb_scheduler;
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_tb_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int SERVE_BOUND = 20000;

  logic clk;
  logic rst_n;
  qs_cfg_t cfg;

  qs_cq_entry_t [RQ_DEPTH-1:0] rd_entry;
  qs_cq_entry_t [WQ_DEPTH-1:0] wr_entry;
  logic credit_ok;
  qs_maint_req_t rh_maint;
  logic [NUM_BANKS-1:0] rh_act_block;
  logic [NUM_BANKS-1:0] rh_close;
  logic rh_urgent;
  logic rh_ack;
  qs_maint_req_t ip_maint;
  logic ip_run;
  logic ip_ack;
  logic [NUM_BANKS-1:0] act_rdy;
  logic [NUM_BANKS-1:0] rd_rdy;
  logic [NUM_BANKS-1:0] wr_rdy;
  logic [NUM_BANKS-1:0] pre_rdy;
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] open_row;
  logic all_idle;
  qs_dfi_cmd_t [NUM_SLOTS-1:0] slots;
  qs_cas_issue_t cas;
  qs_bank_evt_t [NUM_BANK_EVT-1:0] bank_evt;
  logic rd_issue;
  qs_act_evt_t rh_act;
  qs_service_t service;

  qs_sch_cas_win_t [NUM_BANK_GROUPS-1:0] cas_win;
  qs_sch_act_win_t [NUM_BANK_GROUPS-1:0] act_win;
  qs_sch_pre_win_t [NUM_BANK_GROUPS-1:0] pre_win;
  logic drain;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] work;
  logic [NUM_BANKS-1:0] row_held;
  qs_sch_issue_t issue;
  logic [NUM_BANKS-1:0] hi_work;

  qs_scheduler u_sch (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .cq_sch_rd_entry (rd_entry),
      .cq_sch_wr_entry (wr_entry),
      .rh_sch_act_block(rh_act_block),
      .te_sch_act_rdy  (act_rdy),
      .te_sch_rd_rdy   (rd_rdy),
      .te_sch_wr_rdy   (wr_rdy),
      .te_sch_pre_rdy  (pre_rdy),
      .te_cq_bank_open (bank_open),
      .te_cq_open_row  (open_row),
      .sch_il_cas_win  (cas_win),
      .sch_il_act_win  (act_win),
      .sch_il_pre_win  (pre_win),
      .sch_il_drain    (drain),
      .sch_il_work     (work),
      .sch_il_row_held (row_held),
      .il_sch_issue    (issue),
      .sch_rh_hi_work  (hi_work),
      .sch_qa_service  (service)
  );

  qs_issue_loop u_loop (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .ecc_sch_rd_credit_ok(credit_ok),
      .sch_il_cas_win      (cas_win),
      .sch_il_act_win      (act_win),
      .sch_il_pre_win      (pre_win),
      .sch_il_drain        (drain),
      .sch_il_work         (work),
      .sch_il_row_held     (row_held),
      .il_sch_issue        (issue),
      .rh_sch_maint        (rh_maint),
      .rh_sch_act_block    (rh_act_block),
      .rh_sch_close        (rh_close),
      .rh_sch_urgent       (rh_urgent),
      .sch_rh_maint_ack    (rh_ack),
      .ip_sch_maint        (ip_maint),
      .ip_run              (ip_run),
      .sch_ip_maint_ack    (ip_ack),
      .te_sch_act_rdy      (act_rdy),
      .te_sch_rd_rdy       (rd_rdy),
      .te_sch_wr_rdy       (wr_rdy),
      .te_sch_pre_rdy      (pre_rdy),
      .sch_cq_cas          (cas),
      .sch_cq_bank_evt     (bank_evt),
      .sch_ecc_rd_issue    (rd_issue),
      .sch_rh_act          (rh_act),
      .il_phy_slots        (slots),
      .te_cq_bank_open     (bank_open),
      .te_cq_open_row      (open_row),
      .te_all_idle         (all_idle),
      .te_rh_refsb_ready   ()
  );

  // the device model checks every programmed rule on the slots
  tb_dram_cfg_t dram_cfg;
  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_init_complete;
  int unsigned violations;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_rddata;
  logic [NUM_SLOTS-1:0] dfi_rddata_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  tb_ddr5_subch u_dev (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (dram_cfg),
      .dfi_cmd          (slots),
      .dfi_wrdata       ('0),
      .dfi_wrdata_en    (wrdata_en),
      .dfi_rddata       (dfi_rddata),
      .dfi_rddata_valid (dfi_rddata_valid),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .violations       (violations)
  );

  // the write data of every WR, as the PHY interface would send it: eight phases from
  // CK 8T + slot + CWL + PHY_WRLAT
  logic [NUM_SLOTS-1:0] wrdata_en;
  longint wr_phase_start[$];

  always @(negedge clk) begin
    longint base;
    base = 8 * longint'(u_dev.cycle);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (rst_n && slots[s].valid && slots[s].cmd == CMD_WR) begin
        wr_phase_start.push_back(base + s + longint'(cfg.timing.cwl) + longint'(cfg.timing.phy_wrlat));
      end
    end
    for (int k = 0; k < NUM_SLOTS; k++) begin
      wrdata_en[k] = 1'b0;
      foreach (wr_phase_start[i]) begin
        if (base + k >= wr_phase_start[i] && base + k < wr_phase_start[i] + 8) wrdata_en[k] = 1'b1;
      end
    end
    while (wr_phase_start.size() > 0 && wr_phase_start[0] + 8 <= base) void'(wr_phase_start.pop_front());
    if (!rst_n) wr_phase_start.delete();
  end

  // commands seen on the slots
  int count_cmd[qs_cmd_e];
  int gap_group;
  longint group_cas_last;
  int group_cas_gaps[int];

  always @(posedge clk) begin
    if (rst_n && gap_group >= 0 && slots[SLOT_CAS].valid && slots[SLOT_CAS].cmd inside {CMD_RD, CMD_WR} &&
        {slots[SLOT_CAS].rank, slots[SLOT_CAS].bg} == BANK_GROUP_W'(gap_group)) begin
      if (group_cas_last >= 0) begin
        if (!group_cas_gaps.exists(int'(u_dev.cycle - group_cas_last)))
          group_cas_gaps[int'(u_dev.cycle - group_cas_last)] = 0;
        group_cas_gaps[int'(u_dev.cycle - group_cas_last)]++;
      end
      group_cas_last = u_dev.cycle;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (rst_n && slots[s].valid) begin
        if (!count_cmd.exists(slots[s].cmd)) count_cmd[slots[s].cmd] = 0;
        count_cmd[slots[s].cmd]++;
      end
    end
  end

  function automatic int cmd_count(qs_cmd_e cmd);
    return count_cmd.exists(cmd) ? count_cmd[cmd] : 0;
  endfunction

  // Rows opened and not yet served, and the streaks of one bank, as seen on the slots. A PRE
  // to a row that has served no RD or WR since its ACT is counted as early.
  bit [NUM_BANKS-1:0] row_unserved;
  int early_pres;
  int early_preabs;
  int streak_bank;
  int streak_len;
  longint streak_from;
  int streak_lens[$];
  longint streak_starts[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      row_unserved = '0;
      streak_len = 0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        int b;
        b = (int'(slots[s].rank) * NUM_BG + int'(slots[s].bg)) * NUM_BA + int'(slots[s].ba);
        if (slots[s].valid && slots[s].cmd == CMD_ACT) begin
          row_unserved[b] = 1;
          if (b == streak_bank) begin
            if (streak_len > 0) begin
              streak_lens.push_back(streak_len);
              streak_starts.push_back(streak_from);
            end
            streak_len = 0;
            streak_from = cycle;
          end
        end
        if (slots[s].valid && slots[s].cmd inside {CMD_RD, CMD_WR}) begin
          row_unserved[b] = 0;
          if (b == streak_bank) streak_len++;
        end
        if (slots[s].valid && slots[s].cmd == CMD_PRE) begin
          if (row_unserved[b]) early_pres++;
          row_unserved[b] = 0;
        end
        if (slots[s].valid && slots[s].cmd == CMD_PREAB) begin
          for (int k = 0; k < NUM_BG * NUM_BA; k++) begin
            if (row_unserved[int'(slots[s].rank) * NUM_BG * NUM_BA + k]) early_preabs++;
            row_unserved[int'(slots[s].rank) * NUM_BG * NUM_BA + k] = 0;
          end
        end
      end
    end
  end

  // The end of a row's hold at its opener's CAS, as the issue record shows it. The hold sent to
  // the issue loop must be off two cycles after that record. Under a soft close at most one more
  // CAS may reach the bank (a winner registered before the record), and the bank must then close.
  localparam int OPENER_CLOSE_BOUND = 48;
  int opener_entry[NUM_BANKS];
  bit [NUM_BANKS-1:0] opener_pending;
  longint opener_cas_at[NUM_BANKS];
  bit [NUM_BANKS-1:0] opener_check_held;
  bit [NUM_BANKS-1:0] opener_soft_watch;
  int opener_late_cas[NUM_BANKS];
  int opener_soft_cases;
  int opener_late_holds;
  int opener_extra_cas;
  int opener_slow_closes;
  int opener_close_worst;

  function automatic void opener_watch_clear();
    opener_soft_cases = 0;
    opener_late_holds = 0;
    opener_extra_cas = 0;
    opener_slow_closes = 0;
    opener_close_worst = 0;
    opener_soft_watch = '0;
    opener_check_held = '0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      opener_pending = '0;
      opener_check_held = '0;
      opener_soft_watch = '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        int age;
        age = int'(cycle - opener_cas_at[b]);
        if (opener_check_held[b] && age == 2) begin
          opener_check_held[b] = 0;
          if (row_held[b]) opener_late_holds++;
        end
        if (opener_soft_watch[b]) begin
          if (issue.cas_valid && int'(issue.cas_bank) == b && issue.soft_close[b] && issue.close[b]) begin
            if (++opener_late_cas[b] == 2) opener_extra_cas++;
          end
          if (!bank_open[b] || !issue.soft_close[b]) begin
            opener_soft_watch[b] = 0;
            if (age > opener_close_worst) opener_close_worst = age;
          end else if (age > OPENER_CLOSE_BOUND) begin
            opener_soft_watch[b] = 0;
            opener_slow_closes++;
          end
        end
      end
      if (issue.cas_valid && opener_pending[int'(issue.cas_bank)] &&
          opener_entry[int'(issue.cas_bank)] == int'(issue.cas_entry)) begin
        int b;
        b = int'(issue.cas_bank);
        opener_pending[b] = 0;
        opener_cas_at[b] = cycle;
        opener_check_held[b] = row_held[b];
        if (issue.soft_close[b] && issue.close[b] && row_held[b]) begin
          opener_soft_watch[b] = 1;
          opener_late_cas[b] = 0;
          opener_soft_cases++;
        end
      end
      if (issue.act_valid) begin
        opener_pending[int'(issue.act_bank)] = 1;
        opener_entry[int'(issue.act_bank)] = int'(issue.act_entry);
      end
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // queue model
  typedef struct {
    bit      valid;
    bit      is_write;
    int      dep_srcs;
    bit      need_rd;
    bit      cas_ok;
    bit      wr_dep;
    bit      rd_dep;
    bit      rd_blocked;
    bit      urgent;
    int      cls;
    int      src;
    int      age;
    int      rank;
    int      bg;
    int      ba;
    int      row;
    int      col;
    int      merge_wait;
    longint  born;
    longint  free_at;
  } entry_t;

  entry_t rq[RQ_DEPTH];
  entry_t wq[WQ_DEPTH];
  longint cycle;
  int seed;
  int served_rd;
  int served_wr;
  int served_rmw;
  int max_wait;
  int cas_in_window;
  bit count_window;
  longint last_wr_cycle;
  longint last_rd_cycle;
  int acts_on_rank[NUM_RANKS];
  bit credit_random;
  bit credit_hold;
  int cas_order[$];
  int turn_events;
  int turn_srcs_seen;
  int turn_cycles_seen;
  bit [NUM_BANKS-1:0] watch_banks;
  int watch_acts;
  bit idle_watch;
  int idle_rank;
  int idle_bg;
  int idle_ba;
  int idle_pres;

  function automatic void clear_queues();
    for (int i = 0; i < RQ_DEPTH; i++) rq[i] = '{default: 0};
    for (int i = 0; i < WQ_DEPTH; i++) wq[i] = '{default: 0};
  endfunction

  function automatic int wq_count();
    int n;
    n = 0;
    for (int i = 0; i < WQ_DEPTH; i++) n += wq[i].valid;
    return n;
  endfunction

  function automatic int rq_count();
    int n;
    n = 0;
    for (int i = 0; i < RQ_DEPTH; i++) n += rq[i].valid;
    return n;
  endfunction

  // insert one request, returns the slot or -1 when the queue is full
  function automatic int insert(bit is_write, int rank, int bg, int ba, int row, bit partial = 0,
                                int cls = CLS_NORMAL, bit wr_dep = 0, bit rd_dep = 0);
    entry_t e;
    e = '{default: 0};
    e.valid = 1;
    e.is_write = is_write;
    e.need_rd = is_write && partial;
    e.cas_ok = 1;
    e.wr_dep = wr_dep;
    e.rd_dep = rd_dep;
    e.cls = cls;
    e.src = $urandom_range(3, 0);
    e.rank = rank;
    e.bg = bg;
    e.ba = ba;
    e.row = row;
    e.col = $urandom_range(127, 0);
    e.born = cycle;
    // the command queue fills the highest free entry first
    if (!is_write) begin
      for (int i = RQ_DEPTH - 1; i >= 0; i--) begin
        if (!rq[i].valid && rq[i].free_at <= cycle) begin
          rq[i] = e;
          return i;
        end
      end
    end else begin
      for (int i = WQ_DEPTH - 1; i >= 0; i--) begin
        if (!wq[i].valid && wq[i].free_at <= cycle) begin
          wq[i] = e;
          return i;
        end
      end
    end
    return -1;
  endfunction

  // the cas on the slots must be the entry's own address
  function automatic void check_cas_slot(entry_t e, bit is_rd);
    bit hit;
    hit = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slots[s].valid && slots[s].cmd == (is_rd ? CMD_RD : CMD_WR) && slots[s].rank == RANK_W'(e.rank) &&
          slots[s].bg == BG_W'(e.bg) && slots[s].ba == BA_W'(e.ba) && slots[s].row == ROW_W'(e.row) &&
          slots[s].col == COL_W'(e.col)) begin
        hit = 1;
      end
    end
    if (!hit) $fatal(1, "cycle %0d: issued CAS not on the slots", cycle);
  endfunction

  function automatic void retire(int wait_cycles);
    if (wait_cycles > max_wait) max_wait = wait_cycles;
  endfunction

  // apply the issue of the last cycle, as the command queue would
  function automatic void apply_issue();
    if (!cas.valid) return;
    if (count_window) cas_in_window++;
    if (!cas.is_write_q) begin
      int i;
      i = int'(cas.idx);
      if (i >= RQ_DEPTH || !rq[i].valid || !cas.is_rd) $fatal(1, "cycle %0d: CAS for read entry %0d that is not waiting", cycle, i);
      check_cas_slot(rq[i], 1);
      retire(int'(cycle - rq[i].born));
      rq[i].valid = 0;
      rq[i].free_at = cycle + 4;
      served_rd++;
      last_rd_cycle = cycle;
    end else begin
      int i;
      i = int'(cas.idx);
      if (i >= WQ_DEPTH || !wq[i].valid) $fatal(1, "cycle %0d: CAS for write entry %0d that is not valid", cycle, i);
      if (cas.is_rd != wq[i].need_rd || !wq[i].cas_ok) $fatal(1, "cycle %0d: wrong CAS kind for write entry %0d", cycle, i);
      check_cas_slot(wq[i], cas.is_rd);
      if (cas.is_rd) begin
        wq[i].need_rd = 0;
        wq[i].cas_ok = 0;
        wq[i].merge_wait = 12;
        served_rmw++;
      end else begin
        retire(int'(cycle - wq[i].born));
        wq[i].valid = 0;
        wq[i].free_at = cycle + 4;
        served_wr++;
        last_wr_cycle = cycle;
      end
    end
  endfunction

  // age tiers of the queue summary: 32, 128 and 512 cycles
  function automatic int age_tier(int age);
    if (age >= 512) return 3;
    if (age >= 128) return 2;
    if (age >= 32) return 1;
    return 0;
  endfunction

  function automatic qs_cq_entry_t summary(entry_t e, bit is_write);
    qs_cq_entry_t s;
    int b;
    s = '0;
    b = e.rank * NUM_BG * NUM_BA + e.bg * NUM_BA + e.ba;
    s.valid = e.valid;
    s.need_rd = is_write ? e.need_rd : e.valid;
    s.cas_ok = e.cas_ok;
    s.row_hit = bank_open[b] && open_row[b] == ROW_W'(e.row);
    s.wr_dep = e.wr_dep;
    s.rd_dep = e.rd_dep;
    s.rd_blocked = e.rd_blocked;
    s.urgent = e.urgent;
    s.high = (e.cls == CLS_HIGH);
    s.dep_srcs = NUM_SRC'(e.dep_srcs);
    s.src = SRC_W'(e.src);
    s.tier = CQ_TIER_W'(age_tier(e.age));
    s.addr.rank = RANK_W'(e.rank);
    s.addr.bg = BG_W'(e.bg);
    s.addr.ba = BA_W'(e.ba);
    s.addr.row = ROW_W'(e.row);
    s.addr.col = COL_W'(e.col);
    return s;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog");
    if (violations != 0) $fatal(1, "device model found %0d violations, last %s", violations, u_dev.last_rule);
    if (rst_n) begin
      apply_issue();
      if (rh_act.valid) acts_on_rank[rh_act.bank.rank]++;
      if (rh_act.valid && watch_banks[qs_bank_index(rh_act.bank)]) watch_acts++;
      for (int i = 0; i < RQ_DEPTH; i++) begin
        if (rq[i].valid) begin
          rq[i].age++;
          if (cycle - rq[i].born > SERVE_BOUND) $fatal(1, "read entry %0d waits too long", i);
        end
      end
      for (int i = 0; i < WQ_DEPTH; i++) begin
        if (wq[i].valid) begin
          wq[i].age++;
          if (!wq[i].cas_ok && wq[i].merge_wait > 0 && --wq[i].merge_wait == 0) wq[i].cas_ok = 1;
          if (cycle - wq[i].born > SERVE_BOUND) $fatal(1, "write entry %0d waits too long", i);
        end
      end
    end
    for (int i = 0; i < RQ_DEPTH; i++) rd_entry[i] <= summary(rq[i], 0);
    for (int i = 0; i < WQ_DEPTH; i++) wr_entry[i] <= summary(wq[i], 1);
    credit_ok <= !credit_hold && (!credit_random || ($urandom_range(99, 0) < 95));
    if (rst_n && cas.valid) cas_order.push_back(cas.is_write_q ? RQ_DEPTH + int'(cas.idx) : int'(cas.idx));
    if (rst_n && service.turn_valid) begin
      turn_events++;
      turn_srcs_seen = int'(service.turn_srcs);
      turn_cycles_seen = int'(service.turn_cycles);
    end
  end

  // explicit PREs to the idle bank, offered or issued
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slots[s].valid && slots[s].cmd == CMD_PRE && slots[s].rank == RANK_W'(idle_rank) &&
            slots[s].bg == BG_W'(idle_bg) && slots[s].ba == BA_W'(idle_ba)) begin
          idle_pres++;
          if (idle_watch) $fatal(1, "cycle %0d: PRE to the idle bank with HOLD clear", cycle);
        end
      end
      if (idle_watch && pre_win[idle_rank * NUM_BG + idle_bg].valid &&
          pre_win[idle_rank * NUM_BG + idle_bg].ba == BA_W'(idle_ba))
        $fatal(1, "cycle %0d: PRE winner for the idle bank with HOLD clear", cycle);
    end
  end

  // maintenance requesters follow the one-cycle ack rule
  always @(posedge clk) begin
    if (rh_ack) rh_maint.valid <= 1'b0;
    if (ip_ack) ip_maint.valid <= 1'b0;
  end

  // The refresh unit at the smallest row-hammer levels: every ACT makes its bank need a blocking
  // RFM, and ACTs to the bank stay blocked until an RFM covers it. One RFM is offered at a time,
  // from the cycle after the acknowledge of the one before, and rfm_lag cycles after the last ACT
  // that needs one.
  bit rfm_model;
  bit rfm_sb;
  bit [NUM_RANKS-1:0] rfm_ranks;
  int rfm_lag;
  int rfm_wait;
  int rfm_issued;
  int soft_kept;
  bit [NUM_BANKS-1:0] rfm_need;

  always @(negedge clk) begin
    if (rst_n && rfm_model) begin
      if ((issue.soft_close & row_held & bank_open) != '0) soft_kept++;
      if (rfm_wait > 0) rfm_wait--;
      if (rh_act.valid && rfm_ranks[rh_act.bank.rank]) begin
        rfm_need[qs_bank_index(rh_act.bank)] = 1'b1;
        rh_act_block[qs_bank_index(rh_act.bank)] = 1'b1;
        rfm_wait = rfm_lag;
      end
      if (rh_ack && rh_maint.valid) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (b / (NUM_BG * NUM_BA) == int'(rh_maint.rank) && (!rfm_sb || b % NUM_BA == int'(rh_maint.ba))) begin
            rfm_need[b] = 1'b0;
            rh_act_block[b] = 1'b0;
          end
        end
        rfm_issued++;
      end else if (!rh_maint.valid && rfm_need != '0 && rfm_wait == 0) begin
        int b;
        b = 0;
        while (!rfm_need[b]) b++;
        rh_maint = '0;
        rh_maint.valid = 1'b1;
        rh_maint.urgent = 1'b1;
        rh_maint.cmd = rfm_sb ? CMD_RFMSB : CMD_RFMAB;
        rh_maint.rank = RANK_W'(b / (NUM_BG * NUM_BA));
        rh_maint.ba = BA_W'(b % NUM_BA);
      end
    end
  end

  task automatic reset_all(qs_timing_cfg_t timing);
    rst_n = 1'b0;
    cfg.start = 1'b1;
    cfg.timing = timing;
    clear_queues();
    rh_maint = '0;
    ip_maint = '0;
    rh_act_block = '0;
    rh_close = '0;
    rh_urgent = 1'b0;
    rfm_model = 0;
    rfm_ranks = '1;
    rfm_lag = 0;
    rfm_wait = 0;
    ip_run = 1'b0;
    dram_cfg = tb_default_dram_cfg(timing);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    dram_init();
    // a few init commands from the init unit before running
    ip_req(CMD_MRW, 0, 8'h00);
    ip_req(CMD_MRW, 1, 8'h00);
    ip_run = 1'b1;
  endtask

  // power-up handshake of the device model, which checks timing only here because the
  // harness sends no refresh
  task automatic dram_init();
    int n;
    dfi_reset_n = 1'b0;
    dfi_init_start = 1'b0;
    @(negedge clk);
    u_dev.check_enable(1'b1, 1'b0, 1'b0);
    repeat (2) @(negedge clk);
    dfi_reset_n = 1'b1;
    repeat (2) @(negedge clk);
    dfi_init_start = 1'b1;
    n = 0;
    while (!dfi_init_complete) begin
      @(negedge clk);
      if (++n > 100) $fatal(1, "device model never completed init");
    end
    dfi_init_start = 1'b0;
  endtask

  task automatic ip_req(qs_cmd_e cmd, int rank, logic [7:0] op);
    qs_maint_req_t m;
    int waited;
    m = '0;
    m.valid = 1'b1;
    m.cmd = cmd;
    m.rank = RANK_W'(rank);
    m.mpc_op = op;
    m.mr_addr = 8'd13;
    m.mr_data = op;
    @(negedge clk);
    ip_maint = m;
    waited = 0;
    while (ip_maint.valid) begin
      @(negedge clk);
      if (++waited > 2000) $fatal(1, "init command %s never acked", cmd.name());
    end
  endtask

  task automatic wait_empty(string name, int limit);
    int n;
    n = 0;
    while (rq_count() != 0 || wq_count() != 0) begin
      @(posedge clk);
      if (++n > limit) $fatal(1, "%s: queues not empty after %0d cycles (%0d reads, %0d writes)", name, limit,
                              rq_count(), wq_count());
    end
  endtask

  // back-to-back hits to one bank, tCCD_L of 8
  task automatic test_one_bank_hits();
    qs_timing_cfg_t t;
    int start;
    t = tb_perf_timing();
    t.ccd_l = 8;
    reset_all(t);
    cfg.sched.page_policy = PAGE_OPEN;
    for (int i = 0; i < 48; i++) void'(insert(0, 0, 2, 1, 77));
    start = served_rd;
    wait_empty("one bank hits", 3000);
    if (served_rd - start != 48) $fatal(1, "one bank hits: %0d served", served_rd - start);
    $display("one bank hits: 48 reads served once each, max wait %0d", max_wait);
  endtask

  // hits to two banks of one group with a tCCD_L of three cycles: each CAS follows the one
  // before at the first legal cycle, whatever the parity of the tree turn
  task automatic test_ccd_l_odd(bit is_write);
    qs_timing_cfg_t t;
    int at_three;
    int later;
    t = tb_perf_timing();
    t.ccd_l = 17;
    t.ccd_l_wr = 17;
    reset_all(t);
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.sched.hit_cap = 0;
    // open both rows first
    void'(insert(0, 1, 5, 0, 40));
    void'(insert(0, 1, 5, 1, 41));
    wait_empty("ccd_l odd warm-up", 2000);
    gap_group = 1 * NUM_BG + 5;
    group_cas_last = -1;
    group_cas_gaps.delete();
    for (int i = 0; i < 24; i++) begin
      void'(insert(is_write, 1, 5, i % 2, 40 + i % 2));
    end
    if (is_write) begin
      cfg.sched.wq_high = 8;
      wait_empty("ccd_l odd", 3000);
      cfg.sched.wq_high = 48;
    end else begin
      wait_empty("ccd_l odd", 3000);
    end
    gap_group = -1;
    at_three = group_cas_gaps.exists(3) ? group_cas_gaps[3] : 0;
    later = 0;
    foreach (group_cas_gaps[g]) if (g > 3) later += group_cas_gaps[g];
    $display("METRIC ccd_l_odd %s gaps_at_3 %0d later %0d", is_write ? "wr" : "rd", at_three, later);
    if (group_cas_gaps.exists(1) || group_cas_gaps.exists(2))
      $fatal(1, "ccd_l odd: CAS of one group closer than tCCD_L");
    if (at_three < 18) $fatal(1, "ccd_l odd %s: %0d of 23 CAS gaps at the legal 3 cycles", is_write ? "wr" : "rd",
                               at_three);
  endtask

  // an urgent refresh in the middle of a row-hit streak
  task automatic test_refresh_in_streak(qs_timing_cfg_t t, string name);
    int ref_cycle;
    int acts_before;
    reset_all(t);
    cfg.sched.page_policy = PAGE_OPEN;
    for (int i = 0; i < 60; i++) void'(insert(0, 0, 3, 0, 5));
    repeat (40) @(posedge clk);
    @(negedge clk);
    rh_maint = '0;
    rh_maint.valid = 1'b1;
    rh_maint.urgent = 1'b1;
    rh_maint.cmd = CMD_REFAB;
    rh_maint.rank = '0;
    acts_before = acts_on_rank[0];
    ref_cycle = 0;
    while (rh_maint.valid) begin
      @(negedge clk);
      if (++ref_cycle > 400) $fatal(1, "%s: urgent REFab not issued", name);
      // more hits keep arriving
      if (ref_cycle % 2 == 0) void'(insert(0, 0, 3, 0, 5));
    end
    // the ack arrives one cycle after the placement, allow the act of that cycle
    if (acts_on_rank[0] != acts_before) $fatal(1, "%s: ACT to rank 0 during the urgent refresh", name);
    if (cmd_count(CMD_REFAB) == 0) $fatal(1, "%s: REFab not on the slots", name);
    wait_empty(name, 6000);
    $display("%s: REFab issued %0d cycles after urgency", name, ref_cycle);
  endtask

  // row hits spread over bank groups, one rank
  task automatic test_spread_hits();
    int window;
    real rate;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    // open one row per bank group
    for (int g = 0; g < NUM_BG; g++) void'(insert(0, 0, g, 0, 9));
    wait_empty("spread warm-up", 2000);
    window = 2000;
    count_window = 1;
    cas_in_window = 0;
    credit_random = 0;
    for (int i = 0; i < window; i++) begin
      @(negedge clk);
      while (rq_count() < RQ_DEPTH - 8) void'(insert(0, 0, $urandom_range(NUM_BG - 1, 0), 0, 9));
    end
    count_window = 0;
    credit_random = 1;
    rate = real'(cas_in_window) / real'(window);
    $display("METRIC spread_hits_cas_per_cycle %0.3f", rate);
    if (rate < 0.9) $fatal(1, "row hits over bank groups: %0.3f CAS per cycle", rate);
    wait_empty("spread hits", 4000);
  endtask

  // write batching around the watermarks
  task automatic test_write_drain();
    int wr_start;
    int n;
    longint t0;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_ADAPTIVE;
    cfg.sched.wq_high = 16;
    cfg.sched.wq_low = 6;
    cfg.sched.min_batch = 4;

    // below the watermark with reads pending, no write issues
    for (int i = 0; i < 40; i++) void'(insert(0, 0, $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(3, 0)));
    repeat (4) @(negedge clk);
    for (int i = 0; i < 10; i++) void'(insert(1, 1, i % NUM_BG, 2, 3));
    wr_start = served_wr;
    for (int i = 0; i < 600; i++) begin
      @(negedge clk);
      while (rq_count() < 40) void'(insert(0, 0, $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(3, 0)));
    end
    if (served_wr != wr_start) $fatal(1, "drain: %0d writes issued below the watermark", served_wr - wr_start);

    // a write that a read waits for goes out of batch
    void'(insert(1, 1, 4, 1, 8, 0, CLS_NORMAL, 1, 0));
    n = 0;
    while (served_wr == wr_start) begin
      @(negedge clk);
      while (rq_count() < 40) void'(insert(0, 0, $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(3, 0)));
      if (++n > 400) $fatal(1, "drain: write with wr_dep waited outside the batch");
    end
    wr_start = served_wr;

    // reaching the high watermark drains to the low one
    for (int i = 0; i < 6; i++) void'(insert(1, 1, i, 3, 4));
    n = 0;
    while (wq_count() > 6) begin
      @(negedge clk);
      while (rq_count() < 40) void'(insert(0, 0, $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(3, 0)));
      if (++n > 3000) $fatal(1, "drain: watermark drain did not reach the low mark (%0d left)", wq_count());
    end
    repeat (300) begin
      @(negedge clk);
      while (rq_count() < 40) void'(insert(0, 0, $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(3, 0)));
    end
    if (wq_count() < 5) $fatal(1, "drain: went on below the low watermark (%0d left)", wq_count());

    // a read that a write waits for goes out during a drain
    for (int i = 0; i < 12; i++) void'(insert(1, 1, i % NUM_BG, 0, 11 + i, i % 3 == 0));
    void'(insert(0, 0, 6, 3, 21, 0, CLS_NORMAL, 0, 1));
    t0 = cycle;
    n = 0;
    while (rq_count() != 0) begin
      @(negedge clk);
      if (++n > 3000) $fatal(1, "drain: reads stuck");
    end

    // no read pending, the writes drain
    wait_empty("drain without reads", 6000);
    $display("write drain: done, %0d writes and %0d rmw reads", served_wr, served_rmw);
  endtask

  // random mixed traffic with reset in the middle
  task automatic test_random(int cycles);
    reset_all(tb_perf_timing());
    // same-bank refresh needs the fine-granularity mode in the device
    cfg.rh.ref_mode = REF_2X_SB;
    dram_cfg.ref_mode = REF_2X_SB;
    cfg.sched.page_policy = qs_page_policy_e'($urandom_range(2, 0));
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if ($urandom_range(99, 0) < 60) begin
        bit w;
        w = ($urandom_range(99, 0) < 35);
        void'(insert(w, $urandom_range(1, 0), $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(3, 0),
                     w && ($urandom_range(99, 0) < 20), $urandom_range(3, 0)));
      end
      if (!rh_maint.valid && $urandom_range(999, 0) < 3) begin
        rh_maint = '0;
        rh_maint.valid = 1'b1;
        rh_maint.urgent = ($urandom_range(1, 0) == 1);
        case ($urandom_range(3, 0))
          0: rh_maint.cmd = CMD_REFAB;
          1: rh_maint.cmd = CMD_REFSB;
          2: rh_maint.cmd = CMD_RFMAB;
          default: rh_maint.cmd = CMD_RFMSB;
        endcase
        rh_maint.rank = RANK_W'($urandom_range(1, 0));
        rh_maint.ba = BA_W'($urandom_range(3, 0));
      end
      rh_act_block = ($urandom_range(99, 0) < 10) ? NUM_BANKS'({$urandom, $urandom}) : '0;
      if (i == cycles / 2) begin
        // reset in mid-traffic: the queue model starts over as the real one would
        rst_n = 1'b0;
        clear_queues();
        rh_maint = '0;
        ip_run = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        dram_init();
        ip_run = 1'b1;
      end
    end
    rh_act_block = '0;
    rh_maint.urgent = 1'b1;
    wait_empty("random", 20000);
    for (int i = 0; i < 2000 && rh_maint.valid; i++) @(negedge clk);
    if (rh_maint.valid) $fatal(1, "random: %s to rank %0d not served in 2000 cycles", rh_maint.cmd.name(), rh_maint.rank);

    // one of each refresh-unit kind after the traffic, each seen on the slots
    for (int k = 0; k < 4; k++) begin
      qs_cmd_e kind;
      int seen;
      kind = (k == 0) ? CMD_REFAB : (k == 1) ? CMD_REFSB : (k == 2) ? CMD_RFMAB : CMD_RFMSB;
      seen = cmd_count(kind);
      rh_maint = '0;
      rh_maint.valid = 1'b1;
      rh_maint.urgent = 1'b1;
      rh_maint.cmd = kind;
      rh_maint.rank = RANK_W'(k % 2);
      rh_maint.ba = BA_W'(k);
      for (int i = 0; i < 2000 && rh_maint.valid; i++) @(negedge clk);
      if (rh_maint.valid) $fatal(1, "random: idle %s not served in 2000 cycles", kind.name());
      repeat (4) @(negedge clk);
      if (cmd_count(kind) != seen + 1) $fatal(1, "random: idle %s seen %0d times on the slots", kind.name(),
                                             cmd_count(kind) - seen);
    end
    $display("random (%s): %0d reads, %0d writes, max wait %0d", cfg.sched.page_policy.name(), served_rd, served_wr,
             max_wait);
  endtask

  function automatic bit rd_waiting(int i);
    return rq[i].valid;
  endfunction

  task automatic keep_reads(int rank, int bg, int ba, int row, int level);
    int n;
    n = 0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rq[i].valid && rq[i].rank == rank && rq[i].bg == bg && rq[i].ba == ba && rq[i].row == row) n++;
    end
    for (int i = n; i < level; i++) void'(insert(0, rank, bg, ba, row));
  endtask

  function automatic bit wq_on_bank(int rank, int bg, int ba);
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wq[i].valid && wq[i].rank == rank && wq[i].bg == bg && wq[i].ba == ba) return 1;
    end
    return 0;
  endfunction

  // one escalated read with rd_dep to the row, inserted when none is queued
  task automatic keep_dep_read(int rank, int bg, int ba, int row);
    int e;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rq[i].valid && rq[i].rd_dep && rq[i].rank == rank && rq[i].bg == bg && rq[i].ba == ba && rq[i].row == row)
        return;
    end
    e = insert(0, rank, bg, ba, row, 0, CLS_NORMAL, 0, 1);
    if (e >= 0) rq[e].urgent = 1;
  endtask

  // row hits over the bank groups of both ranks
  task automatic test_spread_two_ranks();
    int window;
    real rate;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    credit_random = 0;
    for (int g = 0; g < 2 * NUM_BG; g++) void'(insert(0, g / NUM_BG, g % NUM_BG, 0, 9));
    wait_empty("two rank warm-up", 2000);
    window = 2000;
    count_window = 1;
    cas_in_window = 0;
    for (int i = 0; i < window; i++) begin
      @(negedge clk);
      while (rq_count() < RQ_DEPTH - 8) void'(insert(0, $urandom_range(1, 0), $urandom_range(NUM_BG - 1, 0), 0, 9));
    end
    count_window = 0;
    credit_random = 1;
    rate = real'(cas_in_window) / real'(window);
    $display("METRIC two_rank_hits_cas_per_cycle %0.3f", rate);
    if (rate < 0.8) $fatal(1, "row hits over two ranks: %0.3f CAS per cycle", rate);
    wait_empty("two rank hits", 4000);
  endtask

  // row misses to one bank of rank 0 beside row-hit streams on rank 1
  task automatic test_miss_beside_hits();
    int acts_before;
    int next_row;
    int in_flight;
    int window;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    credit_random = 0;
    for (int g = 0; g < NUM_BG; g++) void'(insert(0, 1, g, 0, 9));
    wait_empty("miss beside hits warm-up", 2000);
    next_row = 0;
    window = 4000;
    acts_before = acts_on_rank[0];
    for (int i = 0; i < window; i++) begin
      @(negedge clk);
      in_flight = 0;
      for (int e = 0; e < RQ_DEPTH; e++) if (rq[e].valid && rq[e].rank == 0) in_flight++;
      while (in_flight < 4) begin
        void'(insert(0, 0, 2, 1, 100 + next_row));
        next_row = (next_row + 1) % 8;
        in_flight++;
      end
      while (rq_count() < 28) void'(insert(0, 1, $urandom_range(NUM_BG - 1, 0), 0, 9));
    end
    $display("METRIC miss_beside_hits rank0_acts %0d in %0d cycles", acts_on_rank[0] - acts_before, window);
    if (acts_on_rank[0] - acts_before < 40)
      $fatal(1, "miss beside hits: %0d ACTs to rank 0 in %0d cycles", acts_on_rank[0] - acts_before, window);
    credit_random = 1;
    wait_empty("miss beside hits", 6000);
  endtask

  // a miss behind a long streak of hits gets the bank once the cap is reached
  task automatic test_hit_cap();
    int miss;
    int n;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.sched.hit_cap = 4;
    keep_reads(0, 5, 2, 40, 8);
    repeat (30) begin
      @(negedge clk);
      keep_reads(0, 5, 2, 40, 8);
    end
    miss = insert(0, 0, 5, 2, 41);
    n = 0;
    while (rq[miss].valid) begin
      @(negedge clk);
      keep_reads(0, 5, 2, 40, 8);
      if (++n > 200) $fatal(1, "hit cap: the miss waited %0d cycles behind the streak", n);
    end
    $display("hit cap: miss served after %0d cycles of streak", n);
    cfg.sched.hit_cap = 16;
    wait_empty("hit cap", 4000);
  endtask

  // a high-class read ends a drain after the minimum batch
  task automatic test_high_cut();
    int high;
    int n;
    int left;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.sched.wq_high = 16;
    cfg.sched.wq_low = 2;
    cfg.sched.min_batch = 4;
    for (int i = 0; i < 20; i++) void'(insert(0, 0, i % NUM_BG, 1, 2, 0, CLS_LOW));
    repeat (4) @(negedge clk);
    // writes to closed rows, so the drain is slow
    for (int i = 0; i < 40; i++) void'(insert(1, 1, i % NUM_BG, i % NUM_BA, 50 + i));
    repeat (20) @(negedge clk);
    high = insert(0, 0, 7, 3, 3, 0, CLS_HIGH);
    n = 0;
    while (rq[high].valid) begin
      @(negedge clk);
      if (++n > 2000) $fatal(1, "high cut: high-class read not served");
    end
    left = wq_count();
    $display("high cut: high-class read served after %0d cycles with %0d writes queued", n, left);
    if (left <= int'(cfg.sched.wq_low) + 4) $fatal(1, "high cut: the drain was not cut short");
    wait_empty("high cut", 8000);
    cfg.sched.wq_high = 48;
    cfg.sched.wq_low = 16;
    cfg.sched.min_batch = 8;
  endtask

  // urgent same-bank refresh in a streak to one of its banks
  task automatic test_refsb_urgent();
    int n;
    reset_all(tb_perf_timing());
    cfg.rh.ref_mode = REF_2X_SB;
    dram_cfg.ref_mode = REF_2X_SB;
    cfg.sched.page_policy = PAGE_OPEN;
    for (int g = 0; g < NUM_BG; g++) void'(insert(0, 0, g, 1, 7));
    repeat (30) begin
      @(negedge clk);
      keep_reads(0, 3, 1, 7, 6);
      keep_reads(0, 3, 2, 7, 6);
    end
    @(negedge clk);
    rh_maint = '0;
    rh_maint.valid = 1'b1;
    rh_maint.urgent = 1'b1;
    rh_maint.cmd = CMD_REFSB;
    rh_maint.rank = '0;
    rh_maint.ba = 2'd1;
    watch_banks = '0;
    for (int g = 0; g < NUM_BG; g++) watch_banks[g*NUM_BA+1] = 1'b1;
    watch_acts = 0;
    n = 0;
    while (rh_maint.valid) begin
      @(negedge clk);
      keep_reads(0, 3, 1, 7, 6);
      keep_reads(0, 3, 2, 7, 6);
      if (++n > 400) $fatal(1, "urgent REFsb not issued");
    end
    if (watch_acts != 0) $fatal(1, "ACT to a bank of the urgent REFsb");
    watch_banks = '0;
    $display("urgent REFsb issued %0d cycles after urgency", n);
    wait_empty("refsb", 6000);
    cfg.rh.ref_mode = REF_1X_AB;
    dram_cfg.ref_mode = REF_1X_AB;
  endtask

  // adaptive page policy with a hit arriving around the auto-precharge
  task automatic test_adaptive_race();
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_ADAPTIVE;
    for (int d = 0; d < 14; d++) begin
      int acts_seen;
      int n;
      acts_seen = acts_on_rank[0];
      void'(insert(0, 0, 4, 2, 100 + d));
      n = 0;
      while (acts_on_rank[0] == acts_seen) begin
        @(negedge clk);
        if (++n > 200) $fatal(1, "adaptive: no ACT");
      end
      repeat (d) @(negedge clk);
      void'(insert(0, 0, 4, 2, 100 + d));
      wait_empty("adaptive race", 2000);
    end
    $display("adaptive race: hits inserted 0 to 13 cycles after the ACT all served once");
  endtask

  // a relaxed refresh waits for an idle rank, then closes it and refreshes
  task automatic test_idle_refresh();
    int n;
    int refs_seen;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    for (int g = 0; g < 4; g++) void'(insert(0, 1, g, 0, 3));
    wait_empty("idle refresh warm-up", 2000);
    @(negedge clk);
    rh_maint = '0;
    rh_maint.valid = 1'b1;
    rh_maint.cmd = CMD_REFAB;
    rh_maint.rank = 1'b1;
    refs_seen = cmd_count(CMD_REFAB);
    n = 0;
    while (rh_maint.valid) begin
      @(negedge clk);
      keep_reads(0, 2, 0, 5, 4);
      if (++n > 400) $fatal(1, "relaxed REFab to an idle rank not issued");
    end
    repeat (2) @(negedge clk);
    if (cmd_count(CMD_REFAB) == refs_seen) $fatal(1, "idle refresh: REFab not on the slots");
    if (cmd_count(CMD_PREAB) == 0) $fatal(1, "idle refresh: rank not closed first");
    $display("relaxed REFab to the idle rank issued after %0d cycles", n);
    wait_empty("idle refresh", 2000);
  endtask


  // Under the open page policy with HOLD clear, a bank whose requests all hit one row keeps
  // it open while the rest of its group and rank is busy with misses. HOLD then closes it, and
  // every other bank once the queues are empty, within the 80 cycles of CTRL.HOLD.
  task automatic test_idle_bank_open();
    int n;
    int pres;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.hold = 1'b0;
    idle_rank = 0;
    idle_bg = 3;
    idle_ba = 2;
    idle_watch = 1;
    for (int i = 0; i < 6; i++) void'(insert(0, idle_rank, idle_bg, idle_ba, 60));

    // misses and hits beside it
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      if (rq_count() < 40 && $urandom_range(99, 0) < 70) begin
        int ba;
        ba = $urandom_range(NUM_BA - 2, 0);
        if (ba >= idle_ba) ba++;
        if ($urandom_range(1, 0) == 1)
          void'(insert(0, idle_rank, idle_bg, ba, $urandom_range(3, 0)));
        else
          void'(insert(0, $urandom_range(1, 0), $urandom_range(NUM_BG - 1, 0), ba, $urandom_range(3, 0)));
      end
    end
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rq[i].valid && rq[i].rank == idle_rank && rq[i].bg == idle_bg && rq[i].ba == idle_ba)
        $fatal(1, "idle bank: its reads were not served");
    end
    if (!bank_open[{RANK_W'(idle_rank), BG_W'(idle_bg), BA_W'(idle_ba)}])
      $fatal(1, "idle bank: row closed without a PRE");

    // HOLD closes the idle bank while the others still have work
    idle_watch = 0;
    pres = idle_pres;
    cfg.hold = 1'b1;
    n = 0;
    while (idle_pres == pres) begin
      @(negedge clk);
      if (++n > 80) $fatal(1, "idle bank: not closed within 80 cycles of HOLD");
    end
    wait_empty("idle bank", 4000);
    n = 0;
    while (bank_open != '0) begin
      @(negedge clk);
      if (++n > 80) $fatal(1, "idle bank: banks %h open 80 cycles after the queues emptied", bank_open);
    end
    cfg.hold = 1'b0;
    $display("idle bank: kept open over 2000 busy cycles, closed under HOLD");
  endtask

  // wait until every listed read is a row hit, with read issue held back
  task automatic wait_hits(int idx[$], string name);
    int n;
    bit all_hit;
    n = 0;
    do begin
      @(negedge clk);
      all_hit = 1;
      foreach (idx[k]) begin
        entry_t e;
        e = rq[idx[k]];
        if (!bank_open[e.rank*NUM_BG*NUM_BA+e.bg*NUM_BA+e.ba]) all_hit = 0;
      end
      if (++n > 500) $fatal(1, "%s: rows never opened", name);
    end while (!all_hit);
    repeat (4) @(negedge clk);
  endtask

  // order of the first cas among the listed reads of one bank group
  task automatic expect_first(int idx[$], int first, string name);
    int n;
    cas_order.delete();
    credit_hold = 0;
    n = 0;
    while (cas_order.size() == 0) begin
      @(negedge clk);
      if (++n > 500) $fatal(1, "%s: no cas issued", name);
    end
    if (cas_order[0] != first) $fatal(1, "%s: entry %0d issued first, expected %0d", name, cas_order[0], first);
  endtask

  // among equal priority the oldest goes first, then escalation, then class
  task automatic test_pick_order();
    int a;
    int b;
    int c;
    int hits[$];
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    credit_random = 0;

    // equal class, one bank group, the older first
    credit_hold = 1;
    a = insert(0, 0, 2, 1, 40);
    @(negedge clk);
    b = insert(0, 0, 2, 1, 40);
    @(negedge clk);
    c = insert(0, 0, 2, 1, 40);
    hits = '{a, b, c};
    wait_hits(hits, "age order");
    expect_first(hits, a, "age order");
    wait_empty("age order", 2000);

    // a high-class read overtakes older normal ones
    credit_hold = 1;
    a = insert(0, 0, 5, 2, 41);
    @(negedge clk);
    b = insert(0, 0, 5, 2, 41);
    @(negedge clk);
    c = insert(0, 0, 5, 2, 41, 0, CLS_HIGH);
    hits = '{a, b, c};
    wait_hits(hits, "class order");
    expect_first(hits, c, "class order");
    wait_empty("class order", 2000);

    // an escalated low-class read overtakes a high-class one
    credit_hold = 1;
    a = insert(0, 0, 6, 0, 42, 0, CLS_HIGH);
    @(negedge clk);
    b = insert(0, 0, 6, 0, 42, 0, CLS_LOW);
    rq[b].urgent = 1;
    hits = '{a, b};
    wait_hits(hits, "escalation order");
    expect_first(hits, b, "escalation order");
    wait_empty("escalation order", 2000);
    credit_random = 1;
    $display("pick order: age, class and escalation order held");
  endtask

  // a write let out of its batch for a waiting read bills the turnaround to the reader
  task automatic test_turn_billing();
    int w;
    int r;
    int n;
    int expect_cycles;
    int expect_srcs;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    credit_random = 0;
    // reads keep the batch on the read side
    for (int i = 0; i < 8; i++) void'(insert(0, 1, i, 0, 3));
    w = insert(1, 0, 4, 2, 77, 0, CLS_NORMAL, 1);
    r = insert(0, 0, 4, 2, 77);
    rq[r].rd_blocked = 1;
    rq[r].cas_ok = 0;
    rq[r].col = wq[w].col;
    rq[r].src = (wq[w].src + 1) % NUM_PORTS;
    // the queue names every source with a read waiting on a write in the write's summary
    expect_srcs = (1 << rq[r].src) | (1 << int'(SRC_RAS));
    wq[w].dep_srcs = expect_srcs;
    turn_events = 0;
    n = 0;
    while (wq[w].valid) begin
      @(negedge clk);
      while (rq_count() < 9) void'(insert(0, 1, $urandom_range(NUM_BG - 1, 0), 0, 3));
      if (++n > 2000) $fatal(1, "turnaround: write with a waiting read not issued");
    end
    repeat (4) @(negedge clk);
    // the model of the bill: idle bus before the write burst (tRTW + CWL - CL - BL/2) and after
    // it until the next read burst of the rank (tWTR_S + CL), whole cycles
    expect_cycles = (int'(cfg.timing.rtw) + int'(cfg.timing.cwl) - int'(cfg.timing.cl) - BURST_BEATS / 2 +
                     int'(cfg.timing.wtr_s) + int'(cfg.timing.cl) + NUM_SLOTS - 1) / NUM_SLOTS;
    if (expect_cycles > 15) expect_cycles = 15;
    if (turn_events != 1) $fatal(1, "turnaround: %0d bills, expected one", turn_events);
    if (turn_srcs_seen != expect_srcs)
      $fatal(1, "turnaround: billed to sources %b, the waiting reads are from %b", turn_srcs_seen, expect_srcs);
    if (turn_cycles_seen != expect_cycles) $fatal(1, "turnaround: %0d cycles billed, expected %0d",
                                                  turn_cycles_seen, expect_cycles);
    rq[r].rd_blocked = 0;
    rq[r].cas_ok = 1;
    wait_empty("turnaround", 4000);

    // the same write inside a drain is not billed
    turn_events = 0;
    for (int i = 0; i < 60; i++) void'(insert(1, 1, i % NUM_BG, 1, 5));
    w = insert(1, 0, 3, 2, 78, 0, CLS_NORMAL, 1);
    r = insert(0, 0, 3, 2, 78);
    rq[r].rd_blocked = 1;
    rq[r].cas_ok = 0;
    rq[r].col = wq[w].col;
    n = 0;
    while (wq[w].valid) begin
      @(negedge clk);
      if (++n > 4000) $fatal(1, "turnaround: write in a drain not issued");
    end
    repeat (4) @(negedge clk);
    if (turn_events != 0) $fatal(1, "turnaround: a write inside a drain was billed");
    rq[r].rd_blocked = 0;
    rq[r].cas_ok = 1;
    wait_empty("turnaround drain", 6000);
    credit_random = 1;
    $display("turnaround billing: %0d cycles to the waiting reader", turn_cycles_seen);
  endtask

  // high-class work per bank reaches the refresh hint within two sweeps
  task automatic test_hi_work_hint();
    reset_all(tb_perf_timing());
    credit_hold = 1;
    credit_random = 0;
    void'(insert(0, 1, 6, 3, 90, 0, CLS_HIGH));
    void'(insert(0, 1, 6, 2, 91, 0, CLS_NORMAL));
    repeat (20) @(negedge clk);
    if (hi_work != (NUM_BANKS'(1) << (NUM_BG * NUM_BA + 6 * NUM_BA + 3)))
      $fatal(1, "hint: high-class work %h, expected bank r1 bg6 ba3 only", hi_work);
    credit_hold = 0;
    wait_empty("hint", 2000);
    repeat (20) @(negedge clk);
    if (hi_work != '0) $fatal(1, "hint: high-class work %h left after the queue emptied", hi_work);
    credit_random = 1;

  endtask

  // escalated misses to one bank, refilled at once, are served in turn. With 64 entries a
  // pass outlasts the saturated age, so only the turn order bounds the wait.
  task automatic test_urgent_turns();
    int bound;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_CLOSED;
    credit_random = 0;
    for (int i = 0; i < 64; i++) begin
      int k;
      k = insert(0, 0, 1, 2, 100 + i);
      rq[k].urgent = 1;
    end
    max_wait = 0;
    repeat (9000) begin
      @(negedge clk);
      while (rq_count() < 64) begin
        int k;
        k = insert(0, 0, 1, 2, 100 + $urandom_range(63, 0));
        rq[k].urgent = 1;
      end
    end
    // one pass over the entries at one tRC each, twice for the pass in progress
    bound = 2 * 64 * ((int'(cfg.timing.rc) + NUM_SLOTS - 1) / NUM_SLOTS + 2);
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rq[i].valid && int'(cycle - rq[i].born) > bound)
        $fatal(1, "urgent turns: entry %0d waiting %0d cycles, bound %0d", i, cycle - rq[i].born, bound);
    end
    if (max_wait > bound) $fatal(1, "urgent turns: an entry waited %0d cycles, bound %0d", max_wait, bound);
    for (int i = 0; i < RQ_DEPTH; i++) rq[i].urgent = 0;
    wait_empty("urgent turns", 4000);
    credit_random = 1;
    $display("urgent turns: longest wait %0d cycles against %0d", max_wait, bound);
  endtask

  // an escalated read cuts a drain that a write flood keeps above the low mark
  task automatic test_flood_cut();
    int r;
    int n;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    credit_random = 0;
    for (int i = 0; i < 56; i++) void'(insert(1, i % 2, i % NUM_BG, i % NUM_BA, 200 + i));
    repeat (20) @(negedge clk);
    r = insert(0, 0, 2, 3, 300, 0, CLS_NORMAL);
    rq[r].urgent = 1;
    n = 0;
    while (rq[r].valid) begin
      @(negedge clk);
      while (wq_count() < 56) void'(insert(1, $urandom_range(1, 0), $urandom_range(NUM_BG - 1, 0),
                                           $urandom_range(NUM_BA - 1, 0), 200 + $urandom_range(31, 0)));
      if (++n > 400) $fatal(1, "flood: escalated read waited %0d cycles in a drain", n);
    end
    rq[r].urgent = 0;
    wait_empty("flood", 8000);
    credit_random = 1;
    $display("flood: escalated read served after %0d cycles of drain", n);
  endtask

  // with the hit cap off, an escalated miss still closes another port's streak
  task automatic test_uncapped_urgent_miss();
    int miss;
    int n;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.sched.hit_cap = 0;
    keep_reads(0, 4, 1, 50, 8);
    repeat (30) begin
      @(negedge clk);
      keep_reads(0, 4, 1, 50, 8);
    end
    miss = insert(0, 0, 4, 1, 51);
    rq[miss].urgent = 1;
    n = 0;
    while (rq[miss].valid) begin
      @(negedge clk);
      keep_reads(0, 4, 1, 50, 8);
      if (++n > 200) $fatal(1, "uncapped: the escalated miss waited %0d cycles behind the streak", n);
    end
    $display("uncapped: escalated miss served after %0d cycles of streak", n);
    cfg.sched.hit_cap = 16;
    wait_empty("uncapped", 4000);
  endtask

  // Two requests to rows of one bank where the PRE of the bank is legal before the CAS of the row
  // just opened (tRCD 27 nCK, tRAS 28 to 31 nCK). Each row serves the request it was opened for
  // before a PRE closes it, so the bank takes one ACT per row and both requests are served.
  task automatic test_pre_before_cas(int ras, qs_page_policy_e policy, bit writes, bit urgent, int credit_wait,
                                     string name);
    qs_timing_cfg_t t;
    int first;
    int second;
    int acts_before;
    int n;
    t = tb_perf_timing();
    t.rcd = 27;
    t.rp = 28;
    t.ras = ras;
    t.rc = 74;
    reset_all(t);
    cfg.sched.page_policy = policy;
    credit_random = 0;
    early_pres = 0;
    acts_before = acts_on_rank[0];
    @(negedge clk);
    first = insert(writes, 0, 3, 1, 100);
    @(negedge clk);
    second = insert(writes, 0, 3, 1, 101);
    if (writes) wq[second].urgent = urgent;
    else rq[second].urgent = urgent;

    // an ECC credit held back after the first ACT keeps the RD from issuing for a while
    if (credit_wait > 0) begin
      n = 0;
      while (acts_on_rank[0] == acts_before) begin
        @(negedge clk);
        if (++n > 200) $fatal(1, "%s: no ACT", name);
      end
      credit_hold = 1;
      repeat (credit_wait) @(negedge clk);
      credit_hold = 0;
    end

    n = 0;
    while (writes ? (wq[first].valid || wq[second].valid) : (rq[first].valid || rq[second].valid)) begin
      @(negedge clk);
      if (++n > 600)
        $fatal(1, "%s: requests not served after 600 cycles, %0d ACTs and %0d early PREs", name,
               acts_on_rank[0] - acts_before, early_pres);
    end
    if (early_pres != 0) $fatal(1, "%s: %0d PREs to a row that had not served its opener", name, early_pres);
    if (acts_on_rank[0] - acts_before != 2)
      $fatal(1, "%s: %0d ACTs for two rows, expected 2", name, acts_on_rank[0] - acts_before);
    $display("%s: both served after %0d cycles with two ACTs", name, n);
    credit_random = 1;
  endtask

  // Two partial writes to rows of one bank that reads wait for, in a read batch that other reads
  // keep going. Both cross the batch, and each row must serve its opener's RMW read before a PRE
  // for the other write closes it.
  task automatic test_pre_before_crossing(int rcd, string name);
    qs_timing_cfg_t t;
    int x;
    int y;
    int acts_before;
    int n;
    t = tb_perf_timing();
    t.rcd = rcd;
    t.rp = 28;
    t.ras = 28;
    t.rc = 74;
    reset_all(t);
    cfg.sched.page_policy = PAGE_OPEN;
    credit_random = 0;
    keep_reads(0, 5, 0, 9, 4);
    repeat (20) begin
      @(negedge clk);
      keep_reads(0, 5, 0, 9, 4);
    end
    early_pres = 0;
    acts_before = acts_on_rank[0];
    x = insert(1, 0, 2, 3, 120, 1, CLS_NORMAL, 1);
    @(negedge clk);
    y = insert(1, 0, 2, 3, 121, 1, CLS_NORMAL, 1);
    n = 0;
    while (wq[x].valid || wq[y].valid) begin
      @(negedge clk);
      keep_reads(0, 5, 0, 9, 4);
      if (drain) $fatal(1, "%s: a drain started", name);
      if (++n > 600)
        $fatal(1, "%s: writes not served after 600 cycles, %0d ACTs and %0d early PREs", name,
               acts_on_rank[0] - acts_before, early_pres);
    end
    if (early_pres != 0) $fatal(1, "%s: %0d PREs to a row that had not served its opener", name, early_pres);
    $display("%s: both writes served after %0d cycles with %0d ACTs", name, n, acts_on_rank[0] - acts_before);
    credit_random = 1;
    wait_empty(name, 2000);
  endtask

  // A row opened for a read while a drain starts is closed for the writes of another row of its
  // bank. The read cannot issue in the drain, so the first write must not wait for it.
  task automatic test_drain_on_read_row();
    qs_timing_cfg_t t;
    int r;
    int acts_before;
    int wr_before;
    int n;
    t = tb_perf_timing();
    t.rcd = 27;
    t.rp = 28;
    t.ras = 28;
    t.rc = 74;
    reset_all(t);
    cfg.sched.page_policy = PAGE_OPEN;
    credit_random = 0;
    acts_before = acts_on_rank[0];
    r = insert(0, 0, 6, 2, 70);
    n = 0;
    while (acts_on_rank[0] == acts_before) begin
      @(negedge clk);
      if (++n > 200) $fatal(1, "drain on a read row: no ACT");
    end
    wr_before = served_wr;
    for (int i = 0; i < 50; i++) void'(insert(1, 0, 6, 2, 71));
    n = 0;
    while (served_wr == wr_before) begin
      @(negedge clk);
      if (++n > 150) $fatal(1, "drain on a read row: no WR within 150 cycles of the drain");
    end
    if (!rq[r].valid) $fatal(1, "drain on a read row: the drain waited for the read");
    $display("drain on a read row: first WR %0d cycles after the writes, before the read", n);
    n = 0;
    while (rq[r].valid || wq_count() != 0) begin
      @(negedge clk);
      if (++n > 4000) $fatal(1, "drain on a read row: %0d writes and the read left after 4000 cycles", wq_count());
    end
    credit_random = 1;
  endtask

  // Two rows of one bank with reads always queued to both, so a miss always waits for the bank.
  // Every streak between two ACTs is at most HIT_CAP CASes, and most reach it. The cap is
  // rewritten halfway and judged from the streaks that open a few cycles after the write.
  task automatic test_cap_in_flight(qs_timing_cfg_t t, int cap_first, int cap_second, string name);
    localparam int PHASE = 1500;
    localparam int SETTLE = 4;
    longint t_write;
    int over;
    int at_cap[2];
    int judged[2];
    int longest[2];
    reset_all(t);
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.sched.hit_cap = HIT_W'(cap_first);
    credit_random = 0;
    streak_bank = (0 * NUM_BG + 6) * NUM_BA + 1;
    streak_lens.delete();
    streak_starts.delete();
    streak_len = 0;
    for (int i = 0; i < 2 * PHASE; i++) begin
      if (i == PHASE) begin
        cfg.sched.hit_cap = HIT_W'(cap_second);
        t_write = cycle;
      end
      keep_reads(0, 6, 1, 60, 16);
      keep_reads(0, 6, 1, 61, 16);
      @(negedge clk);
    end
    streak_bank = -1;
    over = 0;
    at_cap = '{0, 0};
    judged = '{0, 0};
    longest = '{0, 0};
    foreach (streak_lens[i]) begin
      int k;
      int cap;
      if (streak_starts[i] < t_write) k = 0;
      else if (streak_starts[i] >= t_write + SETTLE) k = 1;
      else continue;
      cap = (k == 0) ? cap_first : cap_second;
      judged[k]++;
      if (streak_lens[i] > longest[k]) longest[k] = streak_lens[i];
      if (streak_lens[i] > cap) over++;
      if (streak_lens[i] == cap) at_cap[k]++;
    end
    $display("METRIC %s streaks %0d longest %0d at cap %0d (cap %0d), then %0d longest %0d at cap %0d (cap %0d)", name,
             judged[0], longest[0], at_cap[0], cap_first, judged[1], longest[1], at_cap[1], cap_second);
    if (over != 0) $fatal(1, "%s: %0d streaks over the cap, longest %0d at cap %0d and %0d at cap %0d", name, over,
                          longest[0], cap_first, longest[1], cap_second);
    for (int k = 0; k < 2; k++) begin
      if (judged[k] < 20) $fatal(1, "%s: only %0d streaks judged in phase %0d", name, judged[k], k);
      if (2 * at_cap[k] < judged[k])
        $fatal(1, "%s: %0d of %0d streaks reach the cap in phase %0d", name, at_cap[k], judged[k], k);
    end
    cfg.sched.hit_cap = 16;
    wait_empty(name, 4000);
    credit_random = 1;
  endtask

  // stage-one pick order at full size
  // The model ranks a leaf by escalation, class HIGH, age tier and a bit set below the entry of
  // its group's last CAS (CAS winner) or last ACT (ACT winner), and gives a tie to the higher
  // index. Cases are placed with ip_run low, so nothing issues, and with bank 0 of every group
  // open on pick_row and banks 1 to 3 closed, so every leaf of a case is in a ready bank.

  // prio holds escalation, class HIGH and the two tier bits, highest first
  typedef struct {
    int index;
    int group;
    bit cas_leaf;
    int prio;
  } pick_leaf_t;

  localparam int PICK_SETTLE = 8;
  localparam int PICK_HOLD = 4;
  localparam int PICK_REPORT = 30;

  int last_cas_entry[NUM_BANK_GROUPS];
  int last_act_entry[NUM_BANK_GROUPS];
  int pick_row;
  bit pick_watch;
  int pick_mismatches;
  int pick_checks;
  int pick_winners;
  int pick_case_mismatches[string];

  // entries of the last CAS and ACT per group, from the issue record
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
        last_cas_entry[g] = -1;
        last_act_entry[g] = -1;
      end
    end else begin
      if (issue.cas_valid) last_cas_entry[int'(issue.cas_bank)/NUM_BA] = int'(issue.cas_entry);
      if (issue.act_valid) last_act_entry[int'(issue.act_bank)/NUM_BA] = int'(issue.act_entry);
      if (pick_watch && (issue.cas_valid || issue.act_valid))
        $fatal(1, "pick: seed %0d cycle %0d: a command issued while ip_run was low", seed, cycle);
    end
  end

  // ages well inside each tier
  function automatic int pick_age(int tier);
    case (tier)
      0: return 2;
      1: return 40;
      2: return 200;
      default: return 1000;
    endcase
  endfunction

  function automatic void pick_place(pick_leaf_t leaf);
    entry_t e;
    e = '{default: 0};
    e.valid = 1;
    e.cas_ok = 1;
    e.urgent = leaf.prio[3];
    e.cls = leaf.prio[2] ? CLS_HIGH : CLS_NORMAL;
    e.age = pick_age(leaf.prio & 3);
    e.src = leaf.index % NUM_PORTS;
    e.rank = leaf.group / NUM_BG;
    e.bg = leaf.group % NUM_BG;
    e.ba = leaf.cas_leaf ? 0 : 1 + leaf.index % (NUM_BA - 1);
    e.row = leaf.cas_leaf ? pick_row : 300 + leaf.index;
    e.col = leaf.index;
    e.born = cycle;
    rq[leaf.index] = e;
  endfunction

  function automatic bit pick_is_leaf(int i, int group, bit cas_leaf);
    int b;
    if (!rq[i].valid || !rq[i].cas_ok || rq[i].rank * NUM_BG + rq[i].bg != group) return 0;
    b = rq[i].rank * NUM_BG * NUM_BA + rq[i].bg * NUM_BA + rq[i].ba;
    return (bank_open[b] && open_row[b] == ROW_W'(rq[i].row)) == cas_leaf;
  endfunction

  function automatic int pick_key(int i, int last);
    return (int'(rq[i].urgent) << 4) | (int'(rq[i].cls == CLS_HIGH) << 3) | (age_tier(rq[i].age) << 1) |
        int'(i < last);
  endfunction

  function automatic int model_pick(int group, bit cas_leaf);
    int best;
    int best_key;
    int last;
    best = -1;
    best_key = -1;
    last = cas_leaf ? last_cas_entry[group] : last_act_entry[group];
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (pick_is_leaf(i, group, cas_leaf) && pick_key(i, last) >= best_key) begin
        best = i;
        best_key = pick_key(i, last);
      end
    end
    return best;
  endfunction

  // bank 0 of every group open on pick_row and ready for a RD, banks 1 to 3 closed and ready for an ACT
  function automatic bit pick_banks_ready();
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      for (int ba = 0; ba < NUM_BA; ba++) begin
        int b;
        b = g * NUM_BA + ba;
        if (ba == 0 && !(bank_open[b] && open_row[b] == ROW_W'(pick_row) && rd_rdy[b])) return 0;
        if (ba != 0 && !(!bank_open[b] && act_rdy[b])) return 0;
      end
    end
    return 1;
  endfunction

  function automatic void pick_report(string name, int group, string kind, int expected, bit seen_valid,
                                      int seen);
    pick_mismatches++;
    if (!pick_case_mismatches.exists(name)) pick_case_mismatches[name] = 0;
    pick_case_mismatches[name]++;
    if (pick_mismatches <= PICK_REPORT)
      $display("PICK MISMATCH %s: seed %0d cycle %0d group %0d %s winner expected %s, seen %s", name, seed, cycle,
               group, kind, expected < 0 ? "none" : $sformatf("entry %0d", expected),
               seen_valid ? $sformatf("entry %0d", seen) : "none");
  endfunction

  function automatic void pick_compare(string name);
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      int want;
      want = model_pick(g, 1);
      pick_checks++;
      pick_winners += int'(want >= 0);
      if (cas_win[g].valid != (want >= 0) || (want >= 0 && int'(cas_win[g].entry) != want))
        pick_report(name, g, "CAS", want, cas_win[g].valid, int'(cas_win[g].entry));
      want = model_pick(g, 0);
      pick_checks++;
      pick_winners += int'(want >= 0);
      if (act_win[g].valid != (want >= 0) || (want >= 0 && int'(act_win[g].entry) != want))
        pick_report(name, g, "ACT", want, act_win[g].valid, int'(act_win[g].entry));
    end
  endfunction

  function automatic bit pick_any_winner();
    for (int g = 0; g < NUM_BANK_GROUPS; g++) if (cas_win[g].valid || act_win[g].valid) return 1;
    return 0;
  endfunction

  // Entries leave the real queue only by their CAS, and a held record may name its entry for
  // three more cycles, so the table is emptied in two steps: first every entry stops taking
  // part (cas_ok clear) until no group shows a winner, then the entries are freed for a cycle.
  task automatic pick_retire(string name);
    int n;
    @(negedge clk);
    for (int i = 0; i < RQ_DEPTH; i++) rq[i].cas_ok = 0;
    n = 0;
    while (pick_any_winner()) begin
      @(negedge clk);
      if (++n > 40) $fatal(1, "pick %s: seed %0d cycle %0d: winners left 40 cycles after cas_ok cleared", name, seed,
                           cycle);
    end
    clear_queues();
    @(negedge clk);
  endtask

  // one case: the leaves replace the whole read table
  task automatic pick_case(string name, pick_leaf_t leaves[$]);
    int n;
    bit used[RQ_DEPTH];
    for (int i = 0; i < RQ_DEPTH; i++) used[i] = 0;
    foreach (leaves[k]) begin
      if (leaves[k].index < 0 || leaves[k].index >= RQ_DEPTH || used[leaves[k].index])
        $fatal(1, "pick %s: leaf index %0d placed twice or out of range", name, leaves[k].index);
      used[leaves[k].index] = 1;
    end
    pick_retire(name);
    foreach (leaves[k]) pick_place(leaves[k]);
    n = 0;
    while (drain || !pick_banks_ready()) begin
      @(negedge clk);
      if (++n > 200) $fatal(1, "pick %s: seed %0d cycle %0d: banks not ready or drain set", name, seed, cycle);
    end
    repeat (PICK_SETTLE) @(negedge clk);
    repeat (PICK_HOLD) begin
      @(negedge clk);
      pick_compare(name);
    end
  endtask

  // one entry per group at its pointer, served with ip_run high, leaves each group's last CAS and
  // last ACT on that entry and bank 0 open on the new row
  task automatic pick_set_pointers(int last[NUM_BANK_GROUPS], int row);
    int n;
    pick_retire("pointers");
    pick_watch = 0;
    pick_row = row;
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      pick_leaf_t leaf;
      leaf = '{index: last[g], group: g, cas_leaf: 1, prio: 0};
      pick_place(leaf);
    end
    ip_run = 1'b1;
    n = 0;
    while (rq_count() != 0) begin
      @(negedge clk);
      if (++n > 4000) $fatal(1, "pick: seed %0d cycle %0d: pointer entries not served", seed, cycle);
    end
    ip_run = 1'b0;
    repeat (8) @(negedge clk);
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      if (last_cas_entry[g] != last[g] || last_act_entry[g] != last[g])
        $fatal(1, "pick: seed %0d cycle %0d: group %0d took its last CAS at %0d and ACT at %0d, expected %0d", seed,
               cycle, g, last_cas_entry[g], last_act_entry[g], last[g]);
    end
    pick_watch = 1;
  endtask

  function automatic void pick_shuffle_groups(ref int order[NUM_BANK_GROUPS]);
    for (int g = 0; g < NUM_BANK_GROUPS; g++) order[g] = g;
    for (int g = NUM_BANK_GROUPS - 1; g > 0; g--) begin
      int k;
      int t;
      k = $urandom_range(g, 0);
      t = order[g];
      order[g] = order[k];
      order[k] = t;
    end
  endfunction

  // every pair of the 32 key levels (prio and rotation bit), equal levels included, one pair per
  // group and case. Group g owns entries 6g to 6g + 5 with its pointer at 6g + 3. The better
  // leaf sits at the lower index wherever the rotation bits allow, and the free entries of the
  // block take leaves of a lower prio than both.
  task automatic pick_key_pairs(bit cas_leaf);
    int pairs[$];
    int last[NUM_BANK_GROUPS];
    string name;
    name = cas_leaf ? "key pairs, CAS" : "key pairs, miss";
    for (int hi = 0; hi < 32; hi++) for (int lo = 0; lo <= hi; lo++) pairs.push_back(hi * 32 + lo);
    pairs.shuffle();
    for (int g = 0; g < NUM_BANK_GROUPS; g++) last[g] = 6 * g + 3;
    pick_set_pointers(last, pick_row + 1);
    while (pairs.size() > 0) begin
      pick_leaf_t leaves[$];
      for (int g = 0; g < NUM_BANK_GROUPS && pairs.size() > 0; g++) begin
        int hi;
        int lo;
        int base;
        int hi_at;
        int lo_at;
        bit taken[6];
        hi = pairs[0] / 32;
        lo = pairs[0] % 32;
        void'(pairs.pop_front());
        base = 6 * g;
        case ({hi[0], lo[0]})
          2'b11: begin hi_at = 0; lo_at = 2; end
          2'b00: begin hi_at = 3; lo_at = 5; end
          2'b10: begin hi_at = 1; lo_at = 3; end
          default: begin hi_at = 4; lo_at = 2; end
        endcase
        leaves.push_back('{index: base + hi_at, group: g, cas_leaf: cas_leaf, prio: hi / 2});
        leaves.push_back('{index: base + lo_at, group: g, cas_leaf: cas_leaf, prio: lo / 2});
        taken = '{default: 0};
        taken[hi_at] = 1;
        taken[lo_at] = 1;
        if (lo / 2 > 0) begin
          for (int k = 0; k < 6; k++) begin
            if (!taken[k]) leaves.push_back('{index: base + k, group: g, cas_leaf: cas_leaf,
                                                prio: $urandom_range(lo / 2 - 1, 0)});
          end
        end
      end
      pick_case(name, leaves);
    end
  endtask

  // pointers at both ends of the table, in the middle and at both ends of a segment of eight
  localparam int PICK_EDGE_LAST[NUM_BANK_GROUPS] = '{0, 95, 44, 40, 47, 16, 23, 60, 8, 87, 52, 30, 70, 76, 3, 84};

  // three leaves of one prio around each pointer, the same index sets on every seed
  function automatic void pick_edge_set(int last, ref int set[$]);
    case (last)
      0: set = '{0, 1, 92};
      95: set = '{95, 94, 5};
      44: set = '{43, 44, 45};
      40: set = '{39, 40, 42};
      47: set = '{46, 47, 57};
      16: set = '{15, 16, 18};
      23: set = '{22, 23, 24};
      60: set = '{60, 61, 62};
      8: set = '{7, 8, 9};
      87: set = '{87, 88, 89};
      52: set = '{52, 53};
      30: set = '{29, 30, 31};
      70: set = '{69, 70, 71};
      76: set = '{75, 76, 78};
      3: set = '{2, 3, 6};
      default: set = '{84, 85, 86};
    endcase
  endfunction

  task automatic pick_edges(int row);
    int order[NUM_BANK_GROUPS];
    int last[NUM_BANK_GROUPS];
    int at_zero;
    int at_top;
    int at_middle;
    pick_shuffle_groups(order);
    for (int g = 0; g < NUM_BANK_GROUPS; g++) last[order[g]] = PICK_EDGE_LAST[g];
    at_zero = order[0];
    at_top = order[1];
    at_middle = order[2];
    pick_set_pointers(last, row);

    // directed ties around every pointer, for both trees
    for (int kind = 0; kind < 2; kind++) begin
      pick_leaf_t leaves[$];
      for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
        int set[$];
        int prio;
        pick_edge_set(last[g], set);
        prio = $urandom_range(15, 0);
        foreach (set[k]) leaves.push_back('{index: set[k], group: g, cas_leaf: kind == 0, prio: prio});
      end
      pick_case(kind == 0 ? "rotation ties, CAS" : "rotation ties, miss", leaves);
    end

    // random ties near the pointers and at the segment ends, sometimes one prio level apart
    for (int c = 0; c < 12; c++) begin
      pick_leaf_t leaves[$];
      bit used[RQ_DEPTH];
      for (int i = 0; i < RQ_DEPTH; i++) used[i] = 0;
      pick_shuffle_groups(order);
      for (int k = 0; k < NUM_BANK_GROUPS; k++) begin
        int g;
        int near[$];
        int want;
        int prio;
        g = order[k];
        near = '{last[g] - 2, last[g] - 1, last[g], last[g] + 1, last[g] + 2, 8 * (last[g] / 8) - 1,
                 8 * (last[g] / 8), 8 * (last[g] / 8) + 7, 8 * (last[g] / 8) + 8, 0, RQ_DEPTH - 1};
        near.shuffle();
        want = $urandom_range(4, 2);
        prio = $urandom_range(15, 0);
        foreach (near[n]) begin
          if (want > 0 && near[n] >= 0 && near[n] < RQ_DEPTH && !used[near[n]]) begin
            used[near[n]] = 1;
            want--;
            leaves.push_back('{index: near[n], group: g, cas_leaf: c % 2 == 0,
                               prio: ($urandom_range(3, 0) == 0 && prio > 0) ? prio - 1 : prio});
          end
        end
      end
      pick_case(c % 2 == 0 ? "rotation near the pointer, CAS" : "rotation near the pointer, miss", leaves);
    end

    // a single leaf at each end of the table, in the groups with the pointer at 0, at the top
    // and in a segment
    for (int kind = 0; kind < 2; kind++) begin
      int groups[3];
      groups = '{at_zero, at_top, at_middle};
      foreach (groups[k]) begin
        pick_leaf_t leaves[$];
        leaves.push_back('{index: 0, group: groups[k], cas_leaf: kind == 0, prio: $urandom_range(15, 0)});
        pick_case(kind == 0 ? "single leaf 0, CAS" : "single leaf 0, miss", leaves);
        leaves.delete();
        leaves.push_back('{index: RQ_DEPTH - 1, group: groups[k], cas_leaf: kind == 0, prio: $urandom_range(15, 0)});
        pick_case(kind == 0 ? "single leaf 95, CAS" : "single leaf 95, miss", leaves);
      end
    end

    // all 96 leaves in one group, one prio and then random prios
    for (int kind = 0; kind < 2; kind++) begin
      int groups[3];
      groups = '{at_zero, at_top, at_middle};
      foreach (groups[k]) begin
        pick_leaf_t leaves[$];
        int prio;
        prio = $urandom_range(15, 0);
        for (int i = 0; i < RQ_DEPTH; i++) leaves.push_back('{index: i, group: groups[k], cas_leaf: kind == 0, prio: prio});
        pick_case(kind == 0 ? "96 leaves of one prio, CAS" : "96 leaves of one prio, miss", leaves);
        leaves.delete();
        for (int i = 0; i < RQ_DEPTH; i++)
          leaves.push_back('{index: i, group: groups[k], cas_leaf: kind == 0, prio: $urandom_range(15, 0)});
        pick_case(kind == 0 ? "96 leaves of random prio, CAS" : "96 leaves of random prio, miss", leaves);
      end
    end

    // all 96 leaves over every group, both trees
    for (int c = 0; c < 2; c++) begin
      pick_leaf_t leaves[$];
      for (int i = 0; i < RQ_DEPTH; i++)
        leaves.push_back('{index: i, group: $urandom_range(NUM_BANK_GROUPS - 1, 0), cas_leaf: $urandom_range(1, 0) == 1,
                           prio: $urandom_range(15, 0)});
      pick_case("96 leaves over every group", leaves);
    end
  endtask

  task automatic test_pick_full();
    longint start;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.sched.hit_cap = 0;
    credit_random = 0;
    pick_mismatches = 0;
    pick_checks = 0;
    pick_winners = 0;
    pick_case_mismatches.delete();
    pick_row = 10;
    start = cycle;
    pick_key_pairs(1);
    pick_key_pairs(0);
    pick_edges(20);
    pick_edges(21);
    pick_retire("end");
    pick_watch = 0;
    ip_run = 1'b1;
    cfg.sched.hit_cap = 16;
    credit_random = 1;
    $display("METRIC pick_full checks %0d with_winner %0d mismatches %0d cycles %0d", pick_checks, pick_winners,
             pick_mismatches, cycle - start);
    foreach (pick_case_mismatches[name]) $display("PICK MISMATCHES %s: %0d", name, pick_case_mismatches[name]);
    if (pick_winners < 4000) $fatal(1, "pick: seed %0d: only %0d checks expected a winner", seed, pick_winners);
    if (pick_mismatches != 0)
      $fatal(1, "pick: seed %0d: %0d of %0d winner checks differ from the order model", seed, pick_mismatches,
             pick_checks);
  endtask

  // the hold ends with the opener's CAS, and a soft-closed bank then closes
  task automatic check_opener_ends(string name);
    if (opener_soft_cases == 0) $fatal(1, "%s: the case is not reached, no opener CAS under a soft close", name);
    if (opener_late_holds != 0 || opener_extra_cas != 0 || opener_slow_closes != 0)
      $fatal(1, "%s: after an opener's CAS, %0d holds still on two cycles later, %0d soft banks with two more CASes, %0d soft banks still open after %0d cycles",
             name, opener_late_holds, opener_extra_cas, opener_slow_closes, OPENER_CLOSE_BOUND);
    $display("%s: %0d opener CASes under a soft close, closed at most %0d cycles later", name, opener_soft_cases,
             opener_close_worst);
  endtask

  // Every ACT needs a blocking RFM. The RFM closes its banks softly, so each row serves the
  // read it was opened for before it closes, and all eight reads are served. With early_pre the
  // PRE and PREab of a bank are legal before the RD of its new row (tRCD 27, tRAS 28 nCK).
  task automatic test_rfm_each_act(bit same_bank, qs_page_policy_e policy, string name, bit early_pre = 0);
    qs_timing_cfg_t t;
    int acts_before;
    int n;
    t = tb_perf_timing();
    t.rfmab = 160;
    t.rfmsb = 64;
    if (early_pre) begin
      t.rcd = 27;
      t.rp = 28;
      t.ras = 28;
      t.rc = 74;
    end
    reset_all(t);
    cfg.sched.page_policy = policy;
    cfg.rh.ref_mode = same_bank ? REF_2X_SB : REF_1X_AB;
    dram_cfg.ref_mode = cfg.rh.ref_mode;
    credit_random = 0;
    early_pres = 0;
    early_preabs = 0;
    opener_watch_clear();
    acts_before = acts_on_rank[0] + acts_on_rank[1];
    rfm_need = '0;
    rfm_sb = same_bank;
    rfm_issued = 0;
    soft_kept = 0;
    rfm_model = 1;
    @(negedge clk);
    for (int i = 0; i < 8; i++) begin
      void'(insert(0, $urandom_range(1, 0), $urandom_range(NUM_BG - 1, 0), $urandom_range(NUM_BA - 1, 0),
                   $urandom_range(4095, 0)));
    end
    n = 0;
    while (rq_count() != 0) begin
      @(negedge clk);
      if (++n > 3000)
        $fatal(1, "%s: %0d of 8 reads not served after 3000 cycles, %0d ACTs and %0d RFMs", name, rq_count(),
               acts_on_rank[0] + acts_on_rank[1] - acts_before, rfm_issued);
    end
    if (early_pres != 0 || early_preabs != 0)
      $fatal(1, "%s: %0d PREs and %0d PREab closes of rows that had not served their opener", name, early_pres,
             early_preabs);
    while (rfm_need != '0 || rh_maint.valid) begin
      @(negedge clk);
      if (++n > 4000) $fatal(1, "%s: RFMs still owed after the reads", name);
    end
    if (rfm_issued == 0 || soft_kept == 0)
      $fatal(1, "%s: the case is not reached, %0d RFMs and %0d cycles with a soft close on a held row", name,
             rfm_issued, soft_kept);
    check_opener_ends(name);
    $display("%s: 8 reads served with %0d ACTs, %0d RFMs in %0d cycles, %0d cycles with a held row under a soft close",
             name, acts_on_rank[0] + acts_on_rank[1] - acts_before, rfm_issued, n, soft_kept);
    rfm_model = 0;
    rh_act_block = '0;
    cfg.rh.ref_mode = REF_1X_AB;
    dram_cfg.ref_mode = REF_1X_AB;
    credit_random = 1;
  endtask

  // A write flood on rank 1 keeps the write queue close to full, so each high-class read on rank 0
  // gets read batches of a few cycles between forced drains. Every ACT to rank 0 needs a
  // blocking RFM. The read's RD becomes legal only in the drain after its ACT, where the RFM of
  // that ACT closes the rank. The read must still be served, and its row must serve it first.
  // With bank_writes 1 every ACT of the read is followed by a write to another row of its bank,
  // and the RFM is asked for 16 cycles after the ACT, later than the PRE for that write becomes
  // legal in the drain. With bank_writes 2 the write goes to another column of the read's row,
  // so it is a row hit of the drain before the read can cross. With bank_writes 3 an escalated
  // read that a write waits on is kept queued to an open row of another bank of rank 0, so it
  // wins the crossing pick but cannot issue while its bank is under the soft close.
  task automatic test_rfm_drain_opener(bit same_bank, int bank_writes, string name);
    localparam int BOUND = 3000;
    localparam int READS = 8;
    qs_timing_cfg_t t;
    int r;
    int row;
    int n;
    int worst;
    int acts_before;
    int rfms_before;
    int wr_before;
    int batches;
    int batch_len;
    int batch_max;
    int crossed;
    int soft_cycles;
    int exposed;
    int bank_rows;
    bit rd_in_drain;
    bit drain_seen;
    t = tb_perf_timing();
    t.rfmab = 64;
    t.rfmsb = 64;
    reset_all(t);
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.rh.ref_mode = same_bank ? REF_2X_SB : REF_1X_AB;
    dram_cfg.ref_mode = cfg.rh.ref_mode;
    credit_random = 0;

    // open one row per group of rank 1 for the writes, and one of rank 0 for the escalated reads
    for (int g = 0; g < NUM_BG; g++) void'(insert(0, 1, g, 0, 9));
    if (bank_writes == 3) void'(insert(0, 0, 5, 0, 77));
    wait_empty("rfm drain opener warm-up", 2000);

    early_pres = 0;
    early_preabs = 0;
    opener_watch_clear();
    rfm_need = '0;
    rfm_sb = same_bank;
    rfm_ranks = 2'b01;
    rfm_issued = 0;
    rfm_lag = (bank_writes == 1) ? 16 : 0;
    rfm_model = 1;
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      while (insert(1, 1, $urandom_range(NUM_BG - 1, 0), 0, 9) >= 0) begin
      end
    end

    // one high-class read at a time, each to a new row of bank 9 (rank 0, group 2, bank 1)
    acts_before = acts_on_rank[0];
    rfms_before = rfm_issued;
    wr_before = served_wr;
    batches = 0;
    batch_len = 0;
    batch_max = 0;
    crossed = 0;
    soft_cycles = 0;
    exposed = 0;
    bank_rows = 0;
    worst = 0;
    drain_seen = drain;
    for (int k = 0; k < READS; k++) begin
      row = 300 + k;
      r = insert(0, 0, 2, 1, row, 0, CLS_HIGH);
      rd_in_drain = 0;
      n = 0;
      while (rq[r].valid) begin
        @(negedge clk);
        if (issue.soft_close[9] && row_held[9] && bank_open[9] && open_row[9] == ROW_W'(row)) soft_cycles++;
        if (drain && bank_open[9] && open_row[9] == ROW_W'(row) && row_unserved[9] && pre_rdy[9] && wq_on_bank(0, 2, 1))
          exposed++;
        if (bank_writes == 3) keep_dep_read(0, 5, 0, 77);
        if (bank_writes inside {1, 2} && rh_act.valid && qs_bank_index(rh_act.bank) == 9 &&
            rh_act.row == ROW_W'(row)) begin
          void'(insert(1, 0, 2, 1, (bank_writes == 1) ? 400 + bank_rows : row));
          bank_rows = (bank_rows + 1) % 8;
        end
        if (drain && slots[SLOT_CAS].valid && slots[SLOT_CAS].cmd == CMD_RD && slots[SLOT_CAS].rank == 1'b0 &&
            slots[SLOT_CAS].bg == 3'd2 && slots[SLOT_CAS].ba == 2'd1 && slots[SLOT_CAS].row == ROW_W'(row))
          rd_in_drain = 1;
        while (insert(1, 1, $urandom_range(NUM_BG - 1, 0), 0, 9) >= 0) begin
        end
        if (!drain) batch_len++;
        if (drain && !drain_seen) begin
          batches++;
          if (batch_len > batch_max) batch_max = batch_len;
          batch_len = 0;
        end
        drain_seen = drain;
        if (++n > BOUND)
          $fatal(1, "%s: read %0d not served after %0d cycles, %0d ACTs and %0d RFMs to rank 0, %0d WRs, %0d read batches of at most %0d cycles",
                 name, k + 1, BOUND, acts_on_rank[0] - acts_before, rfm_issued - rfms_before, served_wr - wr_before,
                 batches, batch_max);
      end
      crossed += rd_in_drain;
      if (n > worst) worst = n;
      repeat ($urandom_range(40, 10)) begin
        @(negedge clk);
        while (insert(1, 1, $urandom_range(NUM_BG - 1, 0), 0, 9) >= 0) begin
        end
      end
    end
    if (early_pres != 0 || early_preabs != 0)
      $fatal(1, "%s: %0d PREs and %0d PREab closes of rows that had not served their opener", name, early_pres,
             early_preabs);
    // the write case is reached when an unserved read row sits in a drain with the write's PRE legal
    check_opener_ends(name);
    if (batches == 0 || soft_cycles == 0 || (bank_writes == 1 ? exposed == 0 : crossed == 0))
      $fatal(1, "%s: the case is not reached, %0d read batches, %0d cycles of a soft close on a read's row, %0d RDs in a drain, %0d drain cycles with a read row exposed to a write's PRE",
             name, batches, soft_cycles, crossed, exposed);
    $display("%s: %0d reads served, worst %0d cycles, %0d of them in a drain, %0d ACTs and %0d RFMs to rank 0, %0d cycles of a soft close on a read's row, %0d drain cycles with a read row exposed to a write's PRE, %0d WRs and %0d read batches of at most %0d cycles meanwhile",
             name, READS, worst, crossed, acts_on_rank[0] - acts_before, rfm_issued - rfms_before, soft_cycles, exposed,
             served_wr - wr_before, batches, batch_max);
    n = 0;
    while (rfm_need != '0 || rh_maint.valid) begin
      @(negedge clk);
      if (++n > 2000) $fatal(1, "%s: RFMs still owed after the reads", name);
    end
    rfm_model = 0;
    rfm_ranks = '1;
    rfm_lag = 0;
    rh_act_block = '0;
    wait_empty(name, 6000);
    cfg.rh.ref_mode = REF_1X_AB;
    dram_cfg.ref_mode = REF_1X_AB;
    credit_random = 1;
  endtask

  // The eight REFsb targets of two ranks fall urgent together while every bank is open, and the
  // refresh unit offers them one at a time, the highest bank index first. Every target closes at
  // once, so all 64 banks close at one PRE a cycle instead of one close-out after the other, and
  // the offered target's banks close ahead of the others.
  task automatic test_parallel_closeouts();
    localparam int CLOSE_BOUND = NUM_BANKS + 16;
    localparam int FIRST_BOUND = 2 * NUM_BG + 12;
    int n;
    int closed_at;
    int first_at;
    int target;
    int rank;
    int index;
    reset_all(tb_perf_timing());
    cfg.sched.page_policy = PAGE_OPEN;
    cfg.rh.ref_mode = REF_2X_SB;
    dram_cfg.ref_mode = REF_2X_SB;
    credit_random = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      void'(insert(0, b / (NUM_BG * NUM_BA), (b / NUM_BA) % NUM_BG, b % NUM_BA, 40 + b));
    end
    wait_empty("parallel close-outs warm-up", 4000);
    repeat (4) @(negedge clk);
    if (bank_open != '1) $fatal(1, "parallel close-outs: only %0d banks open", $countones(bank_open));
    rh_close = '1;
    rh_urgent = 1'b1;
    rh_act_block = '1;
    n = 0;
    closed_at = -1;
    first_at = -1;
    target = 0;
    while (target < NUM_RANKS * NUM_BA) begin
      rank = target / NUM_BA;
      index = NUM_BA - 1 - target % NUM_BA;
      if (rh_ack && rh_maint.valid) begin
        for (int g = 0; g < NUM_BG; g++) begin
          rh_close[(rank * NUM_BG + g) * NUM_BA + index] = 1'b0;
          rh_act_block[(rank * NUM_BG + g) * NUM_BA + index] = 1'b0;
        end
        if (first_at < 0) first_at = n;
        target++;
      end else if (!rh_maint.valid) begin
        rh_maint = '0;
        rh_maint.valid = 1'b1;
        rh_maint.urgent = 1'b1;
        rh_maint.cmd = CMD_REFSB;
        rh_maint.rank = RANK_W'(rank);
        rh_maint.ba = BA_W'(index);
      end
      @(negedge clk);
      n++;
      if (closed_at < 0 && bank_open == '0) closed_at = n;
      if (n > 2000) $fatal(1, "parallel close-outs: %0d of 8 REFsb after 2000 cycles", target);
    end
    rh_urgent = 1'b0;
    if (closed_at < 0 || closed_at > CLOSE_BOUND)
      $fatal(1, "parallel close-outs: all banks closed after %0d cycles, bound %0d", closed_at, CLOSE_BOUND);
    if (first_at > FIRST_BOUND)
      $fatal(1, "parallel close-outs: the first REFsb acknowledged after %0d cycles, bound %0d", first_at, FIRST_BOUND);
    $display("METRIC parallel_closeouts first_refsb %0d all_closed %0d last_refsb %0d", first_at, closed_at, n);
    cfg.rh.ref_mode = REF_1X_AB;
    dram_cfg.ref_mode = REF_1X_AB;
    credit_random = 1;
  endtask

  // An init command other than an exit waits while urgent refreshes go, also in the cycles
  // between an acknowledge and the next urgent request. An urgent target that offers nothing,
  // as a powered-down rank does, holds nothing back, and neither do blocking RFMs of another rank.
  task automatic test_init_waits_for_urgent();
    int n;
    int refs_before;
    reset_all(tb_perf_timing());
    @(negedge clk);
    rh_urgent = 1'b1;
    for (int b = NUM_BG * NUM_BA; b < NUM_BANKS; b++) rh_close[b] = 1'b1;
    ip_maint = '0;
    ip_maint.valid = 1'b1;
    ip_maint.cmd = CMD_MRW;
    ip_maint.rank = '0;
    ip_maint.mr_addr = 8'd13;
    refs_before = cmd_count(CMD_REFAB);
    repeat (150) begin
      if (!rh_maint.valid) begin
        rh_maint = '0;
        rh_maint.valid = 1'b1;
        rh_maint.urgent = 1'b1;
        rh_maint.cmd = CMD_REFAB;
        rh_maint.rank = 1'b1;
      end
      @(negedge clk);
      if (!ip_maint.valid) $fatal(1, "init waits: MRW issued while urgent refreshes were offered");
    end
    if (cmd_count(CMD_REFAB) - refs_before < 2) $fatal(1, "init waits: %0d REFabs, the case is not reached",
                                                       cmd_count(CMD_REFAB) - refs_before);
    rh_maint.valid = 1'b0;
    n = 0;
    while (ip_maint.valid) begin
      @(negedge clk);
      if (++n > 20) $fatal(1, "init waits: MRW held by an urgent target that offers nothing");
    end
    $display("init waits: MRW held over %0d urgent REFabs, then issued %0d cycles after the offers stopped",
             cmd_count(CMD_REFAB) - refs_before, n);

    @(negedge clk);
    ip_maint.valid = 1'b1;
    ip_maint.rank = 1'b1;
    n = 0;
    while (ip_maint.valid) begin
      if (!rh_maint.valid && !rh_ack) begin
        rh_maint = '0;
        rh_maint.valid = 1'b1;
        rh_maint.urgent = 1'b1;
        rh_maint.cmd = CMD_RFMAB;
        rh_maint.rank = '0;
      end
      @(negedge clk);
      // an urgent RFM still wins the choice, so the MRW goes in a gap between two of them
      if (++n > 400) $fatal(1, "init waits: MRW held by blocking RFMs while a powered-down rank is urgent");
    end
    n = 0;
    while (rh_maint.valid) begin
      @(negedge clk);
      if (++n > 400) $fatal(1, "init waits: the last RFMab not issued");
    end
    rh_urgent = 1'b0;
    rh_close = '0;
    $display("init waits: MRW issued between blocking RFMs while the other rank is urgent");
  endtask

  initial begin
    qs_timing_cfg_t short_set;
    qs_timing_cfg_t ccd8_set;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    max_wait = 0;
    cfg = '0;
    cfg.rank2 = 1'b1;
    cfg.density = DENS_16GB;
    cfg.rh.ref_mode = REF_1X_AB;
    cfg.sched.wq_high = 48;
    cfg.sched.wq_low = 16;
    cfg.sched.min_batch = 8;
    cfg.sched.hit_cap = 16;
    cfg.sched.rank_switch_limit = 4;
    rd_entry = '0;
    wr_entry = '0;
    credit_ok = 1'b1;
    rh_maint = '0;
    ip_maint = '0;
    rh_act_block = '0;
    rh_close = '0;
    rh_urgent = 1'b0;
    rfm_model = 0;
    rfm_issued = 0;
    ip_run = 1'b0;
    rst_n = 1'b0;
    dfi_reset_n = 1'b0;
    dfi_init_start = 1'b0;
    dram_cfg = tb_default_dram_cfg(tb_perf_timing());
    credit_random = 1;
    credit_hold = 0;
    turn_events = 0;
    watch_banks = '0;
    watch_acts = 0;
    idle_watch = 0;
    idle_rank = 0;
    idle_bg = 0;
    idle_ba = 0;
    idle_pres = 0;
    early_pres = 0;
    streak_bank = -1;

    short_set = tb_perf_timing();
    short_set.rtp = 2;
    short_set.rcd = 3;
    ccd8_set = tb_perf_timing();
    ccd8_set.ccd_l = 8;

    gap_group = -1;
    test_pick_full();
    test_miss_beside_hits();
    test_one_bank_hits();
    test_ccd_l_odd(1'b0);
    test_ccd_l_odd(1'b1);
    test_refresh_in_streak(tb_perf_timing(), "refresh in streak");
    test_refresh_in_streak(short_set, "refresh in streak, small tRTP");
    test_spread_hits();
    test_spread_two_ranks();
    test_hit_cap();
    test_write_drain();
    test_high_cut();
    test_refsb_urgent();
    test_adaptive_race();
    test_idle_refresh();
    test_idle_bank_open();
    test_pick_order();
    test_turn_billing();
    test_hi_work_hint();
    test_urgent_turns();
    test_flood_cut();
    test_uncapped_urgent_miss();
    for (int ras = 28; ras <= 31; ras++) begin
      test_pre_before_cas(ras, PAGE_OPEN, 0, 0, 0, $sformatf("pre before rd, tRAS %0d", ras));
    end
    test_pre_before_cas(28, PAGE_CLOSED, 0, 0, 0, "pre before rd, closed page");
    test_pre_before_cas(28, PAGE_ADAPTIVE, 0, 0, 0, "pre before rd, adaptive page");
    test_pre_before_cas(28, PAGE_OPEN, 0, 1, 0, "pre before rd, escalated miss");
    test_pre_before_cas(28, PAGE_OPEN, 1, 0, 0, "pre before wr");
    test_pre_before_cas(28, PAGE_OPEN, 0, 0, 60, "pre before rd, credit held");
    test_pre_before_crossing(27, "pre before crossing rd, tRCD 27");
    test_pre_before_crossing(43, "pre before crossing rd, tRCD 43");
    test_drain_on_read_row();
    test_cap_in_flight(tb_perf_timing(), 6, 2, "cap in flight");
    test_cap_in_flight(tb_perf_timing(), 12, 5, "cap in flight 12 then 5");
    test_cap_in_flight(ccd8_set, 16, 1, "cap in flight, tCCD_L 8");
    test_rfm_each_act(1'b0, PAGE_OPEN, "RFMab after every ACT, open page");
    test_rfm_each_act(1'b0, PAGE_CLOSED, "RFMab after every ACT, closed page");
    test_rfm_each_act(1'b1, PAGE_OPEN, "RFMsb after every ACT, open page");
    test_rfm_each_act(1'b1, PAGE_ADAPTIVE, "RFMsb after every ACT, adaptive page");
    test_rfm_each_act(1'b0, PAGE_OPEN, "RFMab after every ACT, PREab legal before the RD", 1'b1);
    test_rfm_each_act(1'b1, PAGE_OPEN, "RFMsb after every ACT, PRE legal before the RD", 1'b1);
    test_rfm_drain_opener(1'b0, 0, "RFMab of a read opened before a drain");
    test_rfm_drain_opener(1'b1, 0, "RFMsb of a read opened before a drain");
    test_rfm_drain_opener(1'b0, 1, "RFMab of a read opened before a drain, writes to its bank");
    test_rfm_drain_opener(1'b1, 2, "RFMsb of a read opened before a drain, writes to its row");
    test_rfm_drain_opener(1'b0, 3, "RFMab of a read opened before a drain, escalated crossing read on another bank");
    test_parallel_closeouts();
    test_init_waits_for_urgent();
    test_random(6000);

    $display("TEST PASSED");
    $finish;
  end

endmodule
