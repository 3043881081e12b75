  // weaknesses of the design turned into tests

  // REFsb with a short interval under open rows, judged by the refresh service check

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

  localparam int REFSB_RUN_CYCLES = 16000;
  localparam int REFSB_IDLE_INTERVALS = 30;

  function automatic int ceil_cycles(int nck);
    return (nck + 7) / 8;
  endfunction

  // left side of the refresh service condition of Registers, start-time checks, in controller cycles
  function automatic int refresh_service_need(qs_timing_cfg_t t, qs_ref_mode_e mode, bit rank2, qs_density_e density);
    int close, precharge, mode_rule, pres, own, rfm, ranks, targets;
    close = ceil_cycles(int'(t.ras) + 4);
    if (ceil_cycles(int'(t.cwl) + int'(t.wr) + 6) > close) close = ceil_cycles(int'(t.cwl) + int'(t.wr) + 6);
    if (ceil_cycles(int'(t.rtp)) > close) close = ceil_cycles(int'(t.rtp));
    precharge = ceil_cycles(int'(t.rp) + 3);
    mode_rule = ceil_cycles(int'(t.mrd) + 2);
    if (ceil_cycles(int'(t.mrr)) > mode_rule) mode_rule = ceil_cycles(int'(t.mrr));
    if (ceil_cycles(int'(t.zqlat) + 2) > mode_rule) mode_rule = ceil_cycles(int'(t.zqlat) + 2);
    if ((int'(t.pd) + int'(t.xp) + 49) / 8 > mode_rule) mode_rule = (int'(t.pd) + int'(t.xp) + 49) / 8;
    ranks = rank2 ? 2 : 1;
    targets = ranks;
    if (mode == REF_2X_SB) targets *= (density == DENS_8GB) ? 2 : 4;
    if (mode == REF_2X_SB) pres = 8 * targets;
    else pres = rank2 ? 2 + precharge : 1;
    case (mode)
      REF_2X_SB: own = ceil_cycles(int'(t.rfcsb) + 2);
      REF_2X_AB: own = ceil_cycles(int'(t.rfc2) + 2);
      default: own = ceil_cycles(int'(t.rfc1) + 2);
    endcase
    rfm = ceil_cycles(int'((mode == REF_2X_SB) ? t.rfmsb : t.rfmab) + 2);
    return close + pres + precharge + ranks * mode_rule + 4 * targets + own + rfm + ((own > rfm) ? own : rfm) + 4;
  endfunction

  // the shortest interval in nCK that the refresh service condition and the self-refresh exit condition accept
  function automatic int shortest_refi(qs_timing_cfg_t t, qs_ref_mode_e mode, bit rank2, qs_density_e density);
    int rfc = int'((mode == REF_1X_AB) ? t.rfc1 : t.rfc2);
    int exit_need = ceil_cycles(int'(t.xs)) + 2 * ceil_cycles(rfc) + ((mode == REF_2X_SB) ? 40 : 8);
    int need = refresh_service_need(t, mode, rank2, density);
    return 8 * ((exit_need > need) ? exit_need : need);
  endfunction

  function automatic int refresh_service_room(qs_timing_cfg_t t, qs_ref_mode_e mode);
    return int'((mode == REF_1X_AB) ? t.refi1 : t.refi2) / 8;
  endfunction

  function automatic bit refresh_service_ok(qs_timing_cfg_t t);
    return refresh_service_need(t, cfg.ref_mode, cfg.rank2, cfg.density) <= refresh_service_room(t, cfg.ref_mode);
  endfunction

  // the stress values of the REFsb phase, with tRFC2 96 and tXS 192 so that cause bit 14 stays clear
  function automatic qs_timing_cfg_t refsb_short_timing(int refi2, int rfcsb, int refsbrd);
    qs_timing_cfg_t t = tb_perf_timing();
    t.refi2 = 16'(refi2);
    t.rfcsb = 12'(rfcsb);
    t.refsbrd = 8'(refsbrd);
    t.rfc2 = 12'd96;
    t.xs = 12'd192;
    t.rfmsb = 12'd64;
    return t;
  endfunction

  function automatic void refsb_short_cfg(bit rank2);
    cfg.ref_mode = REF_2X_SB;
    cfg.page_policy = PAGE_OPEN;
    cfg.rank2 = rank2;
    cfg.set_default_map();
  endfunction

  // the worst credit and the fewest REFsb per index seen by both device models and the watch since the phase began
  function automatic void refsb_phase_result(string label, longint refsb_before[NUM_SC][NUM_RANKS][NUM_BA],
                                             output longint worst, output int fewest);
    worst = -(64'sd1 <<< 40);
    fewest = -1;
    for (int s = 0; s < NUM_SC; s++) begin
      tb_ddr5_device m = dram_model(s);
      string counts = "";
      for (int r = 0; r < (cfg.rank2 ? 2 : 1); r++)
        for (int i = 0; i < NUM_BA; i++) begin
          int n = int'(watch_refsb[s][r][i] - refsb_before[s][r][i]);
          counts = {counts, $sformatf(" %0d", n)};
          if (fewest < 0 || n < fewest) fewest = n;
        end
      if (m.stat_max_credit > worst) worst = m.stat_max_credit;
      $display("METRIC refresh_refsb_short_trefi %s sc%0d credit max %0d min %0d limit %0d -%0d refsb%s acts %0d", label,
               s, m.stat_max_credit, m.stat_min_credit, cfg.postpone_max, cfg.pullin_max, counts,
               watch_cmds[s][int'(CMD_ACT)]);
      if (m.stat_max_credit > longint'(cfg.postpone_max))
        note_fail($sformatf("refresh credit at most POSTPONE_MAX (%s sc%0d)", label, s),
                  $sformatf("every credit at most %0d (Interface specification, Refresh credit)", cfg.postpone_max),
                  $sformatf("%0d", m.stat_max_credit));
    end
  endfunction

  // an accepted setting runs for the given cycles, with the open-row traffic or idle
  task automatic refsb_run_phase(string label, bit traffic_on, int cycles, output longint worst, output int fewest);
    longint refsb_before[NUM_SC][NUM_RANKS][NUM_BA];
    longint reads_before = 0, reads_after = 0;
    bring_up();
    dram_model(0).stats_clear();
    dram_model(1).stats_clear();
    start_watch();
    for (int s = 0; s < NUM_SC; s++)
      for (int r = 0; r < NUM_RANKS; r++)
        for (int i = 0; i < NUM_BA; i++) refsb_before[s][r][i] = watch_refsb[s][r][i];
    for (int p = 0; p < NUM_PORTS; p++) reads_before += sb[p].rd_lines;
    if (traffic_on) begin
      set_outstanding(8, 8);
      perf_stop = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int port = p;
        fork
          open_row_stream(port, 256, 30);
        join_none
      end
    end
    repeat (cycles) @(posedge clk);
    perf_stop = 1;
    wait_all_idle(60000);
    for (int p = 0; p < NUM_PORTS; p++) reads_after += sb[p].rd_lines;
    refsb_phase_result(label, refsb_before, worst, fewest);
    $display("METRIC refresh_refsb_short_trefi %s tREFI2 %0d tRFCsb %0d tRFMsb %0d need %0d room %0d ranks %0d worst credit %0d fewest refsb %0d reads %0d",
             label, cfg.timing.refi2, cfg.timing.rfcsb, cfg.timing.rfmsb,
             refresh_service_need(cfg.timing, cfg.ref_mode, cfg.rank2, cfg.density),
             refresh_service_room(cfg.timing, cfg.ref_mode), cfg.rank2 ? 2 : 1, worst, fewest,
             reads_after - reads_before);
    if (traffic_on) need_reached($sformatf("%s: reads checked", label), int'(reads_after - reads_before), 2000);
  endtask

  function automatic void refsb_expect(string label, bit accepted);
    int need = refresh_service_need(cfg.timing, cfg.ref_mode, cfg.rank2, cfg.density);
    int room = refresh_service_room(cfg.timing, cfg.ref_mode);
    $display("METRIC refresh_refsb_short_trefi %s tREFI2 %0d tRFCsb %0d tRFMsb %0d need %0d room %0d %s", label,
             cfg.timing.refi2, cfg.timing.rfcsb, cfg.timing.rfmsb, need, room, accepted ? "accepted" : "refused");
    if (refresh_service_ok(cfg.timing) != accepted)
      tb_fail($sformatf("%s setting", label), accepted ? "a setting that the check accepts" :
              "a setting that the check refuses", $sformatf("need %0d room %0d", need, room));
  endfunction

  // The original case (tREFI2 800 nCK with tRFCsb 64 or 1 under open rows) must be refused at START with cause
  // bit 14, and the shortest tREFI2 that the check accepts must keep every credit in range under the same traffic.
  // tREFI2 of 2120 nCK with tRFCsb of 4095 must be refused, and the longest tRFCsb accepted at that interval must
  // keep every credit in range at idle. The second pair uses the tight_rc set and one rank.
  task automatic test_refresh_refsb_short_trefi();
    longint worst;
    int fewest, shortest, longest;
    max_cycles = 300000;

    // the original case and the boundary below the shortest accepted interval
    refsb_short_cfg(1'b1);
    cfg.timing = refsb_short_timing(800, 64, 16);
    refsb_expect("original", 1'b0);
    start_refused("tREFI2 800 tRFCsb 64", CAUSE_REFRESH_LIMIT);
    cfg.timing = refsb_short_timing(800, 1, 1);
    refsb_expect("original_rfcsb1", 1'b0);
    start_refused("tREFI2 800 tRFCsb 1", CAUSE_REFRESH_LIMIT);
    shortest = 8 * refresh_service_need(refsb_short_timing(800, 64, 16), cfg.ref_mode, cfg.rank2, cfg.density);
    cfg.timing = refsb_short_timing(shortest - 1, 64, 16);
    refsb_expect("below_shortest", 1'b0);
    start_refused($sformatf("tREFI2 %0d tRFCsb 64", shortest - 1), CAUSE_REFRESH_LIMIT);
    end_checks();

    // the shortest accepted interval under the open-row traffic
    cfg.timing = refsb_short_timing(shortest, 64, 16);
    refsb_expect("shortest", 1'b1);
    refsb_run_phase("shortest", 1'b1, REFSB_RUN_CYCLES, worst, fewest);
    need_reached("shortest: REFsb to each rank and bank index", fewest, 8);
    need_reached("shortest: refresh postponed to its urgent level", int'(worst), int'(cfg.postpone_max) - 1);
    end_checks();
    refresh_check_on = 1'b0;
    apply_reset(4);
    clear_watch();

    // tRFCsb long against tREFI2
    refsb_short_cfg(1'b0);
    cfg.timing = tb_stress_tight_rc();
    cfg.timing.refi2 = 16'd2120;
    cfg.timing.rfmsb = 12'd64;
    cfg.timing.rfcsb = 12'd4095;
    refsb_expect("rfcsb4095", 1'b0);
    start_refused("tREFI2 2120 tRFCsb 4095", CAUSE_REFRESH_LIMIT);
    longest = 0;
    for (int v = 1; v < 4096; v++) begin
      cfg.timing.rfcsb = 12'(v);
      if (refresh_service_ok(cfg.timing)) longest = v;
    end
    cfg.timing.rfcsb = 12'(longest + 1);
    refsb_expect("above_longest", 1'b0);
    start_refused($sformatf("tREFI2 2120 tRFCsb %0d", longest + 1), CAUSE_REFRESH_LIMIT);
    end_checks();
    cfg.timing.rfcsb = 12'(longest);
    refsb_expect("longest", 1'b1);
    refsb_run_phase("longest", 1'b0, REFSB_IDLE_INTERVALS * 2120 / 8, worst, fewest);
    need_reached("longest: REFsb to each bank index", fewest, REFSB_IDLE_INTERVALS - 2);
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

  // Stream targets of each port, by +miss_stream. 0: bank (miss_ba + 1 + port) of the seven other bank groups.
  // 1: the same bank in all eight groups, so the miss's group also holds high-class row hits. 2: port 0 in the other
  // three banks of the miss's group and port 1 as in 0.
  int miss_stream;
  bit miss_flip;

  function automatic void stream_banks(int port, output int groups[$], output int banks[$]);
    groups.delete();
    banks.delete();
    if (miss_stream == 2 && port == 0) begin
      for (int b = 0; b < NUM_BA; b++)
        if (b != miss_ba) begin
          groups.push_back(miss_bg);
          banks.push_back(b);
        end
      return;
    end
    for (int g = 0; g < NUM_BG; g++)
      if (g != miss_bg || miss_stream == 1) begin
        groups.push_back(g);
        banks.push_back((miss_ba + 1 + port) % NUM_BA);
      end
  endfunction

  // single-line reads of one row in each stream bank, column by column. With miss_flip every line carries one
  // flipped symbol, so each read waits for the decoder and the correction places run short.
  task automatic high_stream(int port, int first_row);
    int row = first_row;
    int groups[$];
    int banks[$];
    stream_banks(port, groups, banks);
    while (!perf_stop) begin
      for (int col = 0; col < 128 && !perf_stop; col++)
        foreach (groups[j]) begin
          tb_axi_txn t;
          bit [33:0] l;
          if (perf_stop) break;
          l = coord_line(1'b0, 1'b0, 3'(groups[j]), 2'(banks[j]), 18'(row), 7'(col));
          if (!locks.is_ready(l)) begin
            preload_line(l, random_line_data());
            if (miss_flip) inject_flip(l, tb_rs_code::symbol_bit($urandom_range(63), $urandom_range(7)));
          end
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
  localparam int MISS_DECODE_TURN = 19;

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
    longint urgent_at;
    int mark = trace[0].size();
    int wait_cycles, maint, bound, hold_bound, refresh_allowance, decode_allowance, stream_rds = 0;
    bit held;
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

    // stream RDs placed while the opener's row was open and unserved
    if (act_o >= 0)
      for (int i = mark; i < trace[0].size(); i++) begin
        qs_dfi_cmd_t c = trace[0][i].cmd;
        longint cyc = trace[0][i].ck / 8;
        if (c.cmd != CMD_RD || cyc <= act_o) continue;
        if ((rd_o >= 0 && cyc >= rd_o) || (pre >= 0 && cyc >= pre)) continue;
        if (!(int'(c.bg) == miss_bg && int'(c.ba) == miss_ba)) stream_rds++;
      end

    // Bound of Verification, Quality of service measurements (escalation bound): urgent ESC_AGE cycles after the
    // four front-end cycles, ten cycles for the turn of an escalated request at admission, then one service of the
    // opener's line and one of its own, the return of the data, and one refresh with the close of a row for each
    // refresh, RFM or PREab seen on its rank during the wait. While the decoder holds a backlog, a correction place
    // frees once per decode, so the miss's RD may wait one decode of 18 cycles and the cycle in which it leaves.
    wait_cycles = int'(miss.t_resp - miss.t_valid);
    maint = bank_maintenance(miss.t_valid, miss.t_resp);
    refresh_allowance = maint * (nck_cycles(int'(t.rfc1)) + nck_cycles(int'(t.ras)));
    decode_allowance = miss_flip ? MISS_DECODE_TURN : 0;
    urgent_at = miss.t_valid + CONFLICT_FRONT + esc_age() + MISS_ADMIT_TURN;
    bound = int'(urgent_at - miss.t_valid) + 2 * miss_cycles(t, 1'b0) + return_cycles(t) + refresh_allowance +
        decode_allowance;

    // Interface specification, Scheduling: an escalated request closes the row once it has served a CAS or its
    // hold has ended, 192 cycles after the ACT at the latest, then waits tRP and tRCD and its fixed slots
    if (act_o >= 0) begin
      longint close_at = urgent_at;
      if (act_o + MISS_HOLD_MAX > close_at) close_at = act_o + MISS_HOLD_MAX;
      hold_bound = int'(close_at - miss.t_valid) + nck_cycles(int'(t.rp)) + nck_cycles(int'(t.rcd)) + 3 +
          return_cycles(t) + refresh_allowance + decode_allowance;
    end else hold_bound = bound;

    // The opener's row was held when the miss became urgent: opened before the miss's ACT and still without its RD.
    // The escalation bound counts only tRC for the close of the opener's row, which the hold allows to take up to
    // 192 cycles, so such a trial is judged by the hold bound alone.
    held = (act_o >= 0 && (act_m < 0 || act_o < act_m) && (rd_o < 0 || rd_o > urgent_at));
    reached = (act_o >= 0 && act_m > act_o && (rd_o < 0 || rd_o > act_o + longint'(nck_cycles(int'(t.rcd))) + 16));
    $display("METRIC sched_escalated_miss_wait trial %0d wait %0d bound %0d hold_bound %0d opener_ar %0d act_o %0d rd_o %0d pre %0d act_m %0d rd_m %0d opener_wait %0d stream_rds %0d maintenance %0d in_profile 0x%0h held %0d reached %0d",
             k, wait_cycles, bound, hold_bound, opener.t_valid - miss.t_valid, act_o - miss.t_valid,
             (rd_o < 0) ? -1 : rd_o - miss.t_valid, (pre < 0) ? -1 : pre - miss.t_valid,
             (act_m < 0) ? -1 : act_m - miss.t_valid, (rd_m < 0) ? -1 : rd_m - miss.t_valid,
             int'(opener.t_resp - opener.t_valid), stream_rds, maint, status[11:8], held, reached);
    if (!held && wait_cycles > bound)
      note_fail("escalated miss wait",
                $sformatf("at most %0d cycles from ARVALID to the first R beat (Interface specification, Quality of service, Escalation)",
                          bound),
                $sformatf("%0d cycles in trial %0d, opener ACT %0d, its RD %0d, PRE %0d and miss ACT %0d cycles after the miss ARVALID",
                          wait_cycles, k, act_o - miss.t_valid, (rd_o < 0) ? -1 : rd_o - miss.t_valid,
                          (pre < 0) ? -1 : pre - miss.t_valid, (act_m < 0) ? -1 : act_m - miss.t_valid));
    if (wait_cycles > hold_bound)
      note_fail("escalated miss wait within the row hold",
                $sformatf("at most %0d cycles (Interface specification, Scheduling, hold of 192 cycles)", hold_bound),
                $sformatf("%0d cycles in trial %0d, opener ACT %0d, PRE %0d and miss ACT %0d, RD %0d cycles after the miss ARVALID",
                          wait_cycles, k, act_o - miss.t_valid, (pre < 0) ? -1 : pre - miss.t_valid,
                          (act_m < 0) ? -1 : act_m - miss.t_valid, (rd_m < 0) ? -1 : rd_m - miss.t_valid));
  endtask

  // Ports 0 and 1 (class high) stream reads to sc0 rank 0 and keep the shared read entries full. Port 3 has no read
  // reserve, so its miss waits at admission until it escalates and enters urgent. Port 2 (class normal) opens
  // another row of the miss's bank just before, and its row hit loses every CAS pick to the stream. Ports 2 and 3
  // have weight 0, and a first phase in which port 3 takes service while ports 0 and 1 only keep one read each in
  // flight raises ports 0 and 1 to the ceiling, so they stay in profile during the stream.
  // Port 2 and the RAS manager reserve 31 read entries each, which they hardly use, so the shared size drops to 26
  // and the stream fills the shared entries once ports 0 and 1 hold 30 reads of sc0 between them.
  task automatic test_sched_escalated_miss_wait();
    int reached_count = 0;
    int flood_out = 64;
    int lead = 40;
    int flip = 1;
    int esc;
    int reserve = 31;
    miss_stream = 0;
    void'($value$plusargs("miss_reserve=%d", reserve));
    void'($value$plusargs("miss_flood_out=%d", flood_out));
    void'($value$plusargs("miss_lead=%d", lead));
    void'($value$plusargs("miss_stream=%d", miss_stream));
    void'($value$plusargs("miss_flip=%d", flip));
    miss_flip = (flip != 0);
    esc = miss_flip ? 3000 : 256;
    void'($value$plusargs("miss_esc_age=%d", esc));
    max_cycles = 100000 + 4 * MISS_TRIALS * esc;
    cfg.qos_port[0] = 32'h0004_0434;
    cfg.qos_port[1] = 32'h0004_0434;
    cfg.qos_port[2] = 32'h0004_0020 | (32'(reserve) << 8);
    cfg.qos_port[3] = 32'h0004_0020;
    cfg.sched1[31:16] = 16'(esc);

    // no automatic mark and no write-back, so every flipped line keeps going to the decoder
    if (miss_flip) cfg.ras_cfg = 32'h0000_0400;
    miss_bg = $urandom_range(NUM_BG - 1);
    miss_ba = $urandom_range(NUM_BA - 1);
    apb_drv.write_ok(REG_QOS_RAS, 32'h0001_0200 | 32'(reserve));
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
    repeat (miss_flip ? 4000 : 800) @(posedge clk);
    for (int k = 0; k < MISS_TRIALS; k++) begin
      bit reached;
      miss_trial(k, lead, reached);
      if (reached) reached_count++;
      repeat (300) @(posedge clk);
    end
    perf_stop = 1;
    wait_all_idle(60000 + 100 * flood_out);
    trace_on = 1'b0;
    $display("METRIC sched_escalated_miss_wait bg %0d ba %0d ESC_AGE %0d stream %0d flip %0d stream outstanding %0d lead %0d reserve %0d reached %0d of %0d",
             miss_bg, miss_ba, esc_age(), miss_stream, miss_flip, flood_out, lead, reserve, reached_count, MISS_TRIALS);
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
