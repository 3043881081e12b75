module tb_timing_engine;
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_tb_pkg::*;

  localparam int CYCLES_PER_SET = 12000;
  localparam int WATCHDOG = 200000;
  localparam int BANKS_PER_RANK = NUM_BG * NUM_BA;

  logic clk;
  logic rst_n;
  qs_cfg_t cfg;
  qs_dfi_cmd_t [TE_NUM_REQ-1:0] req;
  logic [TE_NUM_REQ-1:0] placed;
  logic [NUM_BANKS-1:0] act_rdy;
  logic [NUM_BANKS-1:0] rd_rdy;
  logic [NUM_BANKS-1:0] wr_rdy;
  logic [NUM_BANKS-1:0] pre_rdy;
  qs_dfi_cmd_t [NUM_SLOTS-1:0] slots;
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] open_row;
  logic all_idle;

  qs_timing_engine u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .sch_te_req     (req),
      .te_sch_placed  (placed),
      .te_sch_act_rdy (act_rdy),
      .te_sch_rd_rdy  (rd_rdy),
      .te_sch_wr_rdy  (wr_rdy),
      .te_sch_pre_rdy (pre_rdy),
      .te_phy_slots   (slots),
      .te_cq_bank_open(bank_open),
      .te_cq_open_row (open_row),
      .te_all_idle    (all_idle)
  );

  tb_te_ref u_ref (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .req    (req),
      .placed (placed),
      .act_rdy(act_rdy),
      .rd_rdy (rd_rdy),
      .wr_rdy (wr_rdy),
      .pre_rdy(pre_rdy),
      .slots  (slots)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // driver shadow of the bank table
  bit shadow_open[NUM_BANKS];
  int shadow_row[NUM_BANKS];
  bit shadow_pd[NUM_RANKS];
  bit shadow_sr[NUM_RANKS];
  qs_dfi_cmd_t expect_q[$];
  int placed_count[TE_NUM_REQ];
  int offered_count[TE_NUM_REQ];
  int junk;
  int phase_rank;
  int phase_ba;
  int phase_wait;
  qs_cmd_e phase_cmd;
  bit phase_on;
  int seed;
  int cycle;
  bit running;
  int maint_pct;
  int group_pct;

  function automatic int pct();
    return $urandom_range(99, 0);
  endfunction

  function automatic qs_dfi_cmd_t cmd_at(qs_cmd_e kind, int b);
    qs_dfi_cmd_t c;
    c = '0;
    c.valid = 1'b1;
    c.cmd = kind;
    c.rank = RANK_W'(b / BANKS_PER_RANK);
    c.bg = BG_W'((b / NUM_BA) % NUM_BG);
    c.ba = BA_W'(b % NUM_BA);
    return c;
  endfunction

  // pick a bank that is open (want_open) or closed, at random
  function automatic int pick_bank(bit want_open);
    int start;
    start = $urandom_range(NUM_BANKS - 1, 0);
    for (int i = 0; i < NUM_BANKS; i++) begin
      int b;
      b = (start + i) % NUM_BANKS;
      if (shadow_open[b] == want_open && !shadow_pd[b/BANKS_PER_RANK] && !shadow_sr[b/BANKS_PER_RANK]) return b;
    end
    return start;
  endfunction

  // a bank of the given group in the wanted state, else any bank in that state
  function automatic int pick_bank_in_group(bit want_open, int group);
    int start;
    start = $urandom_range(NUM_BA - 1, 0);
    for (int i = 0; i < NUM_BA; i++) begin
      int b;
      b = group * NUM_BA + (start + i) % NUM_BA;
      if (shadow_open[b] == want_open) return b;
    end
    return pick_bank(want_open);
  endfunction

  function automatic bit in_phase(int b);
    if (b / BANKS_PER_RANK != phase_rank) return 0;
    if (phase_cmd inside {CMD_REFSB, CMD_RFMSB}) return (b % NUM_BA) == phase_ba;
    return 1;
  endfunction

  function automatic void clear_shadow();
    phase_on = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      shadow_open[b] = 0;
      shadow_row[b] = 0;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      shadow_pd[r] = 0;
      shadow_sr[r] = 0;
    end
    expect_q.delete();
  endfunction

  task automatic drive();
    qs_dfi_cmd_t c;
    int b;
    int cas_group;
    req = '0;
    if (!running) return;
    cas_group = -1;

    // cas to an open row, now and then to a wrong row
    if (pct() < 70) begin
      b = pick_bank(1);
      c = cmd_at((pct() < 60) ? CMD_RD : CMD_WR, b);
      c.row = ROW_W'(shadow_row[b]);
      c.col = COL_W'($urandom);
      c.ap = (pct() < 20);
      if (pct() < 5) begin
        c.row = ROW_W'($urandom);
        junk++;
      end
      req[TE_REQ_CAS] = c;
      cas_group = b / NUM_BA;
    end

    // the act and pre picks often share the cas pick's bank group, now and then its bank
    if (pct() < 40) begin
      if (cas_group >= 0 && pct() < 3) b = cas_group * NUM_BA + int'(req[TE_REQ_CAS].ba);
      else if (cas_group >= 0 && pct() < group_pct) b = pick_bank_in_group(0, cas_group);
      else b = pick_bank(0);
      c = cmd_at(CMD_ACT, b);
      c.row = ROW_W'($urandom_range(7, 0));
      if (!(phase_on && in_phase(b))) req[TE_REQ_ACT] = c;
    end

    if (pct() < 25) begin
      if (req[TE_REQ_ACT].valid && pct() < 3) b = pick_bank_in_group(1, (b / NUM_BA));
      else if (cas_group >= 0 && pct() < group_pct) b = pick_bank_in_group(pct() < 95, cas_group);
      else b = pick_bank(pct() < 95);
      req[TE_REQ_PRE] = cmd_at(CMD_PRE, b);
    end

    if (pct() < maint_pct) begin
      qs_cmd_e kinds[13] = '{CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, CMD_PREAB, CMD_MRW,
                             CMD_MRR, CMD_MPC, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX, CMD_PREAB};
      b = $urandom_range(NUM_BANKS - 1, 0);
      c = cmd_at(kinds[$urandom_range(12, 0)], b);
      c.mr_addr = MR_ADDR_W'($urandom);
      c.mr_data = MR_DATA_W'($urandom);
      c.mpc_op = (pct() < 50) ? MPC_ZQCAL_START : MPC_ZQCAL_LATCH;
      req[TE_REQ_MAINT] = c;
    end
    // close a rank or bank index and refresh it
    if (!phase_on && pct() < 1) begin
      qs_cmd_e kinds[5] = '{CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_REFSB, CMD_RFMSB};
      phase_on = 1;
      phase_rank = cfg.rank2 ? $urandom_range(NUM_RANKS - 1, 0) : 0;
      phase_ba = $urandom_range(NUM_BA - 1, 0);
      phase_cmd = kinds[$urandom_range(4, 0)];
      phase_wait = 0;
    end
    if (phase_on) begin
      bit any_open;
      any_open = 0;
      for (int i = 0; i < NUM_BANKS; i++) begin
        if (in_phase(i) && shadow_open[i]) begin
          any_open = 1;
          b = i;
        end
      end
      if (any_open && phase_cmd inside {CMD_REFSB, CMD_RFMSB}) begin
        req[TE_REQ_PRE] = cmd_at(CMD_PRE, b);
      end else begin
        c = cmd_at(any_open ? CMD_PREAB : phase_cmd, phase_rank * BANKS_PER_RANK + phase_ba);
        req[TE_REQ_MAINT] = c;
      end
      phase_wait++;
      if (phase_wait > 2000) $fatal(1, "%s to rank %0d never placed", phase_cmd.name(), phase_rank);
    end

    // wake sleeping ranks soon
    for (int r = 0; r < NUM_RANKS; r++) begin
      if ((shadow_pd[r] || shadow_sr[r]) && pct() < 30) begin
        c = cmd_at(shadow_pd[r] ? CMD_PDX : CMD_SRX, r * BANKS_PER_RANK);
        req[TE_REQ_MAINT] = c;
      end
    end
  endtask

  // record what was placed and follow the bank state
  task automatic observe();
    for (int k = 0; k < TE_NUM_REQ; k++) begin
      int b;
      int r;
      if (req[k].valid) offered_count[k]++;
      if (!placed[k]) continue;
      if (!req[k].valid) $fatal(1, "placed without a request, position %0d", k);
      placed_count[k]++;
      if (phase_on && k == TE_REQ_MAINT && req[k].cmd == phase_cmd) phase_on = 0;
      expect_q.push_back(req[k]);
      b = req[k].rank * BANKS_PER_RANK + req[k].bg * NUM_BA + req[k].ba;
      r = req[k].rank;
      case (req[k].cmd)
        CMD_ACT: begin
          shadow_open[b] = 1;
          shadow_row[b] = req[k].row;
        end
        CMD_PRE: shadow_open[b] = 0;
        CMD_RD, CMD_WR: if (req[k].ap) shadow_open[b] = 0;
        CMD_PREAB: for (int i = 0; i < BANKS_PER_RANK; i++) shadow_open[r*BANKS_PER_RANK+i] = 0;
        CMD_PDE: shadow_pd[r] = 1;
        CMD_PDX: shadow_pd[r] = 0;
        CMD_SRE: shadow_sr[r] = 1;
        CMD_SRX: shadow_sr[r] = 0;
        default: ;
      endcase
    end
  endtask

  // what was placed last cycle is on the slots now, and nothing else
  task automatic check_slots();
    int valid_slots;
    valid_slots = 0;
    for (int s = 0; s < NUM_SLOTS; s++) if (slots[s].valid) valid_slots++;
    if (valid_slots != expect_q.size()) begin
      $fatal(1, "cycle %0d: %0d commands on the slots, %0d placed", cycle, valid_slots, expect_q.size());
    end
    foreach (expect_q[i]) begin
      bit hit;
      hit = 0;
      for (int s = 0; s < NUM_SLOTS; s++) if (slots[s] == expect_q[i]) hit = 1;
      if (!hit) $fatal(1, "cycle %0d: placed %s missing from the slots", cycle, expect_q[i].cmd.name());
    end
    expect_q.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_open[b] != shadow_open[b] || (bank_open[b] && open_row[b] != ROW_W'(shadow_row[b]))) begin
        $fatal(1, "cycle %0d: bank table differs at bank %0d", cycle, b);
      end
    end
  endtask

  task automatic run_set(string name, qs_timing_cfg_t timing, qs_ref_mode_e mode, int cycles,
                         int maint_rate, int group_rate);
    int start_placed[TE_NUM_REQ];
    maint_pct = maint_rate;
    group_pct = group_rate;
    cfg.timing = timing;
    cfg.rh.ref_mode = mode;
    rst_n = 1'b0;
    running = 0;
    clear_shadow();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int k = 0; k < TE_NUM_REQ; k++) start_placed[k] = placed_count[k];
    running = 1;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (i == cycles / 2) begin
        // reset in the middle of traffic, then issue in the first cycle after it
        #1 rst_n = 1'b0;
        clear_shadow();
        @(posedge clk);
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end
    running = 0;
    repeat (2) @(posedge clk);
    $display("set %-12s placed cas %0d act %0d pre %0d maint %0d", name,
             placed_count[0] - start_placed[0], placed_count[1] - start_placed[1],
             placed_count[2] - start_placed[2], placed_count[3] - start_placed[3]);
    for (int k = 0; k < TE_NUM_REQ; k++) begin
      if (placed_count[k] - start_placed[k] < 20) $fatal(1, "set %s: request %0d hardly ever placed", name, k);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_slots();
      observe();
    end
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog");
  end

  always @(negedge clk) begin
    if (rst_n) drive();
    else req = '0;
  end

  always @(posedge clk) begin
    if (u_ref.errors != 0) $fatal(1, "timing checker found %0d violations", u_ref.errors);
  end

  qs_cmd_e all_kinds[16] = '{CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREAB, CMD_REFAB, CMD_REFSB, CMD_RFMAB,
                             CMD_RFMSB, CMD_MRW, CMD_MRR, CMD_MPC, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX};

  initial begin
    qs_timing_cfg_t perf;
    qs_timing_cfg_t short_set;
    qs_timing_cfg_t ccd8;
    qs_timing_cfg_t rc2;
    qs_timing_cfg_t wide;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    junk = 0;
    running = 0;
    cfg = '0;
    cfg.rank2 = 1'b1;
    cfg.density = DENS_16GB;
    req = '0;
    rst_n = 1'b0;

    perf = tb_perf_timing();

    short_set = perf;
    short_set.rtp = 2;
    short_set.rcd = 3;
    short_set.rp = 4;
    short_set.ras = 6;
    short_set.rc = 10;
    short_set.wr = 4;

    ccd8 = perf;
    ccd8.ccd_l = 8;
    ccd8.rrd_l = 8;

    rc2 = perf;
    rc2.rc = 16;
    rc2.ras = 10;
    rc2.rp = 6;
    rc2.rcd = 6;
    rc2.faw = 16;
    rc2.rfc1 = 40;
    rc2.rfc2 = 30;
    rc2.rfcsb = 20;
    rc2.refsbrd = 9;
    rc2.rfmab = 40;
    rc2.rfmsb = 20;
    rc2.xs = 40;

    wide = perf;
    wide.faw = 64;
    wide.rtrs = 7;
    wide.rtw = 40;
    wide.wtr_s = 30;
    wide.ccd_s = 12;
    wide.rrd_s = 14;

    run_set("performance", perf, REF_1X_AB, CYCLES_PER_SET, 2, 20);
    run_set("small-rtp", short_set, REF_2X_SB, CYCLES_PER_SET, 2, 20);
    run_set("ccd_l-8", ccd8, REF_2X_AB, CYCLES_PER_SET, 2, 50);
    run_set("rc-2-cycles", rc2, REF_1X_AB, CYCLES_PER_SET, 2, 20);
    run_set("stretched", wide, REF_2X_SB, CYCLES_PER_SET, 2, 20);
    run_set("maintenance", rc2, REF_2X_SB, CYCLES_PER_SET, 25, 50);
    cfg.rank2 = 1'b0;
    run_set("one-rank", short_set, REF_1X_AB, CYCLES_PER_SET / 2, 10, 50);

    $display("commands: %p", u_ref.count_cmd);
    $display("cases: spill %0d group pair %0d bank veto %0d refresh veto %0d preab bound %0d mrr bound %0d",
             u_ref.count_spill, u_ref.count_group_pair, u_ref.count_bank_veto, u_ref.count_refresh_veto,
             u_ref.count_preab_bound, u_ref.count_mrr_bound);
    $display("cases: sleep refused %0d maintenance ahead of an earlier pick %0d pde bound %0d",
             u_ref.count_sleep_refused, u_ref.count_maint_early, u_ref.count_pde_bound);
    foreach (all_kinds[i]) begin
      if (!u_ref.count_cmd.exists(all_kinds[i])) $fatal(1, "%s never placed", all_kinds[i].name());
    end
    if (u_ref.count_spill == 0 || u_ref.count_group_pair == 0 || u_ref.count_bank_veto == 0 ||
        u_ref.count_refresh_veto == 0 || u_ref.count_preab_bound == 0 || u_ref.count_mrr_bound == 0 ||
        u_ref.count_sleep_refused == 0 || u_ref.count_maint_early == 0 || u_ref.count_pde_bound == 0) begin
      $fatal(1, "a placement case was never reached");
    end
    if (u_ref.count_hint_cycles < CYCLES_PER_SET) $fatal(1, "hints were hardly checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
