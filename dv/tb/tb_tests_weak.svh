  // weaknesses of the design turned into tests

  // REFsb with a short interval under open rows

  // lines of four consecutive columns of one row, as 1 KB bursts over both subchannels and every bank group
  task automatic open_row_stream(int port, int rows, int write_pct);
    while (!perf_stop) begin
      bit rank = 1'($urandom());
      bit [1:0] ba = 2'($urandom());
      int row = 64 + $urandom_range(rows - 1);
      int col = $urandom_range(123);
      for (int k = 0; k < 4 && !perf_stop; k++) begin
        tb_axi_txn t = new();
        bit [33:0] base = coord_line(1'b0, rank, 3'd0, ba, 18'(row), 7'(col + k));
        bit ok = 1'b1;
        t.is_write = ($urandom_range(99) < write_pct);
        t.id = 8'($urandom_range(3));
        t.addr = {base, 6'd0};
        t.len = 8'd15;
        t.size = 3'd6;
        t.burst = BURST_INCR;
        t.fill(cfg, 0);
        if (!t.is_write)
          for (int i = 0; i < 16; i++) begin
            bit [33:0] l = base + 34'(i);
            if (locks.wr_busy.exists(l)) ok = 1'b0;
            else if (!locks.is_ready(l)) preload_line(l, random_line_data());
          end
        if (!ok || (t.is_write ? !locks.can_write(t) : !locks.can_read(t))) begin
          @(posedge clk);
          continue;
        end
        while (masters[port].queued() >= 2 && !perf_stop) @(posedge clk);
        if (perf_stop) break;
        locks.take(t);
        masters[port].send(t);
      end
    end
  endtask

  task automatic refsb_short_phase(int rfcsb, int refsbrd, int cycles, string label);
    longint refsb_before[NUM_SC][NUM_RANKS][NUM_BA];
    int fewest = -1;
    cfg.timing = tb_perf_timing();
    cfg.timing.refi2 = 16'd800;
    cfg.timing.rfcsb = 12'(rfcsb);
    cfg.timing.refsbrd = 8'(refsbrd);
    cfg.timing.rfc2 = 12'd96;
    cfg.timing.xs = 12'd192;
    cfg.timing.rfmsb = 12'd64;
    cfg.ref_mode = REF_2X_SB;
    cfg.page_policy = PAGE_OPEN;
    cfg.rank2 = 1'b1;
    cfg.set_default_map();
    bring_up();
    dram_model(0).stats_clear();
    dram_model(1).stats_clear();
    start_watch();
    for (int s = 0; s < NUM_SC; s++)
      for (int r = 0; r < NUM_RANKS; r++)
        for (int i = 0; i < NUM_BA; i++) refsb_before[s][r][i] = watch_refsb[s][r][i];
    set_outstanding(8, 8);
    perf_stop = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        open_row_stream(port, 256, 30);
      join_none
    end
    repeat (cycles) @(posedge clk);
    perf_stop = 1;
    wait_all_idle(60000);
    for (int s = 0; s < NUM_SC; s++) begin
      tb_ddr5_device m = dram_model(s);
      string counts = "";
      for (int r = 0; r < NUM_RANKS; r++)
        for (int i = 0; i < NUM_BA; i++) begin
          int n = int'(watch_refsb[s][r][i] - refsb_before[s][r][i]);
          counts = {counts, $sformatf(" %0d", n)};
          if (fewest < 0 || n < fewest) fewest = n;
        end
      $display("METRIC refresh_refsb_short_trefi %s sc%0d tRFCsb %0d tREFI2 %0d credit max %0d min %0d limit %0d -%0d refsb%s acts %0d",
               label, s, rfcsb, cfg.timing.refi2, m.stat_max_credit, m.stat_min_credit, cfg.postpone_max,
               cfg.pullin_max, counts, watch_cmds[s][int'(CMD_ACT)]);
      if (m.stat_max_credit > longint'(cfg.postpone_max))
        note_fail($sformatf("refresh credit at most POSTPONE_MAX (%s sc%0d)", label, s),
                  $sformatf("every credit at most %0d (Interface specification, Refresh credit)", cfg.postpone_max),
                  $sformatf("%0d", m.stat_max_credit));
    end
    // every index of both ranks must be refreshed several times, or the case is not reached
    need_reached($sformatf("%s: REFsb to each rank and bank index", label), fewest, 8);
  endtask

  // tREFI2 of 800 nCK takes tXS 192 and tRFC2 96 to pass the self-refresh exit check of Registers (cause bit 14).
  // tRFCsb enters no start-time check except the nonzero one, so the first phase takes the 64 nCK of the stress set
  // and the second the shortest legal value, 1 nCK.
  task automatic test_refresh_refsb_short_trefi();
    max_cycles = 200000;
    refsb_short_phase(64, 16, 9000, "rfcsb64");
    refresh_check_on = 1'b0;
    apply_reset(4);
    clear_watch();
    refsb_short_phase(1, 1, 9000, "rfcsb1");
    end_checks();
  endtask

  // one port alone with random single lines at the reset QoS settings

  task automatic one_port_rand(int port, int write_pct);
    bit [33:0] mask = (34'd1 << (14 + 10)) - 1;
    while (!perf_stop) begin
      tb_axi_txn t;
      bit [33:0] line = 34'({$urandom(), $urandom()}) & mask;
      bit is_write = ($urandom_range(99) < write_pct);
      if (locks.wr_busy.exists(line)) begin
        @(posedge clk);
        continue;
      end
      if (!is_write && !locks.is_ready(line)) preload_line(line, random_line_data());
      t = line_txn(is_write, line, '1, 8'($urandom_range(7)));
      if (is_write ? !locks.can_write(t) : !locks.can_read(t)) begin
        @(posedge clk);
        continue;
      end
      while (masters[port].queued() >= 8 && !perf_stop) @(posedge clk);
      if (perf_stop) break;
      locks.take(t);
      masters[port].send(t);
    end
  endtask

  int weak_throttle_reads;
  int weak_throttle_seen;
  longint weak_throttle_first;
  bit weak_throttle_on;

  task automatic weak_throttle_watch(int port);
    weak_throttle_reads = 0;
    weak_throttle_seen = 0;
    weak_throttle_first = -1;
    while (weak_throttle_on) begin
      bit [31:0] status;
      apb_drv.read_ok(REG_QOS_STATUS, status);
      weak_throttle_reads++;
      if (status[port]) begin
        weak_throttle_seen++;
        if (weak_throttle_first < 0) weak_throttle_first = tb_cycle();
      end
      repeat (8) @(posedge clk);
    end
  endtask

  // The hammer bucket at the reset HAMMER_REFILL and ACT_COST (Interface specification, Hammer throttling) must not
  // throttle a port that hammers no row. Random rows over 128 banks give no RFM, so a run with one fails as not
  // having reached its case.
  task automatic one_port_test(string label, int write_pct, bit judge_util);
    bit [31:0] act_start, act_end;
    longint lines_start, rfm_start;
    real util[NUM_SC];
    real lines_per_cycle, acts_per_cycle;
    int warm = 2000;
    int window = 12000;
    max_cycles = 100000;
    bring_up();
    start_watch();
    masters[0].max_rd_out = 256;
    masters[0].max_wr_out = 64;
    perf_stop = 0;
    fork
      one_port_rand(0, write_pct);
    join_none
    repeat (warm) @(posedge clk);
    apb_drv.read_ok(REG_ACT_BILL0, act_start);
    lines_start = sb[0].rd_lines + sb[0].wr_lines;
    rfm_start = watch_total(CMD_RFMAB) + watch_total(CMD_RFMSB);
    u_sc0_mon.clear_counts();
    u_sc1_mon.clear_counts();
    window_on = 1'b1;
    weak_throttle_on = 1'b1;
    fork
      weak_throttle_watch(0);
    join_none
    repeat (window) @(posedge clk);
    window_on = 1'b0;
    weak_throttle_on = 1'b0;
    repeat (16) @(posedge clk);
    apb_drv.read_ok(REG_ACT_BILL0, act_end);
    util[0] = u_sc0_mon.utilization();
    util[1] = u_sc1_mon.utilization();
    lines_per_cycle = real'(sb[0].rd_lines + sb[0].wr_lines - lines_start) / real'(window);
    acts_per_cycle = real'(act_end - act_start) / real'(window + 16);
    perf_stop = 1;
    wait_all_idle(60000);
    for (int s = 0; s < NUM_SC; s++)
      $display("METRIC %s sc%0d %0.3f target %0.2f", label, s, util[s], 0.60);
    $display("METRIC %s p0 lines_per_cycle %0.3f acts_per_cycle %0.3f act_cost_per_cycle %0.3f refill_per_cycle %0.3f",
             label, lines_per_cycle, acts_per_cycle, 2.0 * acts_per_cycle, 128.0 / 64.0);
    $display("METRIC %s p0 throttled %0d of %0d QOS_STATUS reads, first at cycle %0d, rfm %0d", label, weak_throttle_seen,
             weak_throttle_reads, weak_throttle_first, watch_total(CMD_RFMAB) + watch_total(CMD_RFMSB) - rfm_start);
    if (judge_util)
      for (int s = 0; s < NUM_SC; s++)
        if (util[s] < 0.60)
          note_fail($sformatf("%s sc%0d", label, s),
                    "utilization at least 0.60 for uniform random 64-byte reads over two ranks (requirements, targets)",
                    $sformatf("%0.3f", util[s]));
    if (weak_throttle_seen != 0)
      note_fail($sformatf("%s p0 throttled", label),
                "QOS_STATUS.THROTTLED clear for a port that hammers no row at the reset HAMMER_REFILL and ACT_COST (Interface specification, Hammer throttling)",
                $sformatf("set in %0d of %0d reads, first at cycle %0d", weak_throttle_seen, weak_throttle_reads,
                          weak_throttle_first));
    need_reached($sformatf("%s: QOS_STATUS reads", label), weak_throttle_reads, 500);
    need_reached($sformatf("%s: no RFM while no row is hammered", label),
                 (watch_total(CMD_RFMAB) + watch_total(CMD_RFMSB) == rfm_start) ? 1 : 0, 1);
    end_checks();
  endtask

  // One port's R channel carries at most one line per cycle, half of what two subchannels can
  // deliver, so utilization is reported here and judged with four ports in perf_rand_read.
  task automatic test_qos_rand_one_port();
    one_port_test("qos_rand_one_port", 0, 1'b0);
  endtask

  // random reads and full-line writes on AR and AW at once, so the port can take more than one line per cycle
  task automatic test_qos_rand_rw_one_port();
    one_port_test("qos_rand_rw_one_port", 35, 1'b0);
  endtask

  // an escalated miss behind a row opened for a request that keeps losing to a high-class stream

  int miss_bg;
  int miss_ba;

  // single-line reads of one row in seven banks at a time, skipping the bank group of the miss
  task automatic high_stream(int port, int first_row);
    int row = first_row;
    bit [1:0] ba = 2'((miss_ba + 1 + port) % 4);
    while (!perf_stop) begin
      for (int col = 0; col < 128 && !perf_stop; col++)
        for (int g = 0; g < NUM_BG && !perf_stop; g++) begin
          tb_axi_txn t;
          bit [33:0] l;
          if (g == miss_bg) continue;
          l = coord_line(1'b0, 1'b0, 3'(g), ba, 18'(row), 7'(col));
          if (!locks.is_ready(l)) preload_line(l, random_line_data());
          t = line_txn(1'b0, l, '1, 8'($urandom_range(7)));
          while (masters[port].queued() >= 8 && !perf_stop) @(posedge clk);
          if (perf_stop) break;
          locks.take(t);
          masters[port].send(t);
        end
      row++;
    end
  endtask

  // light reads of subchannel 1 that keep a port active
  task automatic keep_alive(int port, int outstanding, bit [17:0] row);
    int n = 0;
    while (!perf_stop) begin
      tb_axi_txn t;
      bit [33:0] l = coord_line(1'b1, 1'b1, 3'(n % 8), 2'((n / 8) % 4), row, 7'((n / 32) % 128));
      if (!locks.is_ready(l)) preload_line(l, random_line_data());
      t = line_txn(1'b0, l, '1, 8'(n % 4));
      while (masters[port].pending() >= outstanding && !perf_stop) @(posedge clk);
      if (perf_stop) break;
      locks.take(t);
      masters[port].send(t);
      n++;
    end
  endtask

  localparam int MISS_TRIALS = 4;
  localparam int MISS_ADMIT_TURN = 10;
  localparam int MISS_HOLD_MAX = 192;

  // refresh, RFM and PREab commands that cover the bank of the miss between two DFI cycles
  function automatic int bank_maintenance(longint from_cycle, longint to_cycle);
    int n = 0;
    foreach (trace[0][i]) begin
      qs_dfi_cmd_t c = trace[0][i].cmd;
      longint cyc = trace[0][i].ck / 8;
      if (cyc < from_cycle || cyc > to_cycle || c.rank != 1'b0) continue;
      if (c.cmd inside {CMD_REFAB, CMD_RFMAB, CMD_PREAB}) n++;
      if (c.cmd inside {CMD_REFSB, CMD_RFMSB} && int'(c.ba) == miss_ba) n++;
    end
    return n;
  endfunction

  task automatic miss_trial(int k, int opener_lead, output bit reached);
    tb_axi_txn miss, opener;
    bit [17:0] row_m = 18'(600 + 2 * k);
    bit [17:0] row_o = 18'(601 + 2 * k);
    bit [33:0] line_m = coord_line(1'b0, 1'b0, 3'(miss_bg), 2'(miss_ba), row_m, 7'($urandom_range(127)));
    bit [33:0] line_o = coord_line(1'b0, 1'b0, 3'(miss_bg), 2'(miss_ba), row_o, 7'($urandom_range(127)));
    bit [31:0] status;
    longint act_o = -1, act_m = -1, rd_o = -1, rd_m = -1, pre = -1;
    int mark = trace[0].size();
    int wait_cycles, maint, bound, hold_bound, refresh_allowance;
    qs_timing_cfg_t t = cfg.timing;
    preload_line(line_m, random_line_data());
    preload_line(line_o, random_line_data());
    apb_drv.read_ok(REG_QOS_STATUS, status);

    // the miss first, then the opener while the miss still waits at admission
    miss = line_txn(1'b0, line_m, '1, 8'd1);
    locks.take(miss);
    masters[3].send(miss);
    while (miss.t_valid == 0) @(posedge clk);
    while (tb_cycle() < miss.t_valid + longint'(esc_age() - opener_lead)) @(posedge clk);
    opener = line_txn(1'b0, line_o, '1, 8'd2);
    locks.take(opener);
    masters[2].send(opener);
    while (miss.t_resp == 0 || opener.t_resp == 0) begin
      @(posedge clk);
      if (tb_cycle() - miss.t_valid > 20000) tb_fail("escalated miss answered", "within 20000 cycles", "still open");
    end

    // commands to the bank, from the trace
    for (int i = mark; i < trace[0].size(); i++) begin
      qs_dfi_cmd_t c = trace[0][i].cmd;
      longint cyc = trace[0][i].ck / 8;
      if (c.rank != 1'b0 || int'(c.bg) != miss_bg || int'(c.ba) != miss_ba) continue;
      if (c.cmd == CMD_ACT && c.row == row_o && act_o < 0) act_o = cyc;
      if (c.cmd == CMD_ACT && c.row == row_m && act_m < 0) act_m = cyc;
      if (c.cmd == CMD_PRE && act_o >= 0 && pre < 0) pre = cyc;
      if (c.cmd == CMD_RD && act_o >= 0 && (act_m < 0 || cyc < act_m) && rd_o < 0) rd_o = cyc;
      if (c.cmd == CMD_RD && act_m >= 0 && rd_m < 0) rd_m = cyc;
    end

    // Bound of Verification, Quality of service measurements (escalation bound): urgent ESC_AGE cycles after the
    // four front-end cycles, ten cycles for the turn of an escalated request at admission, then one service of the
    // opener's line and one of its own, the return of the data, and one refresh with the close of a row for each
    // refresh, RFM or PREab seen on its rank during the wait.
    wait_cycles = int'(miss.t_resp - miss.t_valid);
    maint = bank_maintenance(miss.t_valid, miss.t_resp);
    refresh_allowance = maint * (nck_cycles(int'(t.rfc1)) + nck_cycles(int'(t.ras)));
    bound = CONFLICT_FRONT + esc_age() + MISS_ADMIT_TURN + 2 * miss_cycles(t, 1'b0) + return_cycles(t) +
        refresh_allowance;

    // Interface specification, Scheduling: an escalated request closes the row once its hold has ended, 192 cycles
    // after the ACT at the latest, then waits tRP and tRCD and its fixed slots
    if (act_o >= 0) begin
      longint close_at = miss.t_valid + CONFLICT_FRONT + esc_age() + MISS_ADMIT_TURN;
      if (act_o + MISS_HOLD_MAX > close_at) close_at = act_o + MISS_HOLD_MAX;
      hold_bound = int'(close_at - miss.t_valid) + nck_cycles(int'(t.rp)) + nck_cycles(int'(t.rcd)) + 3 +
          return_cycles(t) + refresh_allowance;
    end else hold_bound = bound;

    reached = (act_o >= 0 && act_m > act_o && (rd_o < 0 || rd_o > act_o + longint'(nck_cycles(int'(t.rcd))) + 16));
    $display("METRIC sched_escalated_miss_wait trial %0d wait %0d bound %0d hold_bound %0d opener_ar %0d act_o %0d rd_o %0d pre %0d act_m %0d rd_m %0d opener_wait %0d maintenance %0d in_profile 0x%0h reached %0d",
             k, wait_cycles, bound, hold_bound, opener.t_valid - miss.t_valid, act_o - miss.t_valid,
             (rd_o < 0) ? -1 : rd_o - miss.t_valid, (pre < 0) ? -1 : pre - miss.t_valid,
             (act_m < 0) ? -1 : act_m - miss.t_valid, (rd_m < 0) ? -1 : rd_m - miss.t_valid,
             int'(opener.t_resp - opener.t_valid), maint, status[11:8], reached);
    if (wait_cycles > bound)
      note_fail("escalated miss wait",
                $sformatf("at most %0d cycles from ARVALID to the first R beat (Interface specification, Quality of service, Escalation)",
                          bound),
                $sformatf("%0d cycles in trial %0d, opener ACT %0d, its RD %0d, PRE %0d and miss ACT %0d cycles after the miss ARVALID",
                          wait_cycles, k, act_o - miss.t_valid, (rd_o < 0) ? -1 : rd_o - miss.t_valid,
                          (pre < 0) ? -1 : pre - miss.t_valid, (act_m < 0) ? -1 : act_m - miss.t_valid));
    if (wait_cycles > hold_bound)
      note_fail("escalated miss wait within the row hold",
                $sformatf("at most %0d cycles (Interface specification, Scheduling, hold of 192 cycles)", hold_bound),
                $sformatf("%0d cycles in trial %0d", wait_cycles, k));
  endtask

  // Ports 0 and 1 (class high) stream reads to the other bank groups of sc0 rank 0 and keep the shared read entries
  // full. Port 3 has no read reserve, so its miss waits at admission until it escalates and enters urgent. Port 2
  // (class normal) opens another row of the miss's bank just before, and its row hit loses every CAS pick to the
  // stream. Ports 2 and 3 have weight 0, and a first phase in which port 3 takes service while ports 0 and 1 only
  // keep one read each in flight raises ports 0 and 1 to the ceiling, so they stay in profile during the stream.
  task automatic test_sched_escalated_miss_wait();
    int reached_count = 0;
    int flood_out = 64;
    int lead = 40;
    void'($value$plusargs("miss_flood_out=%d", flood_out));
    void'($value$plusargs("miss_lead=%d", lead));
    max_cycles = 100000;
    cfg.qos_port[0] = 32'h0004_0434;
    cfg.qos_port[1] = 32'h0004_0434;
    cfg.qos_port[2] = 32'h0004_0420;
    cfg.qos_port[3] = 32'h0004_0020;
    miss_bg = $urandom_range(NUM_BG - 1);
    miss_ba = $urandom_range(NUM_BA - 1);
    bring_up();
    trace_start();
    masters[3].max_rd_out = 16;

    // levels of ports 0 and 1 to the ceiling
    perf_stop = 0;
    fork
      keep_alive(0, 1, 18'd900);
      keep_alive(1, 1, 18'd901);
      keep_alive(3, 16, 18'd902);
    join_none
    repeat (1500) @(posedge clk);
    perf_stop = 1;
    repeat (2) @(posedge clk);
    masters[3].max_rd_out = 8;

    // the stream, then one miss and its opener at a time
    masters[0].max_rd_out = flood_out;
    masters[1].max_rd_out = flood_out;
    perf_stop = 0;
    fork
      high_stream(0, 1000);
      high_stream(1, 2000);
    join_none
    repeat (800) @(posedge clk);
    for (int k = 0; k < MISS_TRIALS; k++) begin
      bit reached;
      miss_trial(k, lead, reached);
      if (reached) reached_count++;
      repeat (300) @(posedge clk);
    end
    perf_stop = 1;
    wait_all_idle(60000);
    trace_on = 1'b0;
    $display("METRIC sched_escalated_miss_wait bg %0d ba %0d ESC_AGE %0d stream outstanding %0d lead %0d reached %0d of %0d",
             miss_bg, miss_ba, esc_age(), flood_out, lead, reached_count, MISS_TRIALS);
    need_reached("escalated miss behind an opener that loses the CAS pick", reached_count, 2);
    end_checks();
  endtask

  task automatic run_weak_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "refresh_refsb_short_trefi": test_refresh_refsb_short_trefi();
      "qos_rand_one_port": test_qos_rand_one_port();
      "qos_rand_rw_one_port": test_qos_rand_rw_one_port();
      "sched_escalated_miss_wait": test_sched_escalated_miss_wait();
      default: known = 1'b0;
    endcase
  endtask
