  // refresh and row-hammer settings at the ends of their ranges

  localparam int EXT_TEMP_RANDOM_CYCLES = 6000;
  localparam int EXT_TEMP_OPEN_CYCLES = 8000;
  localparam int EXT_TEMP_REFI1 = 5616;
  localparam int EXT_TEMP_REFI2 = 2808;
  localparam int MIN_LEVEL_FIRST_READS = 8;
  localparam int MIN_LEVEL_SECOND_READS = 16;
  localparam int MIN_LEVEL_RAS = 40;
  localparam int DRAIN_WARM_CYCLES = 2000;
  localparam int DRAIN_READS = 8;
  localparam int WRITE_QUEUE_DEPTH = 64;

  function automatic string ref_mode_name(qs_ref_mode_e mode);
    case (mode)
      REF_2X_AB: return "2x REFab";
      REF_2X_SB: return "2x REFsb";
      default: return "1x REFab";
    endcase
  endfunction

  function automatic string page_policy_name(qs_page_policy_e policy);
    case (policy)
      PAGE_CLOSED: return "closed page";
      PAGE_ADAPTIVE: return "adaptive page";
      default: return "open page";
    endcase
  endfunction

  // A refused start is noted and leaves running clear, so the caller can go on to its next setting after a reset.
  task automatic limit_start(string label, output bit running);
    bit [31:0] v;
    dram_cfg = cfg.dram_cfg();
    fw.program_config();
    apb_drv.write_ok(REG_CTRL, 32'h1);
    repeat (CFG_SETTLE) @(posedge clk);
    apb_drv.read_ok(REG_STATUS, v);
    $display("METRIC %s %s STATUS 0x%08h after START", test_name, label, v);
    running = v[STATUS_RUNNING] && !v[STATUS_CFG_ERR];
    if (!running) begin
      note_fail($sformatf("%s start accepted", label), "STATUS.RUNNING set and STATUS.CFG_ERR clear",
                $sformatf("STATUS 0x%08h in cycle %0d", v, tb_cycle()));
      return;
    end
    poll_reg($sformatf("%s STATUS.INIT_DONE", label), REG_STATUS, 32'h9, 32'hB, 200000, v);
    refresh_check_on = 1'b1;
  endtask

  // JEDEC's extended-temperature intervals in a 2x mode: random traffic, then rows kept open in every bank

  task automatic ext_temp_phase(qs_ref_mode_e mode);
    string label = $sformatf("ref_ext_temp %s", ref_mode_name(mode));
    string target = "rank";
    bit running;
    longint t_begin;
    longint reads_before = 0, reads_after = 0;
    longint worst = -(64'sd1 <<< 40);
    longint refsb_total = 0;
    int fewest = -1;
    int intervals, least;
    int refi = (mode == REF_1X_AB) ? EXT_TEMP_REFI1 : EXT_TEMP_REFI2;
    if (mode == REF_2X_SB) target = "rank and bank index";
    cfg.rank2 = 1'b1;
    cfg.density = DENS_16GB;
    cfg.page_policy = PAGE_OPEN;
    cfg.ref_mode = mode;
    cfg.set_default_map();
    cfg.timing = tb_perf_timing();
    cfg.timing.refi1 = 16'(EXT_TEMP_REFI1);
    cfg.timing.refi2 = 16'(EXT_TEMP_REFI2);
    limit_start(label, running);
    if (!running) return;

    // the device models stop the test at the first credit out of range
    check_dram = 1'b1;
    u_sc0_dram.check_enable(1'b1, 1'b1, 1'b1);
    u_sc1_dram.check_enable(1'b1, 1'b1, 1'b1);
    dram_model(0).stats_clear();
    dram_model(1).stats_clear();
    start_watch();
    t_begin = tb_cycle();
    for (int p = 0; p < NUM_PORTS; p++) reads_before += sb[p].rd_lines;

    // random reads and writes
    add_random_regions(8, 64);
    traffic.queue_depth = 4;
    set_outstanding(8, 8);
    traffic.stop = 0;
    traffic_done = 0;
    fork
      begin
        traffic.run(1000000);
        traffic_done = 1;
      end
    join_none
    repeat (EXT_TEMP_RANDOM_CYCLES) @(posedge clk);
    traffic.stop = 1;
    while (!traffic_done) @(posedge clk);
    wait_all_idle(60000);
    traffic.region_base.delete();
    traffic.region_lines.delete();

    // open rows in every bank of both ranks and both subchannels
    perf_stop = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        open_row_stream(port, 256, 30);
      join_none
    end
    repeat (EXT_TEMP_OPEN_CYCLES) @(posedge clk);
    perf_stop = 1;
    wait_all_idle(60000);
    end_watch();
    for (int p = 0; p < NUM_PORTS; p++) reads_after += sb[p].rd_lines;

    // A credit kept in range from the first boundary to the last leaves at most POSTPONE_MAX + PULLIN_MAX + 1
    // intervals of the window without a refresh of the target.
    intervals = int'((tb_cycle() - t_begin) * 8 / longint'(refi));
    least = intervals - int'(cfg.postpone_max) - int'(cfg.pullin_max) - 2;
    for (int s = 0; s < NUM_SC; s++) begin
      tb_ddr5_device m = dram_model(s);
      string counts = "";
      for (int r = 0; r < NUM_RANKS; r++)
        for (int i = 0; i < ((mode == REF_2X_SB) ? NUM_BA : 1); i++) begin
          int n = int'((mode == REF_2X_SB) ? watch_refsb[s][r][i] : watch_refab[s][r]);
          counts = {counts, $sformatf(" %0d", n)};
          if (fewest < 0 || n < fewest) fewest = n;
        end
      refsb_total += watch_cmds[s][int'(CMD_REFSB)];
      if (m.stat_max_credit > worst) worst = m.stat_max_credit;
      $display("METRIC %s sc%0d credit max %0d min %0d limit %0d -%0d refreshes per target%s REFab %0d REFsb %0d RFM %0d ACT %0d",
               label, s, m.stat_max_credit, m.stat_min_credit, cfg.postpone_max, cfg.pullin_max, counts,
               watch_cmds[s][int'(CMD_REFAB)], watch_cmds[s][int'(CMD_REFSB)],
               watch_cmds[s][int'(CMD_RFMAB)] + watch_cmds[s][int'(CMD_RFMSB)], watch_cmds[s][int'(CMD_ACT)]);
      if (m.stat_max_credit > longint'(cfg.postpone_max))
        note_fail($sformatf("%s sc%0d refresh credit at most POSTPONE_MAX", label, s),
                  $sformatf("every credit at most %0d", cfg.postpone_max), $sformatf("%0d", m.stat_max_credit));
      if (m.stat_min_credit < -longint'(cfg.pullin_max))
        note_fail($sformatf("%s sc%0d refresh credit at least -PULLIN_MAX", label, s),
                  $sformatf("every credit at least -%0d", cfg.pullin_max), $sformatf("%0d", m.stat_min_credit));
    end
    $display("METRIC %s tREFI %0d intervals %0d fewest refreshes %0d least %0d worst credit %0d reads %0d", label,
             refi, intervals, fewest, least, worst, reads_after - reads_before);
    need_reached($sformatf("%s: refreshes to each %s", label, target), fewest, least);
    need_reached($sformatf("%s: refresh postponed to its urgent level", label), int'(worst),
                 int'(cfg.postpone_max) - 1);
    need_reached($sformatf("%s: reads checked", label), int'(reads_after - reads_before), 2000);
    if (mode == REF_2X_SB) need_reached($sformatf("%s: REFsb commands", label), int'(refsb_total), 1);
  endtask

  task automatic test_ref_ext_temp();
    max_cycles = 150000;
    ext_temp_phase(REF_2X_AB);
    refresh_check_on = 1'b0;
    apply_reset(4);
    clear_watch();
    ext_temp_phase(REF_2X_SB);
    end_checks();
  endtask

  // the smallest row-hammer levels, where every ACT asks for a blocking RFM

  // The escalation bound of the row conflict tests with every line in flight counted as waiting on one bank.
  // Each service also waits for the RFM that the previous ACT to the target asked for, and one more RFM is allowed
  // for a request without a block that issues as the wait begins.
  function automatic int min_level_bound(int lines, bit writes);
    int rfm = nck_cycles(int'((cfg.ref_mode == REF_2X_SB) ? cfg.timing.rfmsb : cfg.timing.rfmab) + 2);
    return conflict_bound(cfg.timing, lines - 1, writes) + (lines + 1) * rfm;
  endfunction

  function automatic longint rfm_total();
    return watch_total(CMD_RFMAB) + watch_total(CMD_RFMSB);
  endfunction

  // each port reads random lines at once, and every read is judged from its ARVALID
  task automatic min_level_round(string label, int per_port, output bit served);
    tb_axi_txn reads[$];
    tb_axi_txn late;
    int bound = min_level_bound(per_port * NUM_PORTS, 1'b0);
    int answered = 0;
    longint worst = 0;
    longint t0 = tb_cycle();
    longint acts_before = watch_total(CMD_ACT);
    longint rds_before = watch_total(CMD_RD);
    longint rfms_before = rfm_total();
    set_outstanding(8, per_port);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < per_port; k++) begin
        bit [33:0] l = random_base(1);
        tb_axi_txn t;
        if (!locks.is_ready(l)) preload_line(l, random_line_data());
        t = line_txn(1'b0, l, '1, 8'($urandom_range(3)));
        masters[p].send(t);
        reads.push_back(t);
      end
    forever begin
      answered = 0;
      late = null;
      foreach (reads[i]) begin
        longint from = (reads[i].t_valid != 0) ? reads[i].t_valid : t0;
        if (reads[i].t_resp != 0) begin
          answered++;
          if (reads[i].t_resp - from > worst) worst = reads[i].t_resp - from;
        end else if (late == null && tb_cycle() - from > longint'(bound)) late = reads[i];
      end
      if (answered == reads.size() || late != null) break;
      @(posedge clk);
    end
    served = (late == null);
    $display("METRIC %s reads %0d answered %0d worst %0d bound %0d ACT %0d RD %0d RFM %0d cycles %0d", label,
             reads.size(), answered, worst, bound, watch_total(CMD_ACT) - acts_before, watch_total(CMD_RD) - rds_before,
             rfm_total() - rfms_before, tb_cycle() - t0);
    if (!served)
      note_fail($sformatf("%s read answered within the escalation bound", label),
                $sformatf("every read answered within %0d cycles of its ARVALID", bound),
                $sformatf("%0d of %0d answered by cycle %0d, open: %s, with %0d ACT, %0d RD and %0d RFM on the DFI",
                          answered, reads.size(), tb_cycle(), late.describe(), watch_total(CMD_ACT) - acts_before,
                          watch_total(CMD_RD) - rds_before, rfm_total() - rfms_before));
  endtask

  // (a) ROW_THRESHOLD 1 with ROW_REQ_LEVEL 0, or (b) RAAIMT 1, RAAMMT 2, RH_RAA_DEC 0 and ROW_THRESHOLD 0
  task automatic min_level_setting(bit raa_levels, qs_page_policy_e policy);
    string levels = "row threshold 1";
    string label;
    bit running, served;
    longint rfms_before;
    if (raa_levels) levels = "RAAIMT 1";
    label = $sformatf("rh_min_levels %s %s", levels, page_policy_name(policy));
    cfg.rank2 = 1'b0;
    cfg.set_default_map();
    cfg.page_policy = policy;
    cfg.ref_mode = REF_1X_AB;
    cfg.timing = conflict_timing(MIN_LEVEL_RAS);
    if (raa_levels) begin
      cfg.raaimt = 10'd1;
      cfg.raammt = 10'd2;
      cfg.raa_ref_dec = 10'd0;
      cfg.row_threshold = 16'd0;
      cfg.row_req_level = 16'h300;
    end else begin
      cfg.raaimt = 10'h20;
      cfg.raammt = 10'h60;
      cfg.raa_ref_dec = 10'h20;
      cfg.row_threshold = 16'd1;
      cfg.row_req_level = 16'd0;
    end

    // HAMMER_BUDGET 0 turns throttling off, so no port waits for its hammer bucket
    apb_drv.write_ok(REG_HAMMER0, 32'h0080_0000);
    limit_start(label, running);
    if (!running) return;
    start_watch();
    rfms_before = rfm_total();
    min_level_round($sformatf("%s round 1", label), MIN_LEVEL_FIRST_READS, served);
    if (served) min_level_round($sformatf("%s round 2", label), MIN_LEVEL_SECOND_READS, served);
    if (!served) return;
    wait_all_idle();
    end_watch();
    need_reached($sformatf("%s: RFM commands", label), int'(rfm_total() - rfms_before), 8);
  endtask

  task automatic test_rh_min_levels();
    max_cycles = 80000;
    for (int n = 0; n < 4; n++) begin
      if (n > 0) begin
        refresh_check_on = 1'b0;
        apply_reset(4);
        clear_watch();
      end
      min_level_setting(n[1], n[0] ? PAGE_CLOSED : PAGE_OPEN);
    end
    end_checks();
  endtask

  // full-line writes to random lines from one port, as fast as the write queue takes them
  bit drain_flood_stop;

  task automatic drain_flood(int port);
    while (!drain_flood_stop) begin
      tb_axi_txn t;
      if (masters[port].queued() >= 4) begin
        @(posedge clk);
        continue;
      end
      t = line_txn(1'b1, random_base(1), '1, 8'($urandom_range(3)));
      if (!locks.can_write(t)) begin
        @(posedge clk);
        continue;
      end
      locks.take(t);
      masters[port].send(t);
    end
  endtask

  // ROW_THRESHOLD 1 with a full write queue, so drains keep cutting short the read batches of a high-class read
  task automatic test_rh_min_levels_drain();
    string label = "rh_min_levels_drain";
    bit running;
    int bound;
    longint wrs_waiting = 0;
    longint worst = 0;
    max_cycles = 150000;
    cfg.rank2 = 1'b0;
    cfg.set_default_map();
    cfg.page_policy = PAGE_OPEN;
    cfg.ref_mode = REF_1X_AB;
    cfg.timing = tb_perf_timing();
    cfg.timing.rfmab = 12'd64;
    cfg.row_threshold = 16'd1;
    cfg.row_req_level = 16'd0;

    // port 1 in the high class, no hammer throttling, and no entries kept for the RAS manager
    cfg.qos_port[1] = 32'h0004_0431;
    apb_drv.write_ok(REG_HAMMER0, 32'h0080_0000);
    apb_drv.write_ok(REG_QOS_RAS, 32'h0001_0000);
    limit_start(label, running);
    if (!running) begin
      end_checks();
      return;
    end
    start_watch();
    set_outstanding(16, 4);

    // every write that the queue can hold counted as waiting on the read's bank
    bound = min_level_bound(WRITE_QUEUE_DEPTH + 1, 1'b1);
    drain_flood_stop = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        drain_flood(port);
      join_none
    end
    repeat (DRAIN_WARM_CYCLES) @(posedge clk);

    for (int k = 0; k < DRAIN_READS; k++) begin
      tb_axi_txn r;
      bit [33:0] l;
      longint from;
      longint t0 = tb_cycle();
      longint wrs_before = watch_total(CMD_WR);
      longint acts_before = watch_total(CMD_ACT);
      longint rfms_before = rfm_total();
      do l = random_base(1); while (locks.wr_busy.exists(l));
      if (!locks.is_ready(l)) preload_line(l, random_line_data());
      r = line_txn(1'b0, l, '1, 8'd1);
      masters[1].send(r);
      forever begin
        from = (r.t_valid != 0) ? r.t_valid : t0;
        if (r.t_resp != 0 || tb_cycle() - from > longint'(bound)) break;
        @(posedge clk);
      end
      wrs_waiting += watch_total(CMD_WR) - wrs_before;
      $display("METRIC %s read %0d latency %0d bound %0d WR %0d ACT %0d RFM %0d while it waited", label, k + 1,
               (r.t_resp != 0) ? r.t_resp - from : -1, bound, watch_total(CMD_WR) - wrs_before,
               watch_total(CMD_ACT) - acts_before, rfm_total() - rfms_before);
      if (r.t_resp == 0) begin
        note_fail($sformatf("%s read %0d answered within the escalation bound", label, k + 1),
                  $sformatf("the high-class read answered within %0d cycles of its ARVALID", bound),
                  $sformatf("not answered by cycle %0d, %s, with %0d WR, %0d ACT and %0d RFM on the DFI meanwhile",
                            tb_cycle(), r.describe(), watch_total(CMD_WR) - wrs_before,
                            watch_total(CMD_ACT) - acts_before, rfm_total() - rfms_before));
        drain_flood_stop = 1'b1;
        end_checks();
      end
      if (r.t_resp - from > worst) worst = r.t_resp - from;
      repeat ($urandom_range(50, 200)) @(posedge clk);
    end
    drain_flood_stop = 1'b1;
    wait_all_idle(100000);
    end_watch();
    $display("METRIC %s reads %0d worst %0d bound %0d WR while they waited %0d", label, DRAIN_READS, worst, bound,
             wrs_waiting);
    need_reached($sformatf("%s: WRs while the reads waited", label), int'(wrs_waiting), DRAIN_READS);
    end_checks();
  endtask

  // ROW_THRESHOLD 1 with read batches shorter than tRCD

  localparam int SHORT_BATCH_READS = 8;
  localparam int SHORT_BATCH_ROUNDS = 3;
  localparam int SHORT_BATCH_ESC_AGE = 32;
  localparam int SHORT_BATCH_ROWS = 4096;
  localparam int SHORT_BATCH_CUT_LEAST = 4;

  // full-line writes to random rows of one rank of sc0
  task automatic rank_flood(int port, bit rank);
    while (!drain_flood_stop) begin
      tb_axi_txn t;
      bit [33:0] l;
      if (masters[port].queued() >= 4) begin
        @(posedge clk);
        continue;
      end
      l = coord_line(1'b0, rank, 3'($urandom_range(NUM_BG - 1)), 2'($urandom_range(NUM_BA - 1)),
                     18'($urandom_range(SHORT_BATCH_ROWS - 1)), 7'($urandom_range(127)));
      t = line_txn(1'b1, l, '1, 8'($urandom_range(3)));
      if (!locks.can_write(t)) begin
        @(posedge clk);
        continue;
      end
      locks.take(t);
      masters[port].send(t);
    end
  endtask

  // The drain bound with every write that the queue holds and every read of the round waiting on the read's
  // bank. Both ranks are refreshed, so one refresh of each rank is added for every tREFI1 that the wait spans.
  function automatic int short_batch_bound();
    int bound = min_level_bound(WRITE_QUEUE_DEPTH + SHORT_BATCH_READS, 1'b1);
    int refreshes = 2 * (bound * 8 / int'(cfg.timing.refi1) + 1);
    return bound + (refreshes - 1) * (nck_cycles(int'(cfg.timing.rfc1)) + nck_cycles(int'(cfg.timing.ras)));
  endfunction

  // Writes accepted on ports 1 to 3 less the WRs placed on sc0, sampled each cycle while the rounds run. B follows
  // admission, so the estimate never runs ahead of the queue, and a full estimate means that a drain runs.
  bit short_batch_sampling;
  int short_batch_full_level;
  longint short_batch_b_base;
  longint short_batch_first;
  bit short_batch_full_q[$];
  int short_batch_gaps[$];

  task automatic short_batch_sample();
    int gap = 0;
    short_batch_full_q.delete();
    short_batch_gaps.delete();
    while (short_batch_sampling) begin
      longint accepted;
      bit full;
      @(posedge clk);
      if (short_batch_full_q.size() == 0) short_batch_first = tb_cycle();
      accepted = -short_batch_b_base;
      for (int p = 1; p < NUM_PORTS; p++) accepted += sb[p].b_count;
      full = (accepted - longint'(watch_cmds[0][int'(CMD_WR)]) >= longint'(short_batch_full_level));
      short_batch_full_q.push_back(full);
      if (!full) gap++;
      else if (gap > 0) begin
        short_batch_gaps.push_back(gap);
        gap = 0;
      end
    end
  endtask

  function automatic bit short_batch_full_at(longint cycle);
    longint i = cycle - short_batch_first;
    return (i >= 0 && i < longint'(short_batch_full_q.size())) ? short_batch_full_q[i] : 1'b0;
  endfunction

  function automatic bit short_batch_full_over(longint from_cycle, longint to_cycle);
    for (longint c = from_cycle; c <= to_cycle; c++) if (!short_batch_full_at(c)) return 1'b0;
    return 1'b1;
  endfunction

  typedef struct {
    int openings;
    int lost;
    int crossed;
    int rfm_between;
  } short_batch_count_t;

  // Every ACT of the row of a round's read is an opening. It is lost when its bank closes, by a PRE or a PREab,
  // before any RD to the bank while the write queue stays full from the first cycle in which the RD is legal (one
  // cycle after tRCD, with the ACT in slot 6 and the RD in slot 0) to the close. It has crossed when its RD issues
  // with the queue full in that cycle and the two before, which keeps out an RD at the end of a read batch. Either
  // way the read batch that chose the ACT had turned to a drain before the RD was legal.
  function automatic void short_batch_openings(int mark, tb_coord_t reads[$], output short_batch_count_t n);
    int rcd = nck_cycles(int'(cfg.timing.rcd));
    n = '{default: 0};
    for (int i = mark; i < trace[0].size(); i++) begin
      qs_dfi_cmd_t a = trace[0][i].cmd;
      longint act_cycle = trace[0][i].ck / 8;
      longint end_cycle = -1;
      bit mine = 1'b0;
      bit served = 1'b0;
      bit rfm = 1'b0;
      if (a.cmd != CMD_ACT || a.rank != 1'b0) continue;
      foreach (reads[r])
        if (a.bg == reads[r].bg && a.ba == reads[r].ba && a.row == reads[r].row) mine = 1'b1;
      if (!mine) continue;
      n.openings++;
      for (int j = i + 1; j < trace[0].size() && end_cycle < 0; j++) begin
        qs_dfi_cmd_t c = trace[0][j].cmd;
        bit own_bank = (c.rank == 1'b0 && c.bg == a.bg && c.ba == a.ba);
        if (c.cmd inside {CMD_RFMAB, CMD_RFMSB} && c.rank == 1'b0) rfm = 1'b1;
        if ((c.cmd == CMD_RD && own_bank) || (c.cmd == CMD_PRE && own_bank) ||
            (c.cmd == CMD_PREAB && c.rank == 1'b0)) begin
          end_cycle = trace[0][j].ck / 8;
          served = (c.cmd == CMD_RD);
        end
      end
      if (end_cycle < 0) continue;
      if (served && short_batch_full_over(end_cycle - 2, end_cycle)) n.crossed++;
      else if (!served && end_cycle > act_cycle + longint'(rcd) &&
               short_batch_full_over(act_cycle + longint'(rcd) + 1, end_cycle))
        n.lost++;
      else continue;
      if (rfm) n.rfm_between++;
    end
  endfunction

  // ROW_THRESHOLD 1, two ranks, ports 1 to 3 keeping the write queue full with writes to rank 1, and port 0 in
  // the high class reading rank 0 with MIN_BATCH 1, so every read batch ends when the next write enters
  task automatic test_rh_min_levels_short_batch();
    string label = "rh_min_levels_short_batch";
    bit running;
    int bound;
    int rounds_run = 0;
    short_batch_count_t total = '{default: 0};
    longint worst = 0;
    int gap_sum = 0;
    int gap_max = 0;
    int esc = SHORT_BATCH_ESC_AGE;
    int min_batch = 1;
    int rcd = 0;
    max_cycles = 80000;
    short_batch_full_level = WRITE_QUEUE_DEPTH;
    void'($value$plusargs("short_batch_full=%d", short_batch_full_level));
    void'($value$plusargs("short_batch_esc_age=%d", esc));
    void'($value$plusargs("short_batch_min_batch=%d", min_batch));
    void'($value$plusargs("short_batch_rcd=%d", rcd));
    cfg.rank2 = 1'b1;
    cfg.density = DENS_16GB;
    cfg.set_default_map();
    cfg.page_policy = PAGE_OPEN;
    cfg.ref_mode = REF_1X_AB;
    cfg.timing = tb_perf_timing();
    cfg.timing.rfmab = 12'd64;
    if (rcd > 0) cfg.timing.rcd = 8'(rcd);
    cfg.row_threshold = 16'd1;
    cfg.row_req_level = 16'd0;
    cfg.sched0 = 32'h1000_1030 | (32'(min_batch) << 16);
    cfg.sched1 = {16'(esc), 16'h0008};

    // Port 0 keeps no write entries and the RAS manager none at all, so the writers can fill all 64. The short
    // ESC_AGE escalates the writers that wait at admission, which are then the only ones that may take the last
    // four shared entries, so the queue is full again within a few cycles of each WR.
    cfg.qos_port[0] = 32'h0000_0434;
    apb_drv.write_ok(REG_HAMMER0, 32'h0080_0000);
    apb_drv.write_ok(REG_QOS_RAS, 32'h0001_0000);
    limit_start(label, running);
    if (!running) begin
      end_checks();
      return;
    end
    start_watch();
    trace_start();
    set_outstanding(16, SHORT_BATCH_READS);
    bound = short_batch_bound();

    // the write queue is empty here, and watch_cmds counts the WRs from here on
    short_batch_b_base = 0;
    for (int p = 1; p < NUM_PORTS; p++) short_batch_b_base += sb[p].b_count;
    drain_flood_stop = 1'b0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        rank_flood(port, 1'b1);
      join_none
    end
    repeat (DRAIN_WARM_CYCLES) @(posedge clk);

    short_batch_sampling = 1'b1;
    fork
      short_batch_sample();
    join_none

    for (int k = 0; k < SHORT_BATCH_ROUNDS; k++) begin
      tb_axi_txn reads[$];
      tb_coord_t coords[$];
      short_batch_count_t n;
      tb_axi_txn late = null;
      int answered = 0;
      int mark = trace[0].size();
      longint t0 = tb_cycle();
      longint wrs_before = watch_cmds[0][int'(CMD_WR)];
      longint rfms_before = rfm_total();

      // one read in each bank group of rank 0, to a random bank and row
      for (int g = 0; g < NUM_BG; g++) begin
        bit [33:0] l = coord_line(1'b0, 1'b0, 3'(g), 2'($urandom_range(NUM_BA - 1)),
                                  18'($urandom_range(SHORT_BATCH_ROWS - 1)), 7'($urandom_range(127)));
        tb_axi_txn t;
        if (!locks.is_ready(l)) preload_line(l, random_line_data());
        t = line_txn(1'b0, l, '1, 8'($urandom_range(3)));
        masters[0].send(t);
        reads.push_back(t);
        coords.push_back(cfg.decode(l));
      end

      forever begin
        answered = 0;
        late = null;
        foreach (reads[i]) begin
          longint from = (reads[i].t_valid != 0) ? reads[i].t_valid : t0;
          if (reads[i].t_resp != 0) begin
            answered++;
            if (reads[i].t_resp - from > worst) worst = reads[i].t_resp - from;
          end else if (late == null && tb_cycle() - from > longint'(bound)) late = reads[i];
        end
        if (answered == reads.size() || late != null) break;
        @(posedge clk);
      end
      rounds_run++;

      short_batch_openings(mark, coords, n);
      total.openings += n.openings;
      total.lost += n.lost;
      total.crossed += n.crossed;
      total.rfm_between += n.rfm_between;
      $display("METRIC %s round %0d reads %0d answered %0d bound %0d openings %0d lost %0d crossed %0d rfm_between %0d WR %0d RFM %0d cycles %0d",
               label, k + 1, reads.size(), answered, bound, n.openings, n.lost, n.crossed, n.rfm_between,
               watch_cmds[0][int'(CMD_WR)] - wrs_before, rfm_total() - rfms_before, tb_cycle() - t0);
      if (late != null) begin
        note_fail($sformatf("%s read answered within the escalation bound", label),
                  $sformatf("every read of round %0d answered within %0d cycles of its ARVALID", k + 1, bound),
                  $sformatf("%0d of %0d answered by cycle %0d, open: %s, with %0d openings of the round's rows, %0d of them closed in a drain before their RD",
                            answered, reads.size(), tb_cycle(), late.describe(), n.openings, n.lost));
        break;
      end
      repeat ($urandom_range(50, 200)) @(posedge clk);
    end
    short_batch_sampling = 1'b0;

    // without the flood the drains end, so the reads of a round that was cut off must still be answered
    drain_flood_stop = 1'b1;
    wait_all_idle(100000);
    end_watch();
    trace_on = 1'b0;
    foreach (short_batch_gaps[i]) begin
      gap_sum += short_batch_gaps[i];
      if (short_batch_gaps[i] > gap_max) gap_max = short_batch_gaps[i];
    end
    $display("METRIC %s rounds %0d worst %0d bound %0d openings %0d lost %0d crossed %0d rfm_between %0d full %0d of %0d cycles, %0d gaps of mean %0.1f max %0d",
             label, rounds_run, worst, bound, total.openings, total.lost, total.crossed, total.rfm_between,
             short_batch_full_q.sum() with (int'(item)), short_batch_full_q.size(), short_batch_gaps.size(),
             (short_batch_gaps.size() > 0) ? real'(gap_sum) / real'(short_batch_gaps.size()) : 0.0, gap_max);
    need_reached($sformatf("%s: read rows opened before a drain that came within tRCD", label),
                 total.lost + total.crossed, SHORT_BATCH_CUT_LEAST);
    end_checks();
  endtask

  task automatic run_limit_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "ref_ext_temp": test_ref_ext_temp();
      "rh_min_levels": test_rh_min_levels();
      "rh_min_levels_drain": test_rh_min_levels_drain();
      "rh_min_levels_short_batch": test_rh_min_levels_short_batch();
      default: known = 1'b0;
    endcase
  endtask
