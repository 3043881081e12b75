  // memory ordering on one line, several writes in flight

  bit ord_flood_stop;
  bit ord_background_stop;

  function automatic bit [63:0] ord_partial_strobe();
    bit [63:0] s = {$urandom(), $urandom()};
    if (&s) s[0] = 1'b0;
    if (s == '0) s[1] = 1'b1;
    return s;
  endfunction

  // full-line writes over rows of rank 1, so the write queues keep reaching their watermark
  task automatic ord_flood(int port, int depth);
    int i = 0;
    while (!ord_flood_stop) begin
      bit [33:0] l = coord_line(1'(i % 2), 1'b1, 3'(i % 8), 2'(i / 8), 18'(3000 + i % 512), 7'(i));
      tb_axi_txn t = line_txn(1'b1, l, '1, 8'(port));
      while (masters[port].queued() >= depth && !ord_flood_stop) @(posedge clk);
      if (!ord_flood_stop) masters[port].send(t);
      i++;
    end
  endtask

  // every writer writes the line at once, and the reader reads it after each write is offered
  task automatic ord_write_group(bit [33:0] line, int writers[$], bit [63:0] strobes[$], int reader,
                                 output bit overlapped, output bit during_drain);
    tb_axi_txn writes[$];
    tb_axi_txn reads[$];
    longint wr_before = cmd_total(CMD_WR);
    longint last_aw = 0;
    longint first_b = TIME_INF;
    foreach (writers[i]) begin
      tb_axi_txn w;
      write_line(writers[i], line, strobes[i], w, 0);
      writes.push_back(w);
      repeat ($urandom_range(2)) @(posedge clk);
      if (reader >= 0) begin
        tb_axi_txn r;
        read_line(reader, line, r, 0);
        reads.push_back(r);
      end
    end
    foreach (writes[i]) wait_done(writes[i]);
    foreach (reads[i]) wait_done(reads[i]);
    foreach (writes[i]) begin
      if (writes[i].t_addr > last_aw) last_aw = writes[i].t_addr;
      if (writes[i].t_resp < first_b) first_b = writes[i].t_resp;
    end
    overlapped = last_aw < first_b;
    during_drain = cmd_total(CMD_WR) != wr_before;
  endtask

  // a quiet line read once holds one state, which the device must store with galois check symbols
  task automatic ord_settle_lines(bit [33:0] lines[$]);
    foreach (lines[i]) begin
      tb_axi_txn r;
      bit [511:0] data;
      bit bad;
      int states;
      read_line(i % 4, lines[i], r);
      repeat (2) @(posedge clk);
      states = ref_model.states_of(lines[i]);
      if (states != 1)
        tb_fail("ordering settle", $sformatf("one state of line 0x%09h after a read with nothing in flight", lines[i]),
                $sformatf("%0d states", states));
      void'(ref_model.expected_now(lines[i], data, bad));
      if (bad) tb_fail("ordering settle", $sformatf("a clean line 0x%09h", lines[i]), "a poisoned state");
      wait_written(lines[i], data);
    end
  endtask

  function automatic void ord_model_metrics(string label);
    $display("METRIC %s raced_writes %0d raced_reads %0d peak_states %0d", label, ref_model.raced_writes,
             ref_model.raced_reads, ref_model.peak_configs);
  endfunction

  function automatic void ord_metrics(string label, int groups, int overlapped, int drained);
    $display("METRIC %s groups %0d overlapping %0d during_wr_issue %0d", label, groups, overlapped, drained);
    ord_model_metrics(label);
  endfunction

  task automatic ord_waw_test(string label, int writers[$], int reader, int flood_port, int groups, int partial_pct);
    bit [33:0] targets[$];
    int overlapped = 0;
    int drained = 0;
    bring_up();
    set_outstanding(32, 8);
    for (int j = 0; j < groups; j++) begin
      bit [33:0] l = coord_line(1'(j % 2), 1'b0, 3'(j % 8), 2'(j % 4), 18'(2000 + j), 7'(j));
      preload_line(l, random_line_data());
      targets.push_back(l);
    end
    ord_flood_stop = 0;
    fork
      ord_flood(flood_port, 2);
    join_none
    repeat (300) @(posedge clk);
    foreach (targets[j]) begin
      bit [63:0] strobes[$];
      bit overlap, drain;
      foreach (writers[i]) strobes.push_back(($urandom_range(99) < partial_pct) ? ord_partial_strobe() : '1);
      ord_write_group(targets[j], writers, strobes, reader, overlap, drain);
      if (overlap) overlapped++;
      if (drain) drained++;
    end
    ord_flood_stop = 1;
    wait_all_idle();
    ord_settle_lines(targets);
    ord_metrics(label, groups, overlapped, drained);
    if (overlapped == 0) tb_fail(label, "write groups whose windows all overlap", "none");
    if (drained == 0) tb_fail(label, "write groups during WR issue", "none");
  endtask

  task automatic test_ord_waw_two_ports();
    ord_waw_test("ord_waw_two_ports", '{0, 1}, 2, 3, 24, 0);
  endtask

  task automatic test_ord_waw_four_ports();
    ord_waw_test("ord_waw_four_ports", '{0, 1, 2, 3}, 2, 3, 24, 30);
  endtask

  // a partial write between two full writes of one line, each from its own port
  task automatic test_ord_partial_between_full();
    bit [33:0] targets[$];
    int overlapped = 0;
    int drained = 0;
    bring_up();
    set_outstanding(16, 8);
    for (int j = 0; j < 24; j++) begin
      bit [33:0] l = coord_line(1'(j % 2), 1'(j / 12), 3'(j % 8), 2'(j % 4), 18'(700 + j), 7'(3 * j));
      preload_line(l, random_line_data());
      targets.push_back(l);
    end
    foreach (targets[j]) begin
      int writers[$];
      bit [63:0] strobes[$];
      bit overlap, drain;
      writers = '{j % 3, (j + 1) % 3, (j + 2) % 3};
      strobes = '{'1, ord_partial_strobe(), '1};
      ord_write_group(targets[j], writers, strobes, 3, overlap, drain);
      if (overlap) overlapped++;
      if (drain) drained++;
      repeat ($urandom_range(40)) @(posedge clk);
    end
    wait_all_idle();
    ord_settle_lines(targets);
    ord_metrics("ord_partial_between_full", targets.size(), overlapped, drained);
    if (overlapped == 0) tb_fail("ord_partial_between_full", "write groups whose windows all overlap", "none");
  endtask

  // a corrected read asks for a write-back while two ports write the line and a third reads it
  task automatic test_ord_writeback_race();
    bit [33:0] targets[$];
    longint wr_before;
    longint wr_seen;
    int host_writes = 0;
    bit [31:0] dropped;
    bring_up();
    set_outstanding(16, 8);
    for (int j = 0; j < 16; j++) begin
      bit [33:0] l = coord_line(1'(j % 2), 1'((j / 2) % 2), 3'(j % 8), 2'((j / 4) % 4), 18'(900 + j), 7'(5 * j));
      preload_line(l, random_line_data());
      targets.push_back(l);
    end
    wr_before = cmd_total(CMD_WR);
    foreach (targets[j]) begin
      tb_axi_txn demand, w1, w2, r1, r2;
      int device = $urandom_range(9);
      inject_flip(targets[j], tb_rs_code::symbol_bit(8 * device + $urandom_range(7), $urandom_range(7)));
      read_line(0, targets[j], demand, 0);
      repeat ($urandom_range(10, 60)) @(posedge clk);
      write_line(1, targets[j], '1, w1, 0);
      read_line(3, targets[j], r1, 0);
      repeat ($urandom_range(3)) @(posedge clk);
      write_line(2, targets[j], ord_partial_strobe(), w2, 0);
      read_line(3, targets[j], r2, 0);
      host_writes += 2;
      wait_done(demand);
      wait_done(w1);
      wait_done(w2);
      wait_done(r1);
      wait_done(r2);
      if (demand.groups[0].resp != RESP_OKAY)
        tb_fail("corrected demand read", "RRESP OKAY", $sformatf("RRESP %0d", demand.groups[0].resp));
    end
    wait_all_idle();
    ord_settle_lines(targets);
    wr_seen = cmd_total(CMD_WR) - wr_before;
    apb_drv.read_ok(REG_WB_DROPPED, dropped);
    ord_model_metrics("ord_writeback_race");
    $display("METRIC ord_writeback_race wr %0d host_writes %0d lines %0d wb_dropped %0d", wr_seen, host_writes,
             targets.size(), dropped[15:0]);
    if (wr_seen < longint'(host_writes + targets.size()) - longint'(dropped[15:0]))
      tb_fail("ord_writeback_race", $sformatf("a WR for every host write and every write-back (%0d)",
                                              host_writes + targets.size() - int'(dropped[15:0])),
              $sformatf("%0d WR commands", wr_seen));
  endtask

  // four reads of other rows of one bank in flight, which the bank serves one per tRC, so a read stays
  // pending and no drain starts
  task automatic ord_background_reads(int port, bit [2:0] bg, bit [1:0] ba);
    int i = 0;
    while (!ord_background_stop) begin
      if (masters[port].rd_out + masters[port].ar_q.size() < 4) begin
        tb_axi_txn r;
        read_line(port, coord_line(1'b0, 1'b0, bg, ba, 18'(600 + i % 16), 7'(i % 16)), r, 0);
        i++;
      end
      @(posedge clk);
    end
  endtask

  // ports 1 and 2 each read the line behind a queued partial write of ports 0 and 3. The forced
  // turnaround of each write is billed to its own reader. With the stress turnaround set the bill
  // is about 14 cycles at W of 3 or more, far above what a reader earns in its window, and a reader
  // left unbilled earns the other write's bill while it waits, so it stays in profile.
  task automatic test_ord_turn_bill();
    bit [33:0] line;
    tb_axi_txn w1, w2, r1, r2;
    bit [31:0] status;
    cfg.timing = tb_stress_turnaround();
    cfg.qos_port[0][3:0] = 4'd2;
    cfg.qos_port[3][3:0] = 4'd2;
    bring_up();
    apb_drv.write_ok(REG_QOS_COST, 32'd0);
    reg_expect(REG_QOS_STATUS, 32'hF00, 32'hF00);
    line = coord_line(1'b0, 1'b0, 3'd2, 2'd1, 18'd500, 7'd10);
    preload_line(line, random_line_data());
    for (int i = 0; i < 16; i++) preload_line(coord_line(1'b0, 1'b0, 3'd5, 2'd3, 18'(600 + i), 7'(i)),
                                              random_line_data());
    ord_background_stop = 0;
    fork
      ord_background_reads(0, 3'd5, 2'd3);
    join_none
    repeat (200) @(posedge clk);

    // write, its reader, write, its reader, each write in its queue before the next request
    write_line(0, line, ord_partial_strobe(), w1);
    read_line(1, line, r1, 0);
    while (r1.t_addr == 0) @(posedge clk);
    repeat (6) @(posedge clk);
    write_line(3, line, ord_partial_strobe(), w2);
    read_line(2, line, r2, 0);
    wait_done(r1);
    wait_done(r2);
    ord_background_stop = 1;
    wait_all_idle();
    repeat (8) @(posedge clk);

    apb_drv.read_ok(REG_QOS_STATUS, status);
    $display("METRIC ord_turn_bill in_profile 0x%0h w1 aw %0d b %0d r1 ar %0d r %0d w2 aw %0d b %0d r2 ar %0d r %0d",
             status[11:8], w1.t_addr, w1.t_resp, r1.t_addr, r1.t_resp, w2.t_addr, w2.t_resp, r2.t_addr, r2.t_resp);
    if (status[9] && status[10])
      tb_fail("turnaround bill", "ports 1 and 2 out of profile, each billed for the write its read forced",
              $sformatf("both in profile, IN_PROFILE 0x%0h", status[11:8]));
    if (status[9] != status[10])
      tb_fail("turnaround bill", "ports 1 and 2 out of profile, each billed for the write its read forced",
              $sformatf("only port %0d out of profile, IN_PROFILE 0x%0h", status[9] ? 2 : 1, status[11:8]));
  endtask

  // random traffic with half of the bursts on the hot lines
  task automatic test_ord_hot_rand();
    bring_up();
    add_random_regions(4, 64);
    traffic.hot_pct = 50;
    traffic.hot_count = 4;
    traffic.max_len = 7;
    set_backpressure(70, 80);
    set_outstanding(6, 6);
    run_traffic(150);
    $display("METRIC ord_hot_rand hot_bursts %0d of %0d", traffic.hot_issued, traffic.issued);
    ord_model_metrics("ord_hot_rand");
    if (ref_model.raced_writes == 0) tb_fail("ord_hot_rand", "writes of one line in flight together", "none");
  endtask
