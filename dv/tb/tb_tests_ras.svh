  // registers added with the power states, marking and scrub status
  localparam logic [11:0] ADDR_PWR_ZQ = 12'h0E8;
  localparam logic [11:0] ADDR_PWR_STATUS = 12'h0EC;
  localparam logic [11:0] ADDR_RAS_MARK = 12'h138;
  localparam logic [11:0] ADDR_SCRUB_STATUS = 12'h13C;

  localparam bit [31:0] CTRL_START = 32'h1;
  localparam bit [31:0] CTRL_SR_REQ = 32'h4;

  bit ras_stop;
  bit [33:0] ras_pool[$];

  // fault and backdoor helpers

  function automatic bit [11:0] mark_addr(bit sc, bit rank);
    return REG_MARK0 + 12'(4 * (2 * int'(sc) + int'(rank)));
  endfunction

  function automatic logic [639:0] stored_line(bit [33:0] line);
    tb_coord_t c = cfg.decode(line);
    logic [639:0] burst;
    if (c.sc == 1'b0) u_sc0_dram.backdoor_read(c.rank, c.bg, c.ba, c.row, c.col, burst);
    else u_sc1_dram.backdoor_read(c.rank, c.bg, c.ba, c.row, c.col, burst);
    return burst;
  endfunction

  function automatic void inject_stuck(bit [33:0] line, int bit_index, bit value);
    tb_coord_t c = cfg.decode(line);
    if (c.sc == 1'b0) u_sc0_dram.inject_stuck(c.rank, c.bg, c.ba, c.row, c.col, bit_index, value);
    else u_sc1_dram.inject_stuck(c.rank, c.bg, c.ba, c.row, c.col, bit_index, value);
  endfunction

  // adds the error value to codeword symbol s of the stored burst
  function automatic void corrupt_symbol(bit [33:0] line, int s, bit [7:0] value);
    for (int b = 0; b < 8; b++) if (value[b]) inject_flip(line, tb_rs_code::symbol_bit(s, b));
  endfunction

  function automatic bit [7:0] nonzero_byte();
    return 8'($urandom_range(1, 255));
  endfunction

  // a line with known contents that the reference model does not track
  function automatic void plant_line(bit [33:0] line, bit [511:0] data);
    tb_coord_t c = cfg.decode(line);
    logic [639:0] burst = tb_rs_code::line_to_burst(data);
    if (c.sc == 1'b0) u_sc0_dram.backdoor_write(c.rank, c.bg, c.ba, c.row, c.col, burst);
    else u_sc1_dram.backdoor_write(c.rank, c.bg, c.ba, c.row, c.col, burst);
    locks.mark_ready(line);
  endfunction

  function automatic bit [30:0] checker_key(tb_coord_t c);
    return {c.rank, c.bg, c.ba, c.row, c.col};
  endfunction

  function automatic bit [33:0] random_line(bit sc, bit rank, int rows);
    return coord_line(sc, rank, 3'($urandom()), 2'($urandom()), 18'($urandom_range(rows - 1)), 7'($urandom()));
  endfunction

  function automatic int rank_state(bit [31:0] pwr_status, bit sc, bit rank);
    return int'(pwr_status[2*(2*int'(sc)+int'(rank))+:2]);
  endfunction

  // traffic

  // reads and full-line writes over a pool of preloaded lines, four requests queued per port
  task automatic pool_stream(int port, int write_pct);
    while (!ras_stop) begin
      tb_axi_txn t;
      bit [33:0] l;
      while (masters[port].queued() >= 4 && !ras_stop) @(posedge clk);
      if (ras_stop) break;
      l = ras_pool[$urandom_range(ras_pool.size() - 1)];
      if ($urandom_range(99) < write_pct && !locks.wr_busy.exists(l)) begin
        t = line_txn(1'b1, l, '1, 8'(4 + $urandom_range(3)));
        locks.take(t);
      end else begin
        t = line_txn(1'b0, l, '1, 8'($urandom_range(3)));
      end
      masters[port].send(t);
    end
  endtask

  task automatic start_pool_traffic(int write_pct);
    ras_stop = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        pool_stream(port, write_pct);
      join_none
    end
  endtask

  function automatic void build_pool(int count, int rows);
    ras_pool.delete();
    for (int i = 0; i < count; i++) begin
      bit [33:0] l = random_line(1'($urandom()), 1'($urandom()), rows);
      if (!locks.is_ready(l)) begin
        preload_line(l, random_line_data());
        ras_pool.push_back(l);
      end
    end
  endfunction

  // the largest RAA thresholds that JEDEC allows (RAAIMT 80, RAAMMT six times that). Tests that saturate
  // random rows use them, so their ECC and power figures do not depend on RFM, which row-hammer tests cover.
  function automatic void wide_raa();
    cfg.raaimt = 10'd80;
    cfg.raammt = 10'd480;
  endfunction

  task automatic window_util(int length, output real util[NUM_SC]);
    u_sc0_mon.clear_counts();
    u_sc1_mon.clear_counts();
    window_on = 1'b1;
    repeat (length) @(posedge clk);
    window_on = 1'b0;
    util[0] = u_sc0_mon.utilization();
    util[1] = u_sc1_mon.utilization();
  endtask

  task automatic poll_reg(string what, bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, int timeout_cycles,
                          output bit [31:0] seen);
    longint t0 = tb_cycle();
    do begin
      apb_drv.read_ok(addr, seen);
      if ((seen & mask) == (expected & mask)) return;
      repeat (8) @(posedge clk);
    end while (tb_cycle() - t0 < timeout_cycles);
    tb_fail(what, $sformatf("register 0x%03h = 0x%08h under mask 0x%08h within %0d cycles", addr, expected, mask,
                            timeout_cycles), $sformatf("0x%08h", seen));
  endtask

  // ecc and ras tests

  task automatic device_fail_switch(bit auto_mark);
    real util_before[NUM_SC], util_unmarked[NUM_SC], util_after[NUM_SC];
    bit [31:0] v;
    bit sc = 1'($urandom());
    bit rank = 1'($urandom());
    int dev = $urandom_range(9);
    longint fail_ck;
    string tag = auto_mark ? "automark" : "midburst";

    // automatic marking needs the device's errors on two rows, which the first lines provide
    cfg.ras_cfg = auto_mark ? 32'h0003_0010 : 32'h0002_0400;
    wide_raa();
    bring_up();
    apb_drv.write_ok(ADDR_RAS_MARK, 32'h1000_0002);
    apb_drv.write_ok(REG_INT_ENABLE, 32'h4);
    build_pool(3000, 1024);
    set_outstanding(8, 16);
    start_pool_traffic(20);
    repeat (2000) @(posedge clk);
    window_util(6000, util_before);

    // fail from the middle of the next burst returned by the rank
    do begin
      @(posedge clk);
      if (sc == 1'b0) fail_ck = u_sc0_dram.device.fail_device_mid_burst(rank, dev, 0);
      else fail_ck = u_sc1_dram.device.fail_device_mid_burst(rank, dev, 0);
    end while (fail_ck == -(64'sd1 <<< 40));
    $display("METRIC ecc_%s failed sc%0d rank %0d device %0d from nCK %0d (cycle %0d)", tag, sc, rank, dev, fail_ck,
             tb_cycle());
    window_util(3000, util_unmarked);

    // the switch to erasure decoding
    if (auto_mark) begin
      poll_reg("automatic mark of the failed device", mark_addr(sc, rank), 32'h1, 32'h1, 40000, v);
      check_reg("MARK device", v, {24'd0, 4'(dev), 4'h1}, 32'hF1);
      reg_expect(REG_INT_STATUS, 32'h4, 32'h4);
      if (!irq) tb_fail("irq", "irq high with cause 2 enabled", "low");
    end else begin
      apb_drv.write_ok(mark_addr(sc, rank), {24'd0, 4'(dev), 4'h1});
    end
    $display("METRIC ecc_%s marked at cycle %0d", tag, tb_cycle());
    repeat (1000) @(posedge clk);
    window_util(6000, util_after);
    ras_stop = 1;
    wait_all_idle();

    // every line once more, after the traffic
    foreach (ras_pool[i]) begin
      tb_axi_txn r;
      if (i % 8 != 0) continue;
      read_line(i % 4, ras_pool[i], r, 0);
      while (masters[i % 4].queued() >= 4) @(posedge clk);
    end
    wait_all_idle();

    for (int s = 0; s < NUM_SC; s++)
      $display("METRIC util_ecc_%s sc%0d before %0.3f unmarked %0.3f marked %0.3f ratio %0.3f target 0.50", tag, s,
               util_before[s], util_unmarked[s], util_after[s], util_after[s] / util_before[s]);
    for (int s = 0; s < NUM_SC; s++) begin
      if (util_after[s] <= 0.5 * util_before[s])
        tb_fail($sformatf("utilization with a mark, sc%0d", s), $sformatf("more than half of %0.3f", util_before[s]),
                $sformatf("%0.3f", util_after[s]));
    end
    u_cov.hit(u_cov.SCN_ECC_CORRECTED);
  endtask

  task automatic test_ecc_device_fail_midburst();
    device_fail_switch(1'b0);
  endtask

  task automatic test_ecc_device_fail_automark();
    device_fail_switch(1'b1);
  endtask

  // eight erasures leave eight check symbols, so 2e <= 8 corrects up to four further symbol errors and
  // five lie outside the decoding radius of every codeword near the sent one
  task automatic test_ecc_erasure_plus4();
    bit sc = 1'b1;
    bit rank = 1'($urandom());
    int marked = $urandom_range(9);
    bit [31:0] v;
    int port = 0;
    cfg.ras_cfg = 32'h0000_0400;
    bring_up();
    apb_drv.write_ok(mark_addr(sc, rank), {24'd0, 4'(marked), 4'h1});
    reg_expect(mark_addr(sc, rank), {24'd0, 4'(marked), 4'h1}, 32'hF1);

    for (int extra = 0; extra <= 5; extra++) begin
      for (int n = 0; n < 6; n++) begin
        tb_axi_txn r;
        bit [33:0] line = random_line(sc, rank, 65536);
        int others[$];
        while (locks.is_ready(line)) line = random_line(sc, rank, 65536);
        preload_line(line, random_line_data());

        // the marked device returns garbage on every symbol
        for (int j = 0; j < 8; j++) corrupt_symbol(line, 8 * marked + j, nonzero_byte());

        // further errors on distinct symbols outside it, clustered in one device on odd lines
        for (int s = 0; s < 80; s++) if (s / 8 != marked) others.push_back(s);
        others.shuffle();
        if (n % 2 == 1) begin
          int d = (marked + 1 + $urandom_range(8)) % 10;
          others.delete();
          for (int j = 0; j < 8; j++) others.push_back(8 * d + j);
          others.shuffle();
        end
        for (int k = 0; k < extra; k++) corrupt_symbol(line, others[k], nonzero_byte());
        if (extra == 5) ref_model.add_fault(line, tb_cycle());

        if (n % 2 == 1) $display("erasure plus %0d: line 0x%09h, marked device %0d, further errors in one device", extra,
                                 line, marked);
        else $display("erasure plus %0d: line 0x%09h, marked device %0d, further errors spread", extra, line, marked);
        read_line(port, line, r);
        port = (port + 1) % 4;
        if (extra <= 4 && r.groups[0].resp != RESP_OKAY)
          tb_fail($sformatf("erasure plus %0d", extra), "OKAY", $sformatf("RRESP %0d", r.groups[0].resp));
        if (extra == 5) u_cov.hit(u_cov.SCN_ECC_UNCORRECTABLE);
        else u_cov.hit(u_cov.SCN_ECC_CORRECTED);
      end
      if (extra == 4) reg_expect(REG_INT_STATUS, 32'h0, 32'h2);
    end
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2);
    apb_drv.read_ok(REG_ERR_LAST_INFO, v);
    check_reg("ERR_LAST_INFO after five further errors", v, {28'd0, sc, 2'd1, 1'b1}, 32'hF);

    // the other rank has no mark, so a whole bad device there goes to the iterative decoder
    for (int n = 0; n < 4; n++) begin
      tb_axi_txn r;
      bit [33:0] line = random_line(sc, ~rank, 65536);
      while (locks.is_ready(line)) line = random_line(sc, ~rank, 65536);
      preload_line(line, random_line_data());
      for (int j = 0; j < 8; j++) corrupt_symbol(line, 8 * marked + j, nonzero_byte());
      read_line(n, line, r);
    end
  endtask

  // received words within distance 8 of some codeword make up at most
  // sum(i = 0..8) C(80, i) 255^i / 256^16 of all words, about 1.5e-9. A two-device error leaves the
  // syndrome close to uniform, so that fraction bounds the miscorrection rate of a bounded-distance decoder.
  function automatic real miscorrection_bound();
    real sum = 0.0;
    real term = 1.0;
    for (int i = 0; i <= 8; i++) begin
      if (i > 0) term = term * real'(80 - i + 1) / real'(i) * 255.0;
      sum += term;
    end
    return sum / (256.0 ** 16);
  endfunction

  task automatic test_ecc_two_device_rate();
    localparam int LINES = 1600;
    tb_axi_txn reads[$];
    bit [511:0] sent[$];
    int detected = 0, miscorrected = 0, corrected = 0, bad_resp = 0, no_user = 0;
    bit watch_r = 1;
    real bound = miscorrection_bound();
    real rate;
    cfg.ras_cfg = 32'h0000_0400;
    bring_up();
    set_outstanding(8, 8);

    // the lines are outside the reference model, so RUSER is watched on the ports
    fork
      while (watch_r) begin
        @(posedge clk);
        for (int p = 0; p < NUM_PORTS; p++) if (rvalid[p] && rready[p] && rresp[p] == RESP_SLVERR && !ruser[p]) no_user++;
      end
    join_none

    for (int i = 0; i < LINES; i++) begin
      bit [33:0] line = random_line(1'(i), 1'(i / 2), 65536);
      bit [511:0] data = random_line_data();
      int d0, d1;
      tb_axi_txn r;
      while (locks.is_ready(line)) line = random_line(1'(i), 1'(i / 2), 65536);
      plant_line(line, data);
      d0 = $urandom_range(9);
      d1 = (d0 + 1 + $urandom_range(8)) % 10;
      for (int j = 0; j < 8; j++) begin
        corrupt_symbol(line, 8 * d0 + j, nonzero_byte());
        corrupt_symbol(line, 8 * d1 + j, nonzero_byte());
      end
      while (masters[i % 4].queued() >= 4) @(posedge clk);
      read_line(i % 4, line, r, 0);
      reads.push_back(r);
      sent.push_back(data);
    end
    wait_all_idle(200000);
    watch_r = 0;
    if (no_user != 0) tb_fail("two-device errors", "RUSER set on every SLVERR beat", $sformatf("%0d beats without it", no_user));

    foreach (reads[i]) begin
      tb_line_acc g = reads[i].groups[0];
      if (g.resp == RESP_SLVERR) detected++;
      else if (g.resp == RESP_OKAY && g.data == sent[i]) corrected++;
      else if (g.resp == RESP_OKAY) miscorrected++;
      else bad_resp++;
    end
    rate = real'(miscorrected) / real'(LINES);
    $display("METRIC ecc_two_device_rate lines %0d detected %0d corrected %0d miscorrected %0d other %0d", LINES,
             detected, corrected, miscorrected, bad_resp);
    $display("METRIC ecc_two_device_rate miscorrection %0.6f bound %0.3e", rate, bound);
    if (bad_resp != 0)
      tb_fail("two-device errors", "SLVERR with RUSER or OKAY on every read", $sformatf("%0d other responses", bad_resp));
    if (corrected != 0)
      tb_fail("two-device errors", "no line returned intact, sixteen symbol errors are past the decoding radius",
              $sformatf("%0d lines returned intact with OKAY", corrected));
    if (rate > bound)
      tb_fail("two-device miscorrection rate", $sformatf("at most %0.3e", bound), $sformatf("%0.6f", rate));
    u_cov.hit(u_cov.SCN_ECC_UNCORRECTABLE);
  endtask

  task automatic test_ras_stuck_cell_no_mark();
    localparam int READS = 2000;
    bit [33:0] line;
    bit [33:0] region[$];
    bit [31:0] v;
    int dev = $urandom_range(9);
    int dead = (dev + 1 + $urandom_range(8)) % 10;
    int bit_index = tb_rs_code::symbol_bit(8 * dev + $urandom_range(7), $urandom_range(7));
    logic [639:0] burst;
    int sent = 0;

    // write-back is off so that the decoder serves only the demand reads
    cfg.ras_cfg = 32'h0001_0008;
    bring_up();
    apb_drv.write_ok(ADDR_RAS_MARK, 32'h1000_0002);
    apb_drv.write_ok(REG_INT_ENABLE, 32'h4);
    line = coord_line(1'b0, 1'b0, 3'd5, 2'd1, 18'd4321, 7'd17);
    preload_line(line, random_line_data());
    burst = stored_line(line);
    inject_stuck(line, bit_index, ~burst[bit_index]);

    set_outstanding(8, 8);
    while (sent < READS) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_axi_txn r;
        if (masters[p].queued() < 2 && sent < READS) begin
          read_line(p, line, r, 0);
          sent++;
        end
      end
      @(posedge clk);
    end
    wait_all_idle(200000);
    repeat (200) @(posedge clk);

    for (int s = 0; s < 2; s++) for (int r = 0; r < 2; r++) reg_expect(mark_addr(1'(s), 1'(r)), 32'h0, 32'h1);
    reg_expect(REG_INT_STATUS, 32'h0, 32'h4);
    apb_drv.read_ok(dev_cnt_addr(1'b0, 1'b0, dev), v);
    $display("METRIC ras_stuck_cell reads %0d dev_cnt %0d", READS, v[15:0]);
    if (v[15:0] < 16'(READS))
      tb_fail("DEV_CNT of the stuck device", $sformatf("at least %0d corrected symbols", READS), $sformatf("%0d", v[15:0]));

    // a second device of the rank dies and must take the mark
    for (int i = 0; i < 256; i++) begin
      bit [33:0] l = coord_line(1'b0, 1'b0, 3'($urandom()), 2'($urandom()), 18'(200 + i % 32), 7'($urandom()));
      if (locks.is_ready(l)) continue;
      preload_line(l, random_line_data());
      region.push_back(l);
    end
    u_sc0_dram.fail_device(0, dead, 0);
    foreach (region[i]) begin
      tb_axi_txn r;
      while (masters[i % 4].queued() >= 4) @(posedge clk);
      read_line(i % 4, region[i], r, 0);
    end
    wait_all_idle(200000);
    poll_reg("mark of the dead device", mark_addr(1'b0, 1'b0), 32'h1, 32'h1, 20000, v);
    check_reg("MARK_0_0 device", v, {24'd0, 4'(dead), 4'h1}, 32'hF1);
    reg_expect(REG_INT_STATUS, 32'h4, 32'h4);

    // the stuck line now has eight erasures and one error
    foreach (region[i]) begin
      tb_axi_txn r;
      while (masters[i % 4].queued() >= 4) @(posedge clk);
      read_line(i % 4, region[i], r, 0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_axi_txn r;
      read_line(p, line, r, 0);
    end
    wait_all_idle(200000);
    reg_expect(mark_addr(1'b0, 1'b0), {24'd0, 4'(dead), 4'h1}, 32'hF1);
  endtask

  task automatic test_ras_patrol_scrub();
    localparam int INTERVAL = 32;
    localparam int WINDOW = 8000;
    localparam int DECODES_PER_LINE = 36;
    localparam int ESC_AGE_RESET = 256;
    localparam int READ_SLACK = 600;
    bit seeded_set[NUM_SC][bit [30:0]];
    int bound = 0, waited = 0;
    int read_now[NUM_SC] = '{default: 0};
    bit [30:0] seeded[NUM_SC][$];
    int scrubbed = 0, distinct = 0, rvalid_beats = 0;
    int per_sc[2];
    int not_written = 0;
    longint stop_ck, oldest_unwritten = 0, slowest_writeback = 0;
    int expected_reads = WINDOW / INTERVAL;
    bit [31:0] v;
    bit watch_r = 1;

    // smallest configuration: one rank of 8 Gb devices
    cfg.rank2 = 0;
    cfg.density = DENS_8GB;
    cfg.amap = '0;
    cfg.amap.sc_off = 0;
    cfg.amap.bg_off = 1;
    cfg.amap.ba_off = 4;
    cfg.amap.col_hi_off = 5;
    cfg.amap.row_off = 12;
    cfg.ras_cfg = 32'h0002_0400;
    wide_raa();
    bring_up();

    // the scrub order is not specified, so rows 0 and 1 of every bank carry a one-bit error. Stored
    // contents start as zero, which is a codeword.
    for (int s = 0; s < NUM_SC; s++)
      for (int bg = 0; bg < 8; bg++)
        for (int ba = 0; ba < 2; ba++)
          for (int row = 0; row < 2; row++)
            for (int col = 0; col < 128; col++) begin
              tb_coord_t c;
              c.sc = 1'(s);
              c.rank = 1'b0;
              c.bg = 3'(bg);
              c.ba = 2'(ba);
              c.row = 18'(row);
              c.col = 7'(col);
              inject_flip(cfg.encode(c), tb_rs_code::symbol_bit($urandom_range(79), $urandom_range(7)));
              seeded[s].push_back(checker_key(c));
              seeded_set[s][checker_key(c)] = 1;
            end

    // no host traffic, so every RD on the dfi belongs to the scrub or its write-backs
    u_sc0_pwr.clear_history();
    u_sc1_pwr.clear_history();
    fork
      while (watch_r) begin
        @(posedge clk);
        if (rvalid != 0) rvalid_beats++;
      end
    join_none
    apb_drv.write_ok(REG_SCRUB_CFG, (32'(INTERVAL) << 8) | 32'h1);
    repeat (WINDOW) @(posedge clk);
    distinct = u_sc0_pwr.rd_lines.size() + u_sc1_pwr.rd_lines.size();
    per_sc[0] = u_sc0_pwr.rd_lines.size();
    per_sc[1] = u_sc1_pwr.rd_lines.size();
    apb_drv.write_ok(REG_SCRUB_CFG, 32'(INTERVAL) << 8);
    stop_ck = 8 * u_sc0_pwr.cycle;
    foreach (seeded_set[0][k]) if (u_sc0_pwr.rd_lines.exists(k)) read_now[0]++;
    foreach (seeded_set[1][k]) if (u_sc1_pwr.rd_lines.exists(k)) read_now[1]++;

    // Every admitted write-back is carried out, but each costs the decoder two lines, so at this rate
    // they finish after the backlog. Wait until every seeded line read is written or counted as dropped,
    // for at most two decodes of every such line, twice ESC_AGE and the read that found the error.
    foreach (read_now[s])
      if (DECODES_PER_LINE * (read_now[s] + 4) > bound) bound = DECODES_PER_LINE * (read_now[s] + 4);
    bound += 2 * ESC_AGE_RESET + READ_SLACK;
    forever begin
      int pending_total = 0;
      foreach (seeded_set[0][k])
        if (u_sc0_pwr.rd_lines.exists(k) && !u_sc0_pwr.wr_lines.exists(k)) pending_total++;
      foreach (seeded_set[1][k])
        if (u_sc1_pwr.rd_lines.exists(k) && !u_sc1_pwr.wr_lines.exists(k)) pending_total++;
      apb_drv.read_ok(REG_WB_DROPPED, v);
      if (pending_total <= int'(v[15:0]) || waited >= bound) break;
      repeat (16) @(posedge clk);
      waited = int'(8 * u_sc0_pwr.cycle - stop_ck) / 8;
    end
    waited = int'(8 * u_sc0_pwr.cycle - stop_ck) / 8;
    $display("METRIC ras_patrol_scrub write-backs settled %0d cycles after the stop, bound %0d", waited, bound);
    repeat (READ_SLACK) @(posedge clk);
    watch_r = 0;

    $display("METRIC ras_patrol_scrub lines_read sc0 %0d sc1 %0d total %0d expected %0d", u_sc0_pwr.rd_lines.size(),
             u_sc1_pwr.rd_lines.size(), distinct, expected_reads);
    // each scrub read covers the same line on both subchannels
    foreach (per_sc[i]) begin
      if (per_sc[i] < expected_reads * 9 / 10 - 2 || per_sc[i] > expected_reads * 11 / 10 + 2)
        tb_fail("scrub rate", $sformatf("%0d scrub reads on sc%0d within 10%% in %0d cycles at SCRUB_INTERVAL %0d",
                                        expected_reads, i, WINDOW, INTERVAL), $sformatf("%0d lines read", per_sc[i]));
    end
    if (rvalid_beats != 0) tb_fail("scrub read data", "no R beat on any port", $sformatf("%0d beats", rvalid_beats));

    // seeded lines that were read are written back clean, others are not written
    for (int s = 0; s < NUM_SC; s++) begin
      if (s == 0) begin
        foreach (u_sc0_pwr.wr_lines[k])
          if (!seeded_set[0].exists(k)) tb_fail("scrub write-back", "WR only to lines with a corrected error",
                                             $sformatf("sc0 WR to clean line key 0x%08h", k));
      end else begin
        foreach (u_sc1_pwr.wr_lines[k])
          if (!seeded_set[1].exists(k)) tb_fail("scrub write-back", "WR only to lines with a corrected error",
                                             $sformatf("sc1 WR to clean line key 0x%08h", k));
      end
      foreach (seeded[s][i]) begin
        bit [30:0] k = seeded[s][i];
        bit was_read = (s == 0) ? u_sc0_pwr.rd_lines.exists(k) : u_sc1_pwr.rd_lines.exists(k);
        bit was_written = (s == 0) ? u_sc0_pwr.wr_lines.exists(k) : u_sc1_pwr.wr_lines.exists(k);
        tb_coord_t c;
        logic [639:0] burst;
        if (!was_read) continue;
        scrubbed++;
        {c.rank, c.bg, c.ba, c.row, c.col} = k;
        c.sc = 1'(s);
        burst = stored_line(cfg.encode(c));
        // a write-back that found the buffer full is dropped and counted
        if (!was_written) begin
          longint first_rd = (s == 0) ? u_sc0_pwr.rd_first_ck[k] : u_sc1_pwr.rd_first_ck[k];
          not_written++;
          if (stop_ck - first_rd > oldest_unwritten) oldest_unwritten = stop_ck - first_rd;
          continue;
        end
        begin
          longint delay = ((s == 0) ? u_sc0_pwr.wr_first_ck[k] - u_sc0_pwr.rd_first_ck[k] :
                                      u_sc1_pwr.wr_first_ck[k] - u_sc1_pwr.rd_first_ck[k]);
          if (delay > slowest_writeback) slowest_writeback = delay;
        end
        if (burst != '0)
          tb_fail("scrub write-back", $sformatf("sc%0d line key 0x%08h written back clean", s, k),
                  $sformatf("stored burst %0160h", burst));
      end
    end
    apb_drv.read_ok(REG_WB_DROPPED, v);
    $display("METRIC ras_patrol_scrub seeded_lines_scrubbed %0d not_written %0d wb_dropped %0d", scrubbed, not_written,
             v[15:0]);
    $display("METRIC ras_patrol_scrub oldest_unwritten_read %0d cycles before the stop, slowest write-back %0d cycles",
             oldest_unwritten / 8, slowest_writeback / 8);
    if (not_written > int'(v[15:0]))
      tb_fail("scrub write-back", $sformatf("every scrubbed line with an error written back or counted in WB_DROPPED (%0d)",
                                            v[15:0]), $sformatf("%0d lines neither written nor counted", not_written));
    if (scrubbed == 0)
      tb_fail("scrub write-back", "the scrub reads at least one seeded line in rows 0 and 1", "none of them read");

    // sweep completion is not observable here, because the smallest configuration holds 2^28 lines. SWEEPS
    // must still read zero.
    apb_drv.read_ok(ADDR_SCRUB_STATUS, v);
    check_reg("SCRUB_STATUS.SWEEPS before a sweep can complete", v, 32'h0, 32'hFFFF);

    // host traffic beside the scrub, every R beat checked by the scoreboard
    ras_pool.delete();
    for (int i = 0; i < 512; i++) begin
      bit [33:0] l = 34'($urandom() & 32'h0FFF_FFFF);
      if (!locks.is_ready(l)) begin
        preload_line(l, random_line_data());
        ras_pool.push_back(l);
      end
    end
    apb_drv.write_ok(REG_SCRUB_CFG, (32'(INTERVAL) << 8) | 32'h1);
    start_pool_traffic(25);
    repeat (6000) @(posedge clk);
    ras_stop = 1;
    wait_all_idle();
    apb_drv.write_ok(REG_SCRUB_CFG, 32'h0);
  endtask

  task automatic test_ras_writeback_poison();
    tb_axi_txn w, r;
    bit [33:0] line;
    bit [511:0] data;
    longint wr_before;

    // write-back off: a corrected read leaves the error in place
    cfg.ras_cfg = 32'h0000_0400;
    bring_up();
    line = coord_line(1'b0, 1'b1, 3'd2, 2'd3, 18'd777, 7'd9);
    data = random_line_data();
    preload_line(line, data);
    corrupt_symbol(line, $urandom_range(79), nonzero_byte());
    wr_before = cmd_total(CMD_WR);
    read_line(0, line, r);
    repeat (2000) @(posedge clk);
    if (stored_line(line) == tb_rs_code::line_to_burst(data) || cmd_total(CMD_WR) != wr_before)
      tb_fail("write-back disabled", "no WR and the error left in the device", "line rewritten");

    // write-back on: the same line is rewritten clean
    apb_drv.write_ok(REG_RAS_CFG, 32'h0002_0400);
    read_line(1, line, r);
    wait_written(line, data);
    if (cmd_total(CMD_WR) == wr_before) tb_fail("write-back", "a WR to the corrected line", "none");
    read_line(2, line, r);

    // several corrected lines at once, in both subchannels and ranks
    for (int i = 0; i < 8; i++) begin
      bit [33:0] l = coord_line(1'(i), 1'(i / 2), 3'(i), 2'(i % 4), 18'(1000 + i), 7'(5 * i));
      bit [511:0] d = random_line_data();
      preload_line(l, d);
      for (int k = 0; k <= i % 4; k++) corrupt_symbol(l, 8 * k + $urandom_range(7), nonzero_byte());
      read_line(i % 4, l, r);
      wait_written(l, d);
    end

    // an uncorrectable line stays poisoned across partial writes until a full write
    line = coord_line(1'b1, 1'b0, 3'd6, 2'd0, 18'd4242, 7'd100);
    preload_line(line, random_line_data());
    for (int d = 0; d < 10; d++) corrupt_symbol(line, 8 * d + $urandom_range(7), nonzero_byte());
    ref_model.add_fault(line, tb_cycle());
    read_line(0, line, r);
    write_line(1, line, 64'h0000_FFFF_0000_FFFF, w);
    for (int i = 0; i < 4; i++) read_line(i, line, r);
    write_line(2, line, 64'hFF00_0000_0000_0000, w);
    for (int i = 0; i < 4; i++) read_line(i, line, r);
    u_cov.hit(u_cov.SCN_POISON_PARTIAL);
    write_line(3, line, '1, w);
    for (int i = 0; i < 4; i++) read_line(i, line, r);
    u_cov.hit(u_cov.SCN_POISON_REPAIRED);
  endtask

  // a dead device takes the rank's mark, then stuck bits in a second device of the rank cross the marking
  // condition. The mark stays on the dead device, and every read stays correct.
  task automatic test_ras_dead_plus_stuck();
    localparam int STUCK_LINES = 32;
    bit sc = 1'($urandom());
    bit rank = 1'($urandom());
    int dead = $urandom_range(9);
    int stuck = (dead + 1 + $urandom_range(8)) % 10;
    bit [33:0] region[$];
    bit [33:0] stuck_lines[$];
    bit [31:0] v;

    cfg.ras_cfg = 32'h0003_0010;
    bring_up();
    apb_drv.write_ok(ADDR_RAS_MARK, 32'h1000_0002);
    apb_drv.write_ok(REG_INT_ENABLE, 32'hC);
    for (int i = 0; i < 256; i++) begin
      bit [33:0] l = coord_line(sc, rank, 3'($urandom()), 2'($urandom()), 18'(300 + i % 32), 7'($urandom()));
      if (locks.is_ready(l)) continue;
      preload_line(l, random_line_data());
      region.push_back(l);
    end
    set_outstanding(8, 8);

    // the dead device is marked automatically
    if (sc == 1'b0) u_sc0_dram.fail_device(rank, dead, 0);
    else u_sc1_dram.fail_device(rank, dead, 0);
    foreach (region[i]) begin
      tb_axi_txn r;
      while (masters[i % 4].queued() >= 4) @(posedge clk);
      read_line(i % 4, region[i], r, 0);
    end
    wait_all_idle(200000);
    poll_reg("mark of the dead device", mark_addr(sc, rank), 32'h1, 32'h1, 20000, v);
    check_reg("MARK device after the failure", v, {24'd0, 4'(dead), 4'h1}, 32'hF1);
    reg_expect(REG_INT_STATUS, 32'h4, 32'hC);
    apb_drv.write_ok(REG_INT_STATUS, 32'h3FF);

    // one stuck bit of the second device in each of 32 lines over eight rows
    foreach (region[i]) begin
      tb_coord_t c = cfg.decode(region[i]);
      int bit_index;
      logic [639:0] burst;
      if (stuck_lines.size() == STUCK_LINES || (c.row % 4) != 0) continue;
      burst = stored_line(region[i]);
      bit_index = tb_rs_code::symbol_bit(8 * stuck + $urandom_range(7), $urandom_range(7));
      inject_stuck(region[i], bit_index, ~burst[bit_index]);
      stuck_lines.push_back(region[i]);
    end

    // each stuck line read four times, then every line of the region once more
    for (int round = 0; round < 4; round++)
      foreach (stuck_lines[i]) begin
        tb_axi_txn r;
        while (masters[i % 4].queued() >= 4) @(posedge clk);
        read_line(i % 4, stuck_lines[i], r, 0);
      end
    foreach (region[i]) begin
      tb_axi_txn r;
      while (masters[i % 4].queued() >= 4) @(posedge clk);
      read_line(i % 4, region[i], r, 0);
    end
    wait_all_idle(200000);
    repeat (200) @(posedge clk);

    apb_drv.read_ok(dev_cnt_addr(sc, rank, stuck), v);
    $display("METRIC ras_dead_plus_stuck sc%0d rank %0d dead %0d stuck %0d stuck_lines %0d dev_cnt %0d", sc, rank, dead,
             stuck, stuck_lines.size(), v[15:0]);
    if (stuck_lines.size() < STUCK_LINES)
      tb_fail("stuck lines placed", $sformatf("%0d", STUCK_LINES), $sformatf("%0d", stuck_lines.size()));
    if (v[15:0] < 16'(STUCK_LINES))
      tb_fail("DEV_CNT of the stuck device", $sformatf("at least %0d corrected symbols", STUCK_LINES),
              $sformatf("%0d", v[15:0]));
    reg_expect(REG_INT_STATUS, 32'h8, 32'hC);
    reg_expect(mark_addr(sc, rank), {24'd0, 4'(dead), 4'h1}, 32'hF1);
    reg_expect(mark_addr(~sc, rank), 32'h0, 32'h1);
    reg_expect(mark_addr(sc, ~rank), 32'h0, 32'h1);
  endtask

  // a write-back that finds its line uncorrectable writes it poisoned
  task automatic test_ras_poison_writeback();
    tb_axi_txn r;
    bit [33:0] line = coord_line(1'b0, 1'b1, 3'd4, 2'd2, 18'd3210, 7'd77);
    tb_coord_t c = cfg.decode(line);
    bit [30:0] key = checker_key(c);
    int first = $urandom_range(79);
    int others[$];
    logic [639:0] uncorrectable;
    bit [31:0] v;
    longint t0;

    cfg.ras_cfg = 32'h0002_0400;
    bring_up();
    preload_line(line, random_line_data());
    corrupt_symbol(line, first, nonzero_byte());
    u_sc0_pwr.clear_history();

    // the demand read is corrected. Once its RD has taken the data, ten more symbols fail, so the
    // write-back's own read finds the line uncorrectable.
    read_line(0, line, r, 0);
    t0 = tb_cycle();
    while (!u_sc0_pwr.rd_lines.exists(key)) begin
      @(posedge clk);
      if (tb_cycle() - t0 > 2000) tb_fail("demand read", "RD of the line within 2000 cycles", "none");
    end
    @(negedge clk);
    for (int s = 0; s < 80; s++) if (s != first) others.push_back(s);
    others.shuffle();
    for (int k = 0; k < 10; k++) corrupt_symbol(line, others[k], nonzero_byte());
    ref_model.add_fault(line, tb_cycle());
    uncorrectable = stored_line(line);
    wait_done(r);
    if (r.groups[0].resp != RESP_OKAY)
      tb_fail("demand read before the failure", "OKAY", $sformatf("RRESP %0d", r.groups[0].resp));

    t0 = tb_cycle();
    while (!u_sc0_pwr.wr_lines.exists(key)) begin
      @(posedge clk);
      if (tb_cycle() - t0 > 5000) tb_fail("write-back", "WR of the corrected line within 5000 cycles", "none");
    end
    repeat (50) @(posedge clk);
    if (stored_line(line) == uncorrectable) tb_fail("write-back", "the line rewritten", "old contents");
    reg_expect(REG_WB_DROPPED, 32'h0, 32'hFFFF);

    // a read of the rewritten line reports a poisoned line, not an uncorrectable one
    apb_drv.write_ok(REG_INT_STATUS, 32'h3FF);
    read_line(2, line, r);
    if (r.groups[0].resp != RESP_SLVERR)
      tb_fail("read after the write-back", "SLVERR with RUSER", $sformatf("RRESP %0d", r.groups[0].resp));
    reg_expect(REG_INT_STATUS, 32'h80, 32'h82);
    apb_drv.read_ok(REG_ERR_LAST_INFO, v);
    check_reg("ERR_LAST_INFO after the read", v, {21'd0, 3'd2, 4'd0, 1'b0, 2'd2, 1'b1}, 32'h70F);
  endtask

  // scrub rate under saturating host reads, then a flood of corrected reads against a four-line
  // write-back buffer
  task automatic test_ras_scrub_load();
    localparam int INTERVAL = 64;
    localparam int WINDOW = 12000;
    localparam int FLOOD = 3000;
    int per_sc[2];
    int expected_reads = WINDOW / INTERVAL;
    bit [31:0] v;
    int seeded = 0, written = 0, not_written = 0;
    bit seeded_key[2][bit [30:0]];
    bit [511:0] data;
    bit bad;

    max_cycles = 200000;
    cfg.ras_cfg = 32'h0002_0400;
    wide_raa();
    bring_up();

    // host lines avoid row 0 of rank 0, which is all the scrub reads in the window
    ras_pool.delete();
    while (ras_pool.size() < 2048) begin
      bit [33:0] l = random_line(1'($urandom()), 1'($urandom()), 1024);
      tb_coord_t c = cfg.decode(l);
      if (c.row < 16 || locks.is_ready(l)) continue;
      preload_line(l, random_line_data());
      ras_pool.push_back(l);
    end
    set_outstanding(16, 16);
    start_pool_traffic(0);
    repeat (2000) @(posedge clk);
    u_sc0_pwr.clear_history();
    u_sc1_pwr.clear_history();
    apb_drv.write_ok(REG_SCRUB_CFG, (32'(INTERVAL) << 8) | 32'h1);
    repeat (WINDOW) @(posedge clk);
    apb_drv.write_ok(REG_SCRUB_CFG, 32'(INTERVAL) << 8);
    for (int s = 0; s < 2; s++) begin
      per_sc[s] = 0;
      if (s == 0) begin
        foreach (u_sc0_pwr.rd_lines[k]) if (k[30] == 1'b0 && k[24:7] == '0) per_sc[s]++;
      end else begin
        foreach (u_sc1_pwr.rd_lines[k]) if (k[30] == 1'b0 && k[24:7] == '0) per_sc[s]++;
      end
    end
    $display("METRIC ras_scrub_load scrub_lines sc0 %0d sc1 %0d expected %0d", per_sc[0], per_sc[1], expected_reads);
    foreach (per_sc[i])
      if (per_sc[i] < expected_reads * 9 / 10 - 2 || per_sc[i] > expected_reads * 11 / 10 + 2)
        tb_fail("scrub rate under load", $sformatf("%0d scrub reads on sc%0d within 10%% in %0d cycles", expected_reads,
                                                   i, WINDOW), $sformatf("%0d lines of row 0 read", per_sc[i]));
    ras_stop = 1;
    wait_all_idle();

    // every pool line carries one bad symbol and is read once, as fast as the ports allow
    foreach (ras_pool[i]) begin
      tb_coord_t c = cfg.decode(ras_pool[i]);
      corrupt_symbol(ras_pool[i], $urandom_range(79), nonzero_byte());
      seeded_key[c.sc][checker_key(c)] = 1;
    end
    u_sc0_pwr.clear_history();
    u_sc1_pwr.clear_history();
    apb_drv.write_ok(REG_INT_STATUS, 32'h3FF);
    foreach (ras_pool[i]) begin
      tb_axi_txn r;
      while (masters[i % 4].queued() >= 8) @(posedge clk);
      read_line(i % 4, ras_pool[i], r, 0);
    end
    wait_all_idle();
    repeat (FLOOD) @(posedge clk);

    for (int s = 0; s < 2; s++) begin
      bit [30:0] keys[$];
      if (s == 0) foreach (u_sc0_pwr.wr_lines[k]) keys.push_back(k);
      else foreach (u_sc1_pwr.wr_lines[k]) keys.push_back(k);
      foreach (keys[i])
        if (!seeded_key[s].exists(keys[i]))
          tb_fail("write-back under a flood", "WR only to lines with a corrected error",
                  $sformatf("sc%0d WR to line key 0x%08h", s, keys[i]));
    end
    foreach (ras_pool[i]) begin
      tb_coord_t c = cfg.decode(ras_pool[i]);
      bit was_written = (c.sc == 1'b0) ? u_sc0_pwr.wr_lines.exists(checker_key(c)) :
          u_sc1_pwr.wr_lines.exists(checker_key(c));
      seeded++;
      if (!was_written) begin
        not_written++;
        continue;
      end
      written++;
      void'(ref_model.expected_now(ras_pool[i], data, bad));
      if (stored_line(ras_pool[i]) != tb_rs_code::line_to_burst(data))
        tb_fail("write-back under a flood", $sformatf("line 0x%09h written back clean", ras_pool[i]), "other contents");
    end
    apb_drv.read_ok(REG_WB_DROPPED, v);
    $display("METRIC ras_scrub_load flood_lines %0d written_back %0d not_written %0d wb_dropped %0d", seeded, written,
             not_written, v[15:0]);
    if (v[15:0] == 0) tb_fail("write-back flood", "WB_DROPPED above zero", "0");
    else reg_expect(REG_INT_STATUS, 32'h10, 32'h10);
    if (not_written > int'(v[15:0]))
      tb_fail("write-back under a flood", $sformatf("every corrected line written back or counted in WB_DROPPED (%0d)",
                                                    v[15:0]), $sformatf("%0d lines neither", not_written));
  endtask
