  // start-time timing checks

  localparam bit [31:0] CAUSE_TRTRS = 32'h1 << 16;
  localparam bit [31:0] CAUSE_LONG_BELOW_SHORT = 32'h1 << 17;
  localparam bit [31:0] STATUS_JUDGED = 32'hFFFF_FF0B;
  localparam int CFG_SETTLE = 20;
  localparam int CFG_STOPPED_WATCH = 200;

  function automatic longint dfi_command_total();
    longint total = 0;
    foreach (u_sc0_mon.cmd_count[i]) total += u_sc0_mon.cmd_count[i] + u_sc1_mon.cmd_count[i];
    return total;
  endfunction

  // a refused start leaves the controller stopped, so no command and dfi_reset_n held low
  task automatic cfg_refused(string label, qs_timing_cfg_t timing, bit [31:0] cause);
    bit [31:0] v;
    bit [31:0] regs[11];
    bit err;
    longint commands_before;
    cfg.timing = timing;
    fw.program_config();
    commands_before = dfi_command_total();
    apb_drv.write_ok(REG_CTRL, 32'h1);
    repeat (CFG_SETTLE) @(posedge clk);
    apb_drv.read_ok(REG_STATUS, v);
    $display("METRIC %s %s STATUS 0x%08h expected 0x%08h", test_name, label, v, cause | (32'h1 << STATUS_CFG_ERR));
    check_reg($sformatf("%s STATUS after START", label), v, cause | (32'h1 << STATUS_CFG_ERR), STATUS_JUDGED);
    reg_expect(REG_INT_STATUS, 32'h20, 32'h20);

    // the Q registers stay locked while START is set
    timing_regs(timing, regs);
    apb_drv.write(REG_TIMING0 + 12'h010, regs[4] ^ 32'h1, err);
    if (!err) tb_fail($sformatf("%s TIMING4 write after a refused start", label), "PSLVERR", "OKAY");
    reg_expect(REG_TIMING0 + 12'h010, regs[4]);

    for (int i = 0; i < CFG_STOPPED_WATCH; i++) begin
      @(posedge clk);
      if (dfi_reset_n != '0)
        tb_fail($sformatf("%s stopped", label), "dfi_reset_n low after a refused start",
                $sformatf("dfi_reset_n %b in cycle %0d", dfi_reset_n, tb_cycle()));
    end
    if (dfi_command_total() != commands_before)
      tb_fail($sformatf("%s stopped", label), "no DFI command after a refused start",
              $sformatf("%0d commands", dfi_command_total() - commands_before));
    apb_drv.read_ok(REG_STATUS, v);
    check_reg($sformatf("%s STATUS while refused", label), v, cause | (32'h1 << STATUS_CFG_ERR), STATUS_JUDGED);

    // the cause is kept when START is cleared
    apb_drv.write_ok(REG_CTRL, 32'h0);
    repeat (4) @(posedge clk);
    apb_drv.read_ok(REG_STATUS, v);
    check_reg($sformatf("%s STATUS after START is cleared", label), v, cause | (32'h1 << STATUS_CFG_ERR),
              STATUS_JUDGED);
    apb_drv.write_ok(REG_INT_STATUS, 32'h20);
    reg_expect(REG_INT_STATUS, 32'h0, 32'h20);
  endtask

  // an accepted start clears the cause, runs power-up, and is stopped again through HOLD
  task automatic cfg_accepted(string label, qs_timing_cfg_t timing);
    bit [31:0] v;
    longint t0;
    cfg.timing = timing;
    dram_cfg = cfg.dram_cfg();
    fw.program_config();
    apb_drv.write_ok(REG_CTRL, 32'h1);
    repeat (CFG_SETTLE) @(posedge clk);
    apb_drv.read_ok(REG_STATUS, v);
    $display("METRIC %s %s STATUS 0x%08h expected 0x%08h", test_name, label, v, 32'h1 << STATUS_RUNNING);
    check_reg($sformatf("%s STATUS after START", label), v, 32'h1 << STATUS_RUNNING,
              STATUS_JUDGED & ~(32'h1 << STATUS_INIT_DONE));
    reg_expect(REG_INT_STATUS, 32'h0, 32'h20);
    poll_reg($sformatf("%s STATUS.INIT_DONE", label), REG_STATUS, 32'h9, 32'hB, 200000, v);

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
    reg_expect(REG_STATUS, 32'h0, 32'h1);
  endtask

  task automatic test_cfg_start_timing();
    qs_timing_cfg_t base = tb_perf_timing();
    qs_timing_cfg_t t;
    tb_axi_txn w[$];
    tb_axi_txn r[$];
    max_cycles = 400000;

    // tRTRS at most 8 nCK
    t = base;
    t.rtrs = 8'd9;
    cfg_refused("tRTRS 9", t, CAUSE_TRTRS);
    t.rtrs = 8'd8;
    cfg_accepted("tRTRS 8", t);

    // each long timing at least its short one
    t = base;
    t.rrd_l = t.rrd_s - 8'd1;
    cfg_refused("tRRD_L one below tRRD_S", t, CAUSE_LONG_BELOW_SHORT);
    t.rrd_l = t.rrd_s;
    cfg_accepted("tRRD_L equal to tRRD_S", t);

    t = base;
    t.ccd_l = t.ccd_s - 8'd1;
    cfg_refused("tCCD_L one below tCCD_S", t, CAUSE_LONG_BELOW_SHORT);
    t.ccd_l = t.ccd_s;
    cfg_accepted("tCCD_L equal to tCCD_S", t);

    t = base;
    t.wtr_s = t.wtr_l + 8'd1;
    cfg_refused("tWTR_L one below tWTR_S", t, CAUSE_LONG_BELOW_SHORT);
    t.wtr_s = t.wtr_l;
    cfg_accepted("tWTR_L equal to tWTR_S", t);

    // both causes at once
    t = base;
    t.rtrs = 8'd9;
    t.ccd_l = t.ccd_s - 8'd1;
    cfg_refused("tRTRS 9 and tCCD_L below tCCD_S", t, CAUSE_TRTRS | CAUSE_LONG_BELOW_SHORT);

    // the legal set again, with traffic on every port
    cfg.timing = base;
    bring_up();
    for (int i = 0; i < 16; i++) begin
      tb_axi_txn t_write;
      write_line(i % NUM_PORTS, 34'(64 * i + 5), '1, t_write, 0);
      w.push_back(t_write);
    end
    foreach (w[i]) wait_done(w[i]);
    for (int i = 0; i < 16; i++) begin
      tb_axi_txn t_read;
      read_line((i + 1) % NUM_PORTS, 34'(64 * i + 5), t_read, 0);
      r.push_back(t_read);
    end
    foreach (r[i]) wait_done(r[i]);
  endtask

  // start-time checks of reserved encodings and of the refresh values of each mode

  localparam bit [31:0] CAUSE_RESERVED = 32'h1 << 11;
  localparam bit [31:0] CAUSE_ZERO_TIMING = 32'h1 << 12;
  localparam bit [31:0] CAUSE_REFRESH_LIMIT = 32'h1 << 14;

  // As cfg_refused, but every check is noted, so that each case is reported. A start that is taken instead is
  // ended with a reset, which gives the next case a clean controller.
  task automatic start_refused(string label, bit [31:0] cause);
    bit [31:0] v;
    bit [31:0] int_status;
    bit [31:0] regs[11];
    bit [31:0] expected = cause | (32'h1 << STATUS_CFG_ERR);
    bit err;
    longint commands_before;
    fw.program_config();
    commands_before = dfi_command_total();
    apb_drv.write_ok(REG_CTRL, 32'h1);
    repeat (CFG_SETTLE) @(posedge clk);
    apb_drv.read_ok(REG_STATUS, v);
    apb_drv.read_ok(REG_INT_STATUS, int_status);
    $display("METRIC %s %s STATUS 0x%08h expected 0x%08h INT_STATUS 0x%03h", test_name, label, v, expected,
             int_status);
    if ((v & STATUS_JUDGED) != expected)
      note_fail($sformatf("%s STATUS after START", label), $sformatf("0x%08h (mask 0x%08h)", expected, STATUS_JUDGED),
                $sformatf("0x%08h", v));
    if (!int_status[5])
      note_fail($sformatf("%s interrupt cause 5", label), "INT_STATUS bit 5 set", $sformatf("0x%03h", int_status));
    if (v[STATUS_RUNNING]) begin
      apply_reset(8);
      return;
    end

    // the Q registers stay locked while START is set
    timing_regs(cfg.timing, regs);
    apb_drv.write(REG_TIMING0 + 12'h010, regs[4] ^ 32'h1, err);
    if (!err) note_fail($sformatf("%s TIMING4 write after a refused start", label), "PSLVERR", "OKAY");

    for (int i = 0; i < CFG_STOPPED_WATCH; i++) begin
      @(posedge clk);
      if (dfi_reset_n != '0) begin
        note_fail($sformatf("%s stopped", label), "dfi_reset_n low after a refused start",
                  $sformatf("dfi_reset_n %b in cycle %0d", dfi_reset_n, tb_cycle()));
        break;
      end
    end
    if (dfi_command_total() != commands_before)
      note_fail($sformatf("%s stopped", label), "no DFI command after a refused start",
                $sformatf("%0d commands", dfi_command_total() - commands_before));

    // the cause is kept when START is cleared
    apb_drv.write_ok(REG_CTRL, 32'h0);
    repeat (4) @(posedge clk);
    apb_drv.read_ok(REG_STATUS, v);
    if ((v & STATUS_JUDGED) != expected)
      note_fail($sformatf("%s STATUS after START is cleared", label),
                $sformatf("0x%08h (mask 0x%08h)", expected, STATUS_JUDGED), $sformatf("0x%08h", v));
    apb_drv.write_ok(REG_INT_STATUS, 32'h20);
    apb_drv.read_ok(REG_INT_STATUS, int_status);
    if (int_status[5]) note_fail($sformatf("%s interrupt cause 5 cleared", label), "INT_STATUS bit 5 clear", "set");
  endtask

  task automatic test_cfg_start_reserved();
    tb_axi_txn w, r;
    max_cycles = 200000;
    cfg.page_policy = qs_page_policy_e'(2'd3);
    start_refused("PAGE_POLICY 3", CAUSE_RESERVED);
    cfg.page_policy = PAGE_OPEN;
    cfg.ecc_mode = qs_ecc_mode_e'(2'd3);
    start_refused("ECC_MODE 3", CAUSE_RESERVED);
    cfg.page_policy = qs_page_policy_e'(2'd3);
    start_refused("ECC_MODE 3 and PAGE_POLICY 3", CAUSE_RESERVED);
    cfg.ecc_mode = ECC_CORRECT;
    cfg.page_policy = PAGE_ADAPTIVE;
    cfg_accepted("PAGE_POLICY 2", cfg.timing);
    end_checks();

    cfg.page_policy = PAGE_OPEN;
    bring_up();
    write_line(1, 34'h123, '1, w);
    read_line(2, 34'h123, r);
  endtask

  // the 2x values must be nonzero in the 2x modes, and tRFCsb with REFsb
  task automatic test_cfg_start_refresh_zero();
    qs_timing_cfg_t base = tb_perf_timing();
    qs_timing_cfg_t t;
    tb_axi_txn w, r;
    max_cycles = 300000;

    cfg.ref_mode = REF_2X_AB;
    cfg.timing = base;
    cfg.timing.rfc2 = '0;
    start_refused("REF_MODE 1 tRFC2 0", CAUSE_ZERO_TIMING);

    cfg.ref_mode = REF_2X_SB;
    cfg.timing = base;
    cfg.timing.rfcsb = '0;
    start_refused("REF_MODE 2 tRFCsb 0", CAUSE_ZERO_TIMING);

    cfg.timing = base;
    cfg.timing.rfc2 = '0;
    start_refused("REF_MODE 2 tRFC2 0", CAUSE_ZERO_TIMING);

    // the exit condition of a zero interval fails as well
    cfg.ref_mode = REF_2X_AB;
    cfg.timing = base;
    cfg.timing.refi2 = '0;
    start_refused("REF_MODE 1 tREFI2 0", CAUSE_ZERO_TIMING | CAUSE_REFRESH_LIMIT);

    cfg.ref_mode = REF_2X_SB;
    start_refused("REF_MODE 2 tREFI2 0", CAUSE_ZERO_TIMING | CAUSE_REFRESH_LIMIT);

    // values that the mode does not use may be zero
    cfg.ref_mode = REF_1X_AB;
    t = base;
    t.rfc2 = '0;
    t.refi2 = '0;
    t.rfcsb = '0;
    cfg_accepted("REF_MODE 0 with zero tRFC2, tREFI2 and tRFCsb", t);
    cfg.ref_mode = REF_2X_AB;
    t = base;
    t.rfcsb = '0;
    cfg_accepted("REF_MODE 1 tRFCsb 0", t);
    end_checks();

    cfg.ref_mode = REF_1X_AB;
    cfg.timing = base;
    bring_up();
    write_line(3, 34'h321, '1, w);
    read_line(0, 34'h321, r);
  endtask

  // Ports 0 and 1 read their own rows of one bank, 32 reads outstanding each, so a miss of the other port waits
  // through every streak of row hits and each streak is cut at the hit cap. HIT_CAP is lowered while the reads run.
  // The specification leaves the register block's delay open, so streaks whose ACT comes 16 or more cycles after
  // the write are judged. On every seed but 1 the bank, the rows, the order of the columns, the new cap and the
  // time of the write are drawn.
  localparam int HITCAP_HIGH = 16;
  localparam int HITCAP_PHASE = 5000;
  localparam int HITCAP_SETTLE = 16;

  task automatic test_sched_hit_cap_write();
    longint t_write;
    int run = 0;
    bit run_after = 0;
    longint run_ck = 0;
    int longest_before = 0, longest_after = 0;
    int streaks_before = 0, streaks_after = 0;
    longint longest_after_ck = 0;
    bit drawn = (seed != 1);
    bit sc = drawn ? 1'($urandom_range(1)) : 1'b0;
    bit rank = drawn ? 1'($urandom_range(1)) : 1'b0;
    bit [2:0] bg = drawn ? 3'($urandom_range(7)) : 3'd0;
    bit [1:0] ba = drawn ? 2'($urandom_range(3)) : 2'd0;
    int row = drawn ? $urandom_range(1024, 60000) : 3000;
    int low_cap = drawn ? $urandom_range(1, 4) : 2;
    int before_write = HITCAP_PHASE + (drawn ? $urandom_range(1000) : 0);
    $display("METRIC hit_cap_write sc%0d rank %0d bg %0d ba %0d rows %0d and %0d, cap %0d to %0d after %0d cycles", sc,
             rank, bg, ba, row, row + 8, HITCAP_HIGH, low_cap, before_write);
    cfg.sched0[29:24] = 6'(HITCAP_HIGH);
    bring_up();
    for (int p = 0; p < 2; p++) begin
      port_list[p].delete();
      for (int c = 0; c < 128; c++) begin
        bit [33:0] l = coord_line(sc, rank, bg, ba, 18'(row + 8 * p), 7'(c));
        preload_line(l, random_line_data());
        port_list[p].push_back(l);
      end
      if (drawn) port_list[p].shuffle();
      port_mode[p] = PM_LIST;
      port_depth[p] = 8;
    end
    set_outstanding(16, 32);
    start_drivers();
    repeat (1000) @(posedge clk);
    trace_start();
    repeat (before_write) @(posedge clk);
    apb_drv.write_ok(REG_SCHED0, {cfg.sched0[31:30], 6'(low_cap), cfg.sched0[23:0]});
    t_write = tb_cycle();
    repeat (HITCAP_PHASE) @(posedge clk);
    trace_on = 1'b0;
    stop_drivers();

    // CASes per ACT of the shared bank
    for (int i = 0; i <= trace[sc].size(); i++) begin
      bit last = (i == trace[sc].size());
      qs_dfi_cmd_t c;
      if (!last) begin
        c = trace[sc][i].cmd;
        if (c.rank != rank || c.bg != bg || c.ba != ba) continue;
        if (c.cmd inside {CMD_RD, CMD_WR}) run++;
      end
      if (last || c.cmd == CMD_ACT) begin
        if (run > 0 && run_after) begin
          streaks_after++;
          if (run > longest_after) begin
            longest_after = run;
            longest_after_ck = run_ck;
          end
        end else if (run > 0 && run_ck < 8 * t_write) begin
          streaks_before++;
          if (run > longest_before) longest_before = run;
        end
        if (last) break;
        run = 0;
        run_ck = trace[sc][i].ck;
        run_after = (trace[sc][i].ck >= 8 * (t_write + HITCAP_SETTLE));
      end
    end
    $display("METRIC hit_cap_write streaks before %0d longest %0d cap %0d, after %0d longest %0d cap %0d", streaks_before,
             longest_before, HITCAP_HIGH, streaks_after, longest_after, low_cap);
    if (longest_before > HITCAP_HIGH)
      note_fail("hit cap before the write", $sformatf("at most %0d CASes per ACT", HITCAP_HIGH),
                $sformatf("%0d", longest_before));
    if (longest_after > low_cap)
      note_fail("hit cap after the write", $sformatf("at most %0d CASes per ACT from cycle %0d", low_cap,
                                                     t_write + HITCAP_SETTLE),
                $sformatf("%0d in the streak opened at nCK %0d", longest_after, longest_after_ck));
    need_reached("hit_cap_write: a streak above the new cap before the write", longest_before, low_cap + 2);
    need_reached("hit_cap_write: streaks after the write", streaks_after, 50);
    end_checks();
  endtask
