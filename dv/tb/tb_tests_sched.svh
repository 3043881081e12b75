  // row conflicts in one bank with tRAS just above tRCD

  localparam int CONFLICT_PAIRS = 4;
  localparam int CONFLICT_FRONT = 4;
  localparam int CONFLICT_RETURN = 5;

  // one rank, tRCD 27, tRP 28, tRC 74 and the given tRAS, the rest short and legal at start
  function automatic qs_timing_cfg_t conflict_timing(int ras);
    qs_timing_cfg_t t = tb_perf_timing();
    t.rcd = 8'd27;
    t.rp = 8'd28;
    t.ras = 8'(ras);
    t.rc = 8'd74;
    t.rtp = 8'd12;
    t.wr = 8'd48;
    t.rfc1 = 12'd160;
    t.rfc2 = 12'd96;
    t.rfcsb = 12'd64;
    t.refsbrd = 8'd16;
    t.rfmab = 12'd160;
    t.rfmsb = 12'd64;
    t.refi1 = 16'd3200;
    t.refi2 = 16'd1600;
    t.xs = 12'd192;
    return t;
  endfunction

  function automatic int nck_cycles(int nck);
    return (nck + 7) / 8;
  endfunction

  function automatic int esc_age();
    return int'(cfg.sched1[31:16]);
  endfunction

  // Service of one urgent miss of a bank: the row open for another request is closed no later than tRC after its
  // ACT, the new row is opened and read tRCD later, and each command can lose a cycle to its fixed slot.
  function automatic int miss_cycles(qs_timing_cfg_t t, bit is_write);
    int close = is_write ? nck_cycles(int'(t.cwl) + 8 + int'(t.wr)) + nck_cycles(int'(t.rp)) : nck_cycles(int'(t.rc));
    return close + nck_cycles(int'(t.rcd)) + 3;
  endfunction

  // RD to the first R beat: the PHY read latency and burst, then four cycles to R and one spare
  function automatic int return_cycles(qs_timing_cfg_t t);
    return nck_cycles(int'(t.cl) + int'(t.phy_rdlat) + 8) + CONFLICT_RETURN;
  endfunction

  // A request is inserted within the four front-end cycles and escalated ESC_AGE cycles later. From then on it
  // waits at most for one service of each other request in flight to its bank, its own service and one refresh
  // with the close of an open row.
  function automatic int conflict_bound(qs_timing_cfg_t t, int lines_ahead, bit writes);
    return CONFLICT_FRONT + esc_age() + (lines_ahead + 1) * miss_cycles(t, writes) +
        nck_cycles(int'(t.rfc1)) + nck_cycles(int'(t.ras)) + return_cycles(t);
  endfunction

  function automatic qs_page_policy_e seed_policy();
    case (seed % 3)
      2: return PAGE_CLOSED;
      0: return PAGE_ADAPTIVE;
      default: return PAGE_OPEN;
    endcase
  endfunction

  // HOLD, QUIESCENT and an accepted clear of START; the dram contents go with the stop
  task automatic sched_stop(string label);
    bit [31:0] v;
    longint t0;
    refresh_check_on = 1'b0;
    apb_drv.write_ok(REG_CTRL, 32'h3);
    poll_reg($sformatf("%s STATUS.QUIESCENT", label), REG_STATUS, 32'h4, 32'h4, 20000, v);
    apb_drv.write_ok(REG_CTRL, 32'h0);
    t0 = tb_cycle();
    while (dfi_reset_n != '0) begin
      @(posedge clk);
      if (tb_cycle() - t0 > 8)
        tb_fail($sformatf("%s stop", label), "dfi_reset_n low within 8 cycles of the clear",
                $sformatf("dfi_reset_n %b", dfi_reset_n));
    end
    repeat (4) @(posedge clk);
    ref_model.clear();
    locks.clear();
  endtask

  task automatic sched_restart();
    dram_cfg = cfg.dram_cfg();
    fw.program_config();
    fw.start();
    refresh_check_on = 1'b1;
  endtask

  // bank commands of one bank between two trace points
  function automatic void bank_census(int from, bit rank, bit [2:0] bg, bit [1:0] ba, output int acts,
                                      output int pres, output int cases);
    acts = 0;
    pres = 0;
    cases = 0;
    for (int i = from; i < trace[0].size(); i++) begin
      qs_dfi_cmd_t c = trace[0][i].cmd;
      if (c.cmd == CMD_PREAB && c.rank == rank) pres++;
      if (c.rank != rank || c.bg != bg || c.ba != ba) continue;
      if (c.cmd == CMD_ACT) acts++;
      if (c.cmd == CMD_PRE) pres++;
      if (c.cmd inside {CMD_RD, CMD_WR}) cases++;
    end
  endfunction

  // A read of row R and, in the next cycle, one of row R + 1 of the same bank from one port. Both must be answered
  // within the bound, which counts the first read as the one request ahead of the second.
  task automatic conflict_pair(string label, int row, output int worst);
    tb_axi_txn first, second;
    bit [2:0] bg = 3'($urandom());
    bit [1:0] ba = 2'($urandom());
    bit [6:0] col = 7'($urandom());
    bit [33:0] line_a = coord_line(1'b0, 1'b0, bg, ba, 18'(row), col);
    bit [33:0] line_b = coord_line(1'b0, 1'b0, bg, ba, 18'(row + 1), col + 7'd1);
    int bound = conflict_bound(cfg.timing, 1, 1'b0);
    int mark = trace[0].size();
    int acts, pres, cases;
    longint t0;
    preload_line(line_a, random_line_data());
    preload_line(line_b, random_line_data());
    first = line_txn(1'b0, line_a, '1, 8'd0);
    second = line_txn(1'b0, line_b, '1, 8'd1);
    masters[0].send(first);
    masters[0].send(second);
    t0 = tb_cycle();
    while (first.t_resp == 0 || second.t_resp == 0) begin
      @(posedge clk);
      if (tb_cycle() - t0 > longint'(bound) + 8) break;
    end
    bank_census(mark, 1'b0, bg, ba, acts, pres, cases);
    worst = (first.t_resp == 0 || second.t_resp == 0) ? -1 :
        int'(((first.t_resp > second.t_resp) ? first.t_resp : second.t_resp) - first.t_valid);
    $display("METRIC %s %s rows %0d %0d bg %0d ba %0d latency %0d bound %0d acts %0d pres %0d cas %0d", test_name,
             label, row, row + 1, bg, ba, worst, bound, acts, pres, cases);
    if (worst < 0 || worst > bound) begin
      note_fail("row conflict pair served", $sformatf("both reads answered within %0d cycles of the first ARVALID",
                                                     bound),
                $sformatf("%s rows %0d and %0d of sc0 bg %0d ba %0d: %s, %0d ACTs, %0d PREs and %0d CASes to the bank",
                          label, row, row + 1, bg, ba, (worst < 0) ? "not answered" : $sformatf("%0d cycles", worst),
                          acts, pres, cases));
      end_checks();
    end
  endtask

  task automatic test_sched_row_conflict();
    int worst;
    int ras_order[4] = '{28, 29, 30, 31};
    max_cycles = 60000;
    cfg.rank2 = 1'b0;
    cfg.set_default_map();
    cfg.page_policy = seed_policy();
    ras_order.shuffle();
    trace_start();
    foreach (ras_order[n]) begin
      cfg.timing = conflict_timing(ras_order[n]);
      if (n == 0) bring_up();
      else begin
        sched_stop($sformatf("tRAS %0d", ras_order[n - 1]));
        sched_restart();
      end
      for (int k = 0; k < CONFLICT_PAIRS; k++) begin
        conflict_pair($sformatf("tRAS %0d policy %0d pair %0d", ras_order[n], cfg.page_policy, k), 100 + 2 * k,
                      worst);
        repeat ($urandom_range(40)) @(posedge clk);
      end
    end
    trace_on = 1'b0;
    end_checks();
  endtask

  // address handshake of the oldest transaction still open at a port, or the valid of an address still waiting for
  // its handshake, 0 when there is none
  function automatic longint oldest_open(int port);
    longint oldest = 0;
    if (masters[port].aw_cur != null) oldest = masters[port].aw_cur.t_valid;
    if (masters[port].ar_cur != null && (oldest == 0 || masters[port].ar_cur.t_valid < oldest))
      oldest = masters[port].ar_cur.t_valid;
    foreach (sb[port].b_exp[i])
      if (oldest == 0 || sb[port].b_exp[i].t_addr < oldest) oldest = sb[port].b_exp[i].t_addr;
    foreach (sb[port].r_exp[id])
      foreach (sb[port].r_exp[id][i])
        if (oldest == 0 || sb[port].r_exp[id][i].t_addr < oldest) oldest = sb[port].r_exp[id][i].t_addr;
    return oldest;
  endfunction

  // Checked every 16 cycles until every port is idle and sending is done. A livelocked bank never lets the test end,
  // so the first transaction past the bound fails the test at once.
  bit conflict_sending;

  task automatic open_watch(string label, int bound);
    longint worst = 0;
    forever begin
      bit busy = conflict_sending;
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint oldest = oldest_open(p);
        if (masters[p].pending() > 0) busy = 1'b1;
        if (oldest == 0) continue;
        if (tb_cycle() - oldest > worst) worst = tb_cycle() - oldest;
        if (tb_cycle() - oldest > longint'(bound)) begin
          $display("METRIC %s %s ACT %0d RD %0d WR %0d on the DFI by cycle %0d", test_name, label, cmd_total(CMD_ACT),
                   cmd_total(CMD_RD), cmd_total(CMD_WR), tb_cycle());
          note_fail($sformatf("%s served", label), $sformatf("every transaction answered within %0d cycles", bound),
                    $sformatf("port %0d open since its address handshake in cycle %0d", p, oldest));
          end_checks();
        end
      end
      if (!busy) break;
      repeat (16) @(posedge clk);
    end
    $display("METRIC %s %s oldest open %0d cycles bound %0d", test_name, label, worst, bound);
  endtask

  // random bursts of up to four lines over eight rows of every bank, tRAS 28 to 31
  localparam int CONFLICT_RAND_BURSTS = 150;

  task automatic test_sched_row_conflict_rand();
    int ras = $urandom_range(28, 31);
    int bound;
    max_cycles = 80000;
    cfg.rank2 = 1'b0;
    cfg.set_default_map();
    cfg.page_policy = seed_policy();
    cfg.timing = conflict_timing(ras);
    bring_up();
    for (int r = 0; r < 8; r++) begin
      bit [33:0] base = random_base(64);
      preload_region(base, 64);
      traffic.add_region(base, 64);
    end
    traffic.write_pct = 40;
    traffic.max_len = 3;
    traffic.wrap_pct = 0;
    traffic.long_pct = 0;
    traffic.hot_pct = 0;
    set_outstanding(4, 4);
    set_backpressure(90, 90);

    // Eight bursts of at most four lines per port can all wait on one bank, and a partial write is served
    // twice (its read and its write).
    bound = conflict_bound(cfg.timing, 2 * NUM_PORTS * 8 * 4 - 1, 1'b1);
    $display("METRIC %s tRAS %0d policy %0d bound %0d cycles", test_name, ras, cfg.page_policy, bound);
    traffic.stop = 0;
    conflict_sending = 1'b1;
    fork
      begin
        traffic.run(CONFLICT_RAND_BURSTS);
        conflict_sending = 1'b0;
      end
    join_none
    open_watch("random traffic", bound);
    end_checks();
  endtask

  // reads and full-line writes of eight rows of one bank from four ports, with a low write watermark so that
  // drains keep closing rows opened for reads
  localparam int CONFLICT_DRAIN_TXNS = 80;

  task automatic conflict_drain_port(int port, bit [33:0] lines[$]);
    for (int i = 0; i < CONFLICT_DRAIN_TXNS; i++) begin
      tb_axi_txn t;
      bit is_write = ($urandom_range(99) < 50);
      forever begin
        t = line_txn(is_write, lines[$urandom_range(lines.size() - 1)], '1, 8'($urandom_range(3)));
        if (is_write ? locks.can_write(t) : locks.can_read(t)) break;
        @(posedge clk);
      end
      locks.take(t);
      while (masters[port].queued() >= 2) @(posedge clk);
      masters[port].send(t);
    end
  endtask

  bit [33:0] conflict_lines[NUM_PORTS][$];
  int conflict_ports_done;

  task automatic test_sched_row_conflict_drain();
    int ras = $urandom_range(28, 31);
    bit [2:0] bg = 3'($urandom());
    bit [1:0] ba = 2'($urandom());
    int bound;
    max_cycles = 80000;
    cfg.rank2 = 1'b0;
    cfg.set_default_map();
    cfg.page_policy = seed_policy();
    cfg.timing = conflict_timing(ras);

    // WQ_HIGH 12, WQ_LOW 4, MIN_BATCH 4, HIT_CAP 16
    cfg.sched0 = {2'd0, 6'd16, 2'd0, 6'd4, 1'b0, 7'd4, 1'b0, 7'd12};
    bring_up();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < 16; k++) begin
        bit [33:0] l = coord_line(1'b0, 1'b0, bg, ba, 18'(300 + 2 * p + k % 2), 7'(8 * p + k / 2));
        preload_line(l, random_line_data());
        conflict_lines[p].push_back(l);
      end
    set_outstanding(4, 4);

    // every line in flight is in the one bank, a write costing its write recovery
    bound = conflict_bound(cfg.timing, NUM_PORTS * 8 - 1, 1'b1);
    $display("METRIC %s tRAS %0d policy %0d sc0 bg %0d ba %0d bound %0d cycles", test_name, ras, cfg.page_policy, bg,
             ba, bound);
    conflict_sending = 1'b1;
    conflict_ports_done = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        begin
          conflict_drain_port(port, conflict_lines[port]);
          conflict_ports_done++;
          if (conflict_ports_done == NUM_PORTS) conflict_sending = 1'b0;
        end
      join_none
    end
    open_watch("drain traffic", bound);
    $display("METRIC %s ACT %0d RD %0d WR %0d PRE %0d on the DFI", test_name, cmd_total(CMD_ACT), cmd_total(CMD_RD),
             cmd_total(CMD_WR), cmd_total(CMD_PRE));
    end_checks();
  endtask

  // hit cap under the open page policy

  localparam int HITCAP_OPEN_WARM = 500;
  localparam int HITCAP_OPEN_PHASE = 4000;

  // Ports 0 and 1 read their own rows of one bank with 32 reads outstanding each, so a miss of the other port waits
  // through every streak. Every streak of CASes between two ACTs of the bank must end at the cap.
  task automatic hit_cap_phase(int cap);
    int run = 0;
    int longest = 0;
    int streaks = 0;
    int over = 0;
    int at_cap = 0;
    longint run_ck = 0;
    longint longest_ck = 0;
    bit open = 1'b0;
    apb_drv.write_ok(REG_SCHED0, {cfg.sched0[31:30], 6'(cap), cfg.sched0[23:0]});
    for (int p = 0; p < 2; p++) begin
      port_mode[p] = PM_LIST;
      port_depth[p] = 8;
    end
    start_drivers();
    repeat (HITCAP_OPEN_WARM) @(posedge clk);
    trace_start();
    repeat (HITCAP_OPEN_PHASE) @(posedge clk);
    trace_on = 1'b0;
    stop_drivers();

    // the streak open when the trace ends is cut short, so it is judged but not counted
    for (int i = 0; i <= trace[0].size(); i++) begin
      bit last = (i == trace[0].size());
      qs_dfi_cmd_t c;
      if (!last) begin
        c = trace[0][i].cmd;
        if (c.rank != 1'b0 || c.bg != 3'd0 || c.ba != 2'd0) continue;
        if (c.cmd inside {CMD_RD, CMD_WR}) run++;
      end
      if (run > longest) begin
        longest = run;
        longest_ck = run_ck;
      end
      if (last || c.cmd == CMD_ACT) begin
        if (open && run > 0 && !last) begin
          streaks++;
          if (run > cap) over++;
          if (run == cap) at_cap++;
        end
        if (last) break;
        run = 0;
        run_ck = trace[0][i].ck;
        open = 1'b1;
      end
    end
    $display("METRIC %s cap %0d streaks %0d at_cap %0d over %0d longest %0d", test_name, cap, streaks, at_cap, over,
             longest);
    if (longest > cap)
      note_fail($sformatf("hit cap %0d", cap), $sformatf("at most %0d CASes per ACT of the bank", cap),
                $sformatf("%0d in the streak opened at nCK %0d, %0d of %0d streaks over the cap", longest, longest_ck,
                          over, streaks));
    need_reached($sformatf("hit cap %0d: streaks judged", cap), streaks, 50);
    need_reached($sformatf("hit cap %0d: streaks that reach the cap", cap), at_cap + over, 1);
  endtask

  task automatic test_sched_hit_cap_open();
    int caps[3] = '{6, 12, 5};
    max_cycles = 60000;
    cfg.page_policy = PAGE_OPEN;
    bring_up();
    for (int p = 0; p < 2; p++) begin
      port_list[p].delete();
      for (int c = 0; c < 128; c++) begin
        bit [33:0] l = coord_line(1'b0, 1'b0, 3'd0, 2'd0, 18'(2000 + 16 * p), 7'(c));
        preload_line(l, random_line_data());
        port_list[p].push_back(l);
      end
    end
    set_outstanding(16, 32);
    foreach (caps[i]) hit_cap_phase(caps[i]);
    end_checks();
  endtask

  // event counters against the commands on the dfi

  localparam int EVT_KINDS = 6;
  localparam int EVT_LAG = 1;
  localparam int EVT_EXITS = 3;
  localparam int EVT_STOPS = 8;
  localparam int EVT_STOPS_REFAB = 6;

  longint evt_count[NUM_SC][EVT_KINDS];
  longint evt_refab_at[NUM_SC][$];
  longint evt_origin;
  bit evt_srx_open[NUM_SC][NUM_RANKS];
  int evt_srx_refab;

  function automatic string evt_name(int kind);
    case (kind)
      0: return "ACT_CNT";
      1: return "RD_CNT";
      2: return "WR_CNT";
      3: return "REFAB_CNT";
      4: return "REFSB_CNT";
      default: return "RFM_CNT";
    endcase
  endfunction

  // counting rule of the event counters: RD and RDA as RD, WR and WRA as WR, RFMab and RFMsb as RFM
  function automatic int evt_kind(qs_cmd_e cmd);
    case (cmd)
      CMD_ACT: return 0;
      CMD_RD: return 1;
      CMD_WR: return 2;
      CMD_REFAB: return 3;
      CMD_REFSB: return 4;
      CMD_RFMAB, CMD_RFMSB: return 5;
      default: return -1;
    endcase
  endfunction

  // the counters reset only with rst_n, so the census runs from the release of reset
  task automatic evt_watch();
    forever begin
      @(posedge clk);
      if (rst_n)
        for (int s = 0; s < NUM_SC; s++)
          for (int k = 0; k < NUM_SLOTS; k++) begin
            qs_dfi_cmd_t c = dfi_cmd[s][k];
            int kind = evt_kind(c.cmd);
            if (!c.valid) continue;
            if (kind >= 0) evt_count[s][kind]++;
            if (c.cmd == CMD_REFAB) begin
              evt_refab_at[s].push_back(tb_cycle());
              if (evt_srx_open[s][c.rank]) evt_srx_refab++;
              evt_srx_open[s][c.rank] = 1'b0;
            end
            if (c.cmd == CMD_SRX) evt_srx_open[s][c.rank] = 1'b1;
            if (s == 0 && c.cmd == CMD_MPC && c.mpc_op == MPC_ZQCAL_LATCH && c.rank == cfg.rank2)
              evt_origin = tb_cycle();
          end
    end
  endtask

  function automatic bit [11:0] evt_addr(int s, int kind);
    return REG_ACT_CNT0 + 12'(32 * s + 4 * kind);
  endfunction

  function automatic longint refab_until(int s, longint cycle);
    longint n = 0;
    foreach (evt_refab_at[s][i]) if (evt_refab_at[s][i] <= cycle) n++;
    return n;
  endfunction

  // with the controller stopped no command moves, so every counter must equal its census
  task automatic evt_compare_all(string when);
    for (int s = 0; s < NUM_SC; s++) begin
      bit [31:0] seen[EVT_KINDS];
      for (int kind = 0; kind < EVT_KINDS; kind++) begin
        apb_drv.read_ok(evt_addr(s, kind), seen[kind]);
        if (seen[kind] != 32'(evt_count[s][kind]))
          note_fail($sformatf("%s_%0d %s", evt_name(kind), s, when),
                    $sformatf("%0d, the census of the DFI", evt_count[s][kind]), $sformatf("%0d", seen[kind]));
      end
      $display("METRIC %s sc%0d %s ACT %0d/%0d RD %0d/%0d WR %0d/%0d REFab %0d/%0d REFsb %0d/%0d RFM %0d/%0d",
               test_name, s, when, seen[0], evt_count[s][0], seen[1], evt_count[s][1], seen[2], evt_count[s][2],
               seen[3], evt_count[s][3], seen[4], evt_count[s][4], seen[5], evt_count[s][5]);
    end
  endtask

  // While refresh runs, a read is compared with the REFabs placed before it. A counter includes a command from the
  // cycle after its DFI cycle, and EVT_LAG covers the offset between the census stamp and the access phase.
  task automatic evt_compare_refab(string when);
    for (int s = 0; s < NUM_SC; s++) begin
      bit [31:0] seen;
      longint read_start = tb_cycle();
      longint low, high;
      apb_drv.read_ok(evt_addr(s, 3), seen);
      low = refab_until(s, read_start - EVT_LAG);
      high = refab_until(s, tb_cycle());
      $display("METRIC %s sc%0d %s REFAB_CNT %0d census %0d to %0d", test_name, s, when, seen, low, high);
      if (longint'(seen) < low || longint'(seen) > high)
        note_fail($sformatf("REFAB_CNT_%0d %s", s, when), $sformatf("%0d to %0d, the census of the DFI", low, high),
                  $sformatf("%0d", seen));
    end
  endtask

  // random bursts over fresh rows after every power-up
  task automatic evt_traffic();
    traffic.region_base.delete();
    traffic.region_lines.delete();
    for (int r = 0; r < 6; r++) begin
      bit [33:0] base = random_base(64);
      preload_region(base, 64);
      traffic.add_region(base, 64);
    end
    traffic.hot_pct = 0;
    traffic.write_pct = 40;
    run_traffic(25);
  endtask

  task automatic test_evt_refab_count();
    bit [31:0] v;
    longint t0;
    int after_clear = 0;
    max_cycles = 120000;
    cfg.timing.rfc1 = 12'd160;
    cfg.timing.rfc2 = 12'd96;
    cfg.timing.rfcsb = 12'd64;
    cfg.timing.refsbrd = 8'd16;
    cfg.timing.rfmab = 12'd160;
    cfg.timing.rfmsb = 12'd64;
    cfg.timing.refi1 = 16'd1600;
    cfg.timing.refi2 = 16'd3776;
    cfg.timing.xs = 12'd192;
    cfg.timing.zqcal = 16'd512;
    cfg.raaimt = 10'd4;
    cfg.raammt = 10'd16;
    cfg.raa_ref_dec = 10'd1;
    fork
      evt_watch();
    join_none
    bring_up();
    refresh_check_on = 1'b0;
    evt_traffic();

    // self-refresh exits, each followed by a REFab to every rank
    for (int n = 0; n < EVT_EXITS; n++) begin
      int srx_refab_start = evt_srx_refab;
      apb_drv.write_ok(REG_CTRL, CTRL_START | CTRL_SR_REQ);
      poll_reg("PWR_STATUS every rank in self-refresh", ADDR_PWR_STATUS, 32'hAA, 32'hFF, 20000, v);
      repeat (50) @(posedge clk);
      apb_drv.write_ok(REG_CTRL, CTRL_START);
      t0 = tb_cycle();
      while (evt_srx_refab < srx_refab_start + NUM_SC * NUM_RANKS && tb_cycle() - t0 < 2000) @(posedge clk);
      need_reached($sformatf("self-refresh exit %0d: REFabs after SRX", n), evt_srx_refab - srx_refab_start,
                   NUM_SC * NUM_RANKS);
      repeat (16) @(posedge clk);
      evt_compare_refab($sformatf("after self-refresh exit %0d", n));
    end

    // Stops while refresh runs. The held controller pulls a refresh in at every interval boundary, and its delay
    // after the boundary is measured on one boundary. The clear is then written so that its access phase falls one
    // to six cycles before that delay after the next boundary, so that some REFabs are chosen before the clear and
    // placed after it.
    for (int n = 0; n < EVT_STOPS; n++) begin
      int interval;
      int ahead = n % EVT_STOPS_REFAB + 1;
      longint boundary;
      longint lead = -1;
      longint clear_done;
      int placed = 0;
      interval = (cfg.ref_mode == REF_1X_AB) ? int'(cfg.timing.refi1) / 8 : int'(cfg.timing.refi2) / 8;
      apb_drv.write_ok(REG_CTRL, 32'h3);
      poll_reg($sformatf("stop %0d STATUS.QUIESCENT", n), REG_STATUS, 32'h4, 32'h4, 20000, v);
      boundary = evt_origin + longint'(interval) * ((tb_cycle() + interval - evt_origin) / interval + 1);
      while (tb_cycle() < boundary + interval / 2) @(posedge clk);
      foreach (evt_refab_at[0][i]) begin
        longint delay = evt_refab_at[0][i] - boundary;
        if (delay >= 0 && delay < interval / 2 && (lead < 0 || delay < lead)) lead = delay;
      end
      if (lead < 0) lead = 0;
      boundary += interval;
      while (tb_cycle() < boundary + lead - ahead - 2) @(posedge clk);
      apb_drv.write_ok(REG_CTRL, 32'h0);
      clear_done = tb_cycle();
      t0 = tb_cycle();
      while (dfi_reset_n != '0) begin
        @(posedge clk);
        if (tb_cycle() - t0 > 8)
          tb_fail($sformatf("stop %0d", n), "dfi_reset_n low within 8 cycles of the clear",
                  $sformatf("dfi_reset_n %b", dfi_reset_n));
      end
      repeat (16) @(posedge clk);
      for (int s = 0; s < NUM_SC; s++)
        foreach (evt_refab_at[s][i]) if (evt_refab_at[s][i] >= clear_done) placed++;
      after_clear += placed;
      $display("METRIC %s stop %0d mode %0d REFab delay %0d, clear done %0d after the boundary, REFabs after it %0d",
               test_name, n, cfg.ref_mode, lead, clear_done - boundary, placed);
      evt_compare_all($sformatf("after stop %0d", n));

      // the next power-up, in the REFsb mode for the last stops
      ref_model.clear();
      locks.clear();
      if (n + 1 >= EVT_STOPS_REFAB) cfg.ref_mode = REF_2X_SB;
      if (n + 1 < EVT_STOPS) begin
        dram_cfg = cfg.dram_cfg();
        fw.program_config();
        fw.start();
        evt_traffic();
      end
    end
    need_reached("REFabs placed after an accepted clear", after_clear, 1);
    evt_compare_all("at the end");
    end_checks();
  endtask
