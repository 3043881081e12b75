module tb_init_power;
  import qs_pkg::*;

  // model state in the clocked processes is updated with blocking assignments on purpose
  /* verilator lint_off BLKSEQ */

  localparam int unsigned SC_ID = 1;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned STEP_LIMIT = 50_000;

  logic clk;
  // the testbench samples the reset in clocked processes
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  qs_cfg_t cfg;
  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_init_complete;
  qs_maint_req_t ip_sch_maint;
  logic sch_ip_maint_ack;
  logic ip_run;
  logic ip_qa_hold;
  logic cq_empty;
  logic te_all_idle;
  qs_mr_req_t reg_sc_mr_req;
  qs_mr_rsp_t sc_reg_mr_rsp;
  logic phy_ip_mrr_valid;
  logic [MR_DATA_W-1:0] phy_ip_mrr_data;
  logic ip_init_done;
  logic ip_sr_active;
  logic [NUM_RANKS-1:0] cq_rank_busy;
  qs_maint_req_t rh_ip_maint;
  logic [NUM_RANKS-1:0] ip_rh_rank_asleep;
  logic [NUM_BANKS-1:0] ip_sch_act_block;
  qs_pwr_state_e [NUM_RANKS-1:0] ip_rank_pwr;
  logic ip_sr_entry_pulse;
  logic ip_sr_exit_pulse;

  qs_init_power #(
      .SC_ID(SC_ID)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .ip_sch_maint     (ip_sch_maint),
      .sch_ip_maint_ack (sch_ip_maint_ack),
      .ip_run           (ip_run),
      .ip_qa_hold       (ip_qa_hold),
      .cq_empty         (cq_empty),
      .cq_rank_busy     (cq_rank_busy),
      .te_all_idle      (te_all_idle),
      .rh_ip_maint      (rh_ip_maint),
      .ip_rh_rank_asleep(ip_rh_rank_asleep),
      .ip_sch_act_block (ip_sch_act_block),
      .reg_sc_mr_req    (reg_sc_mr_req),
      .sc_reg_mr_rsp    (sc_reg_mr_rsp),
      .phy_ip_mrr_valid (phy_ip_mrr_valid),
      .phy_ip_mrr_data  (phy_ip_mrr_data),
      .ip_init_done     (ip_init_done),
      .ip_sr_active     (ip_sr_active),
      .ip_rank_pwr      (ip_rank_pwr),
      .ip_sr_entry_pulse(ip_sr_entry_pulse),
      .ip_sr_exit_pulse (ip_sr_exit_pulse)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef struct packed {
    qs_cmd_e              cmd;
    logic [RANK_W-1:0]    rank;
    logic [MR_ADDR_W-1:0] addr;
    logic [MR_DATA_W-1:0] data;
    logic [7:0]           mpc_op;
  } tb_cmd_t;

  int unsigned seed;
  int unsigned cycle;
  int unsigned max_pick_delay;
  int unsigned complete_delay;

  // monitor records
  tb_cmd_t picked[$];
  int unsigned pick_cycle[$];
  int unsigned start_cycle;
  int unsigned reset_high_cycle;
  int unsigned complete_cycle;
  int unsigned first_req_cycle;
  int unsigned done_cycle;
  logic seen_reset_high;
  logic seen_complete;
  logic seen_first_req;
  logic seen_done;
  int unsigned rsp_count;
  logic [MR_DATA_W-1:0] rsp_data;

  // responder state
  logic pick_armed;
  int unsigned pick_delay;
  qs_maint_req_t maint_prev;
  logic ack_prev;
  logic start_prev;
  int unsigned init_start_cycles;
  int unsigned mrr_countdown;
  logic mrr_armed;
  logic [MR_DATA_W-1:0] mrr_data_next;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // phy init model
  always @(posedge clk) begin
    if (!dfi_reset_n || !dfi_init_start) begin
      init_start_cycles <= 0;
      if (!dfi_reset_n) dfi_init_complete <= 1'b0;
    end else begin
      init_start_cycles <= init_start_cycles + 1;
      if (init_start_cycles >= complete_delay) dfi_init_complete <= 1'b1;
    end
  end

  // scheduler responder and monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      sch_ip_maint_ack <= 1'b0;
      pick_armed <= 1'b0;
      maint_prev <= '0;
      ack_prev <= 1'b0;
      start_prev <= 1'b0;
      mrr_armed <= 1'b0;
      phy_ip_mrr_valid <= 1'b0;
    end else begin
      if (ip_qa_hold || ip_sr_active) $fatal(1, "power outputs driven");
      if (dfi_init_start && !dfi_reset_n) $fatal(1, "init start while in reset");

      if (cfg.start && !dfi_reset_n && !seen_reset_high && start_cycle == 0) start_cycle = cycle;
      if (cfg.start && dfi_reset_n && !seen_reset_high) begin
        seen_reset_high = 1'b1;
        reset_high_cycle = cycle;
      end
      if (dfi_init_start && dfi_init_complete && !seen_complete) begin
        seen_complete = 1'b1;
        complete_cycle = cycle;
      end
      if (ip_sch_maint.valid && !seen_first_req) begin
        seen_first_req = 1'b1;
        first_req_cycle = cycle;
        if (!seen_complete) $fatal(1, "command before dfi_init_complete");
      end
      if (ip_init_done && !seen_done) begin
        seen_done = 1'b1;
        done_cycle = cycle;
        if (!ip_run) $fatal(1, "init done without run");
      end
      if (ip_run != ip_init_done) $fatal(1, "ip_run and ip_init_done differ");

      // handshake
      if (start_prev && maint_prev.valid && !ack_prev && ip_sch_maint != maint_prev)
        $fatal(1, "request changed before its ack");
      if (maint_prev.valid && ack_prev && ip_sch_maint.valid)
        $fatal(1, "request still valid the cycle after its ack");
      if (ip_sch_maint.valid && !ip_sch_maint.urgent) $fatal(1, "init request not urgent");

      sch_ip_maint_ack <= 1'b0;
      if (ip_sch_maint.valid && !sch_ip_maint_ack) begin
        if (!pick_armed) begin
          pick_armed <= 1'b1;
          pick_delay <= $urandom_range(max_pick_delay, 0);
        end else if (pick_delay == 0) begin
          tb_cmd_t c;
          c.cmd = ip_sch_maint.cmd;
          c.rank = ip_sch_maint.rank;
          c.addr = ip_sch_maint.mr_addr;
          c.data = ip_sch_maint.mr_data;
          c.mpc_op = ip_sch_maint.mpc_op;
          picked.push_back(c);
          pick_cycle.push_back(cycle);
          sch_ip_maint_ack <= 1'b1;
          pick_armed <= 1'b0;
          if (ip_sch_maint.cmd == CMD_MRR) begin
            mrr_armed <= 1'b1;
            mrr_countdown <= $urandom_range(20, 2);
            mrr_data_next <= 8'($urandom);
          end
        end else begin
          pick_delay <= pick_delay - 1;
        end
      end
      maint_prev <= ip_sch_maint;
      ack_prev <= sch_ip_maint_ack;
      start_prev <= cfg.start;

      // mrr data from the phy
      phy_ip_mrr_valid <= 1'b0;
      phy_ip_mrr_data <= 8'($urandom);
      if (mrr_armed) begin
        if (mrr_countdown == 0) begin
          phy_ip_mrr_valid <= 1'b1;
          phy_ip_mrr_data <= mrr_data_next;
          mrr_armed <= 1'b0;
        end else begin
          mrr_countdown <= mrr_countdown - 1;
        end
      end

      if (sc_reg_mr_rsp.done) begin
        rsp_count++;
        rsp_data = sc_reg_mr_rsp.data;
      end
    end
  end

  task automatic monitor_clear();
    picked.delete();
    pick_cycle.delete();
    start_cycle = 0;
    seen_reset_high = 1'b0;
    seen_complete = 1'b0;
    seen_first_req = 1'b0;
    seen_done = 1'b0;
    rsp_count = 0;
  endtask

  task automatic randomize_cfg(logic big_counts);
    cfg = '0;
    cfg.rank2 = 1'($urandom_range(1, 0));
    cfg.init.reset_cycles = 16'($urandom_range(big_counts ? 400 : 40, 0));
    cfg.init.cke_cycles = 16'($urandom_range(big_counts ? 400 : 40, 0));
    cfg.init.mr_count = 5'($urandom_range(100, 0) < 10 ? $urandom_range(31, 17) : $urandom_range(16, 0));
    for (int i = 0; i < MR_TABLE_DEPTH; i++) begin
      cfg.init.mr_table[i].addr = 8'($urandom);
      cfg.init.mr_table[i].data = 8'($urandom);
    end
    cfg.timing.zqcal = 16'($urandom_range(big_counts ? 3000 : 200, 0));
    complete_delay = $urandom_range(30, 0);
    max_pick_delay = ($urandom_range(1, 0) == 1) ? 3 : 30;
  endtask

  task automatic wait_cycles_until_done();
    int unsigned n;
    n = 0;
    while (!ip_init_done) begin
      @(posedge clk);
      n++;
      if (n > STEP_LIMIT) $fatal(1, "init did not finish");
    end
  endtask

  // expected power-up commands from the configuration
  task automatic check_sequence();
    tb_cmd_t expected[$];
    int unsigned ranks;
    int unsigned count;
    int unsigned zq_start_pick;
    int unsigned zq_wait;
    tb_cmd_t c;
    ranks = cfg.rank2 ? 2 : 1;
    count = (int'(cfg.init.mr_count) > MR_TABLE_DEPTH) ? MR_TABLE_DEPTH : int'(cfg.init.mr_count);
    for (int i = 0; i < count; i++) begin
      for (int r = 0; r < ranks; r++) begin
        c = '0;
        c.cmd = CMD_MRW;
        c.rank = RANK_W'(r);
        c.addr = cfg.init.mr_table[i].addr;
        c.data = cfg.init.mr_table[i].data;
        expected.push_back(c);
      end
    end
    for (int r = 0; r < ranks; r++) begin
      c = '0;
      c.cmd = CMD_MPC;
      c.rank = RANK_W'(r);
      c.mpc_op = MPC_ZQCAL_START;
      expected.push_back(c);
      c.mpc_op = MPC_ZQCAL_LATCH;
      expected.push_back(c);
    end

    if (picked.size() != expected.size())
      $fatal(1, "%0d power-up commands, expected %0d", picked.size(), expected.size());
    zq_wait = (int'(cfg.timing.zqcal) + 7) / 8;
    zq_start_pick = 0;
    foreach (expected[i]) begin
      if (picked[i] != expected[i])
        $fatal(1, "power-up command %0d is %p, expected %p", i, picked[i], expected[i]);
      if (expected[i].cmd == CMD_MPC && expected[i].mpc_op == MPC_ZQCAL_START)
        zq_start_pick = pick_cycle[i];
      if (expected[i].cmd == CMD_MPC && expected[i].mpc_op == MPC_ZQCAL_LATCH
          && pick_cycle[i] - zq_start_pick < zq_wait)
        $fatal(1, "ZQ latch %0d cycles after start, expected at least %0d",
               pick_cycle[i] - zq_start_pick, zq_wait);
    end

    if (reset_high_cycle - start_cycle < cfg.init.reset_cycles)
      $fatal(1, "dfi_reset_n low %0d cycles, expected %0d", reset_high_cycle - start_cycle,
             cfg.init.reset_cycles);
    if (first_req_cycle - complete_cycle < cfg.init.cke_cycles)
      $fatal(1, "first command %0d cycles after init complete, expected %0d",
             first_req_cycle - complete_cycle, cfg.init.cke_cycles);
    if (done_cycle <= pick_cycle[expected.size() - 1] + 1) $fatal(1, "init done before the last ack");
  endtask

  // a software command through the mailbox, checked against the responder
  task automatic mailbox_command(logic is_read, logic other_sc, logic stopped);
    qs_mr_req_t req;
    int unsigned n;
    int unsigned picks_before;
    int unsigned rsp_before;
    req = '0;
    req.valid = 1'b1;
    req.is_read = is_read;
    req.sc = other_sc ? 1'(1 - SC_ID) : 1'(SC_ID);
    req.rank = cfg.rank2 ? RANK_W'($urandom_range(1, 0)) : '0;
    req.addr = 8'($urandom);
    req.data = 8'($urandom);
    picks_before = picked.size();
    rsp_before = rsp_count;
    reg_sc_mr_req <= req;
    @(posedge clk);
    reg_sc_mr_req <= '0;
    n = 0;
    while (rsp_count == rsp_before && n < 200) begin
      @(posedge clk);
      n++;
    end
    if (other_sc) begin
      if (rsp_count != rsp_before || picked.size() != picks_before)
        $fatal(1, "command for the other subchannel was served");
      return;
    end
    if (rsp_count != rsp_before + 1) $fatal(1, "mailbox command got no response");
    if (stopped) begin
      if (picked.size() != picks_before || rsp_data != '0)
        $fatal(1, "mailbox command while stopped was issued or returned data");
      return;
    end
    if (picked.size() != picks_before + 1) $fatal(1, "mailbox command not issued once");
    if (picked[picks_before].cmd != (is_read ? CMD_MRR : CMD_MRW)
        || picked[picks_before].rank != req.rank || picked[picks_before].addr != req.addr
        || (!is_read && picked[picks_before].data != req.data))
      $fatal(1, "mailbox command %p for request %p", picked[picks_before], req);
    if (is_read && rsp_data != mrr_data_next) $fatal(1, "MRR data %h, expected %h", rsp_data, mrr_data_next);
    if (!is_read && rsp_data != '0) $fatal(1, "MRW response data not zero");
  endtask

  task automatic stop_controller(logic by_reset);
    @(negedge clk);
    if (by_reset) begin
      rst_n <= 1'b0;
      cfg.start = 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      cfg.start = 1'b0;
      @(posedge clk);
    end
    @(posedge clk);
    if (dfi_reset_n || dfi_init_start || ip_run || ip_init_done || ip_sch_maint.valid)
      $fatal(1, "outputs not back to reset state after a stop");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_init_power seed %0d", seed);
    cycle = 0;
    rst_n = 1'b0;
    cfg = '0;
    cq_empty = 1'b1;
    cq_rank_busy = '0;
    rh_ip_maint = '0;
    te_all_idle = 1'b1;
    reg_sc_mr_req = '0;
    phy_ip_mrr_data = '0;
    dfi_init_complete = 1'b0;
    max_pick_delay = 3;
    complete_delay = 3;
    monitor_clear();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // outputs after reset
    if (dfi_reset_n || dfi_init_start || ip_run) $fatal(1, "outputs active after reset");

    // a command before start completes at once
    mailbox_command(1'b1, 1'b0, 1'b1);
    picked.delete();
    pick_cycle.delete();

    for (int iter = 0; iter < 12; iter++) begin
      @(negedge clk);
      randomize_cfg(iter < 2);
      monitor_clear();
      @(negedge clk);
      cfg.start = 1'b1;

      // stop or reset in mid-sequence, then restart
      if (iter % 3 == 2) begin
        repeat ($urandom_range(200, 1)) @(posedge clk);
        stop_controller(1'($urandom_range(1, 0)));
        monitor_clear();
        @(negedge clk);
        cfg.start = 1'b1;
      end

      // a mailbox command accepted during power-up waits for its end
      if (iter % 4 == 1) begin
        qs_mr_req_t early;
        repeat ($urandom_range(5, 1)) @(posedge clk);
        early = '0;
        early.valid = 1'b1;
        early.sc = 1'(SC_ID);
        early.addr = 8'h2A;
        early.data = 8'h5C;
        reg_sc_mr_req <= early;
        @(posedge clk);
        reg_sc_mr_req <= '0;
      end

      wait_cycles_until_done();
      repeat (4) @(posedge clk);
      if (iter % 4 == 1) begin
        tb_cmd_t last;
        repeat (100) begin
          if (rsp_count == 0) @(posedge clk);
        end
        if (rsp_count != 1) $fatal(1, "early mailbox command not answered");
        last = picked.pop_back();
        void'(pick_cycle.pop_back());
        if (last.cmd != CMD_MRW || last.addr != 8'h2A || last.data != 8'h5C)
          $fatal(1, "early mailbox command issued as %p", last);
      end
      check_sequence();

      for (int m = 0; m < 20; m++) begin
        mailbox_command(1'($urandom_range(1, 0)), $urandom_range(9, 0) == 0, 1'b0);
      end
      stop_controller(1'($urandom_range(1, 0)));
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
