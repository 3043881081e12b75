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
  logic [NUM_RANKS-1:0] rh_ip_rank_want;
  logic [NUM_RANKS-1:0] rh_ip_sre_block;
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
      .rh_ip_rank_want  (rh_ip_rank_want),
      .rh_ip_sre_block  (rh_ip_sre_block),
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
  logic [NUM_RANKS-1:0] sre_block_prev;
  int unsigned withdraw_count;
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
      sre_block_prev <= '0;
      mrr_armed <= 1'b0;
      phy_ip_mrr_valid <= 1'b0;
    end else begin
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

      // handshake, where only an SRE whose rank's entry is blocked may be withdrawn
      if (start_prev && maint_prev.valid && !ack_prev && ip_sch_maint != maint_prev) begin
        if (maint_prev.cmd != CMD_SRE || !sre_block_prev[maint_prev.rank] || ip_sch_maint.valid)
          $fatal(1, "request changed before its ack");
        withdraw_count++;
      end
      if (start_prev && maint_prev.valid && !ack_prev && !sch_ip_maint_ack && maint_prev.cmd == CMD_SRE &&
          sre_block_prev[maint_prev.rank] && ip_sch_maint.valid)
        $fatal(1, "SRE to rank %0d still requested the cycle after its entry was blocked", maint_prev.rank);
      if (ip_sch_maint.valid && ip_sch_maint.cmd == CMD_SRE && (!maint_prev.valid || ack_prev) &&
          sre_block_prev[ip_sch_maint.rank])
        $fatal(1, "SRE to rank %0d requested while its entry was blocked", ip_sch_maint.rank);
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
      sre_block_prev <= rh_ip_sre_block;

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
    if (dfi_init_start || ip_run || ip_init_done || ip_sch_maint.valid)
      $fatal(1, "outputs not back to reset state after a stop");

    // dfi_reset_n waits for the commands already chosen to leave the DFI
    repeat (3) @(posedge clk);
    if (dfi_reset_n) $fatal(1, "dfi_reset_n still high in the fifth cycle of a stop");
  endtask

  // power model, kept from the picks and acknowledgements
  typedef enum logic [1:0] {
    M_ACTIVE,
    M_PD,
    M_SR,
    M_SR_REFRESH
  } m_state_e;

  localparam int unsigned SETTLE_MIN = 4;
  localparam int unsigned WAKE_BOUND = 300;

  m_state_e m_state[NUM_RANKS];
  int unsigned idle_run[NUM_RANKS];
  logic busy_prev[NUM_RANKS];
  logic rh_prev[NUM_RANKS];
  logic zq_open[NUM_RANKS];
  int unsigned zq_start_ack[NUM_RANKS];
  int unsigned zq_start_cycles[NUM_RANKS][$];
  int unsigned wake_wait[NUM_RANKS];
  int unsigned hold_run;
  int unsigned pde_count;
  int unsigned sre_count;
  int unsigned srx_count;
  int unsigned entry_pulses;
  int unsigned exit_pulses;
  int unsigned late_ack_count;
  logic exp_entry_pulse;
  logic exp_exit_pulse;
  logic run_prev;

  function automatic qs_pwr_state_e m_status(m_state_e s);
    case (s)
      M_PD: return PWR_DOWN;
      M_SR: return PWR_SELF_REFRESH;
      default: return PWR_ACTIVE;
    endcase
  endfunction

  function automatic int unsigned zq_wait_cycles();
    return (int'(cfg.timing.zqcal) + 7) / 8;
  endfunction

  task automatic model_reset();
    for (int r = 0; r < NUM_RANKS; r++) begin
      m_state[r] = M_ACTIVE;
      idle_run[r] = 0;
      busy_prev[r] = 1'b0;
      rh_prev[r] = 1'b0;
      zq_open[r] = 1'b0;
      wake_wait[r] = 0;
    end
    hold_run = 0;
    exp_entry_pulse = 1'b0;
    exp_exit_pulse = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n || !ip_run) begin
      if (rst_n && !run_prev && !ip_run) begin
        for (int r = 0; r < NUM_RANKS; r++)
          if (ip_rank_pwr[r] != PWR_ACTIVE) $fatal(1, "rank %0d in a power state while stopped", r);
        if (ip_qa_hold || ip_sr_active || ip_sr_entry_pulse || ip_sr_exit_pulse)
          $fatal(1, "power outputs set while stopped");
      end
      model_reset();
    end else begin
      logic new_req;
      int r;

      // status against the model
      for (int k = 0; k < NUM_RANKS; k++) begin
        if (ip_rank_pwr[k] != m_status(m_state[k]))
          $fatal(1, "rank %0d status %s, model %s", k, ip_rank_pwr[k].name(), m_state[k].name());
        if (ip_rh_rank_asleep[k] != (m_state[k] == M_SR))
          $fatal(1, "rank %0d refresh hold %b in model state %s", k, ip_rh_rank_asleep[k],
                 m_state[k].name());
        for (int b = k * NUM_BG * NUM_BA; b < (k + 1) * NUM_BG * NUM_BA; b++) begin
          if (ip_sch_act_block[b] != (m_state[k] inside {M_SR, M_SR_REFRESH}))
            $fatal(1, "bank %0d act block %b in model state %s", b, ip_sch_act_block[b],
                   m_state[k].name());
        end
      end
      if (ip_sr_active != (m_state[0] == M_SR || m_state[1] == M_SR))
        $fatal(1, "sr_active %b against the model", ip_sr_active);
      if (ip_sr_entry_pulse != exp_entry_pulse) $fatal(1, "entry pulse %b, expected %b", ip_sr_entry_pulse, exp_entry_pulse);
      if (ip_sr_exit_pulse != exp_exit_pulse) $fatal(1, "exit pulse %b, expected %b", ip_sr_exit_pulse, exp_exit_pulse);
      if (ip_sr_entry_pulse) entry_pulses++;
      if (ip_sr_exit_pulse) exit_pulses++;
      exp_entry_pulse = 1'b0;
      exp_exit_pulse = 1'b0;

      // rules for a new request
      new_req = ip_sch_maint.valid && (!maint_prev.valid || ack_prev);
      r = int'(ip_sch_maint.rank);
      if (new_req) begin
        case (m_state[r])
          M_PD: if (ip_sch_maint.cmd != CMD_PDX) $fatal(1, "%s to powered-down rank %0d", ip_sch_maint.cmd.name(), r);
          M_SR: if (ip_sch_maint.cmd != CMD_SRX) $fatal(1, "%s to rank %0d in self-refresh", ip_sch_maint.cmd.name(), r);
          M_SR_REFRESH:
          if (ip_sch_maint.cmd != CMD_REFAB) $fatal(1, "%s before the refresh after SRX, rank %0d", ip_sch_maint.cmd.name(), r);
          default:
          if (ip_sch_maint.cmd inside {CMD_PDX, CMD_SRX, CMD_REFAB})
            $fatal(1, "%s to active rank %0d", ip_sch_maint.cmd.name(), r);
        endcase
        case (ip_sch_maint.cmd)
          CMD_PDE: begin
            if (cfg.pwr.pd_idle == 0 || idle_run[r] < cfg.pwr.pd_idle)
              $fatal(1, "PDE to rank %0d after %0d idle cycles, PD_IDLE %0d", r, idle_run[r], cfg.pwr.pd_idle);
            if (zq_open[r]) $fatal(1, "PDE to rank %0d between ZQ start and latch", r);
            if (rh_prev[r]) $fatal(1, "PDE to rank %0d with a refresh request pending", r);
            if (cfg.pwr.sr_req) $fatal(1, "PDE to rank %0d while SR_REQ is set", r);
          end
          CMD_SRE: begin
            if (hold_run < SETTLE_MIN) $fatal(1, "SRE to rank %0d after %0d held cycles", r, hold_run);
            if (busy_prev[r]) $fatal(1, "SRE to rank %0d with work queued", r);
            if (zq_open[r]) $fatal(1, "SRE to rank %0d between ZQ start and latch", r);
            if (!cfg.pwr.sr_req && cfg.pwr.sr_idle == 0) $fatal(1, "SRE to rank %0d without a cause", r);
          end
          CMD_SRX: if (cfg.pwr.sr_req) $fatal(1, "SRX to rank %0d while SR_REQ is set", r);
          CMD_MPC: begin
            if (ip_sch_maint.mpc_op == MPC_ZQCAL_START) begin
              if (zq_open[r]) $fatal(1, "second ZQ start to rank %0d", r);
              if (cfg.pwr.zq_interval == 0) $fatal(1, "periodic ZQ to rank %0d while disabled", r);
            end else if (ip_sch_maint.mpc_op == MPC_ZQCAL_LATCH) begin
              if (!zq_open[r]) $fatal(1, "ZQ latch to rank %0d without a start", r);
              if (cycle - zq_start_ack[r] < zq_wait_cycles())
                $fatal(1, "ZQ latch to rank %0d %0d cycles after start, tZQCAL %0d", r,
                       cycle - zq_start_ack[r], zq_wait_cycles());
            end
          end
          default: ;
        endcase
      end

      // acknowledgements move the model, and a withdrawn SRE may still be acknowledged a cycle late
      if (sch_ip_maint_ack && !ip_sch_maint.valid && maint_prev.valid && maint_prev.cmd == CMD_SRE) begin
        r = int'(maint_prev.rank);
        m_state[r] = M_SR;
        exp_entry_pulse = 1'b1;
        sre_count++;
        late_ack_count++;
      end else if (sch_ip_maint_ack && ip_sch_maint.valid) begin
        case (ip_sch_maint.cmd)
          CMD_PDE: begin
            m_state[r] = M_PD;
            pde_count++;
          end
          CMD_PDX: m_state[r] = M_ACTIVE;
          CMD_SRE: begin
            m_state[r] = M_SR;
            exp_entry_pulse = 1'b1;
            sre_count++;
          end
          CMD_SRX: begin
            m_state[r] = M_SR_REFRESH;
            exp_exit_pulse = 1'b1;
            srx_count++;
          end
          CMD_REFAB: m_state[r] = M_ACTIVE;
          CMD_MPC: begin
            if (ip_sch_maint.mpc_op == MPC_ZQCAL_START) begin
              zq_open[r] = 1'b1;
              zq_start_ack[r] = cycle;
              zq_start_cycles[r].push_back(cycle);
            end else begin
              zq_open[r] = 1'b0;
            end
          end
          default: ;
        endcase
      end

      // a powered-down rank with work or a refresh request wakes within the bound
      for (int k = 0; k < NUM_RANKS; k++) begin
        if (m_state[k] == M_PD && (cq_rank_busy[k] || rh_ip_rank_want[k]))
          wake_wait[k]++;
        else wake_wait[k] = 0;
        if (wake_wait[k] > WAKE_BOUND) $fatal(1, "powered-down rank %0d did not wake", k);
      end

      hold_run = ip_qa_hold ? hold_run + 1 : 0;
      for (int k = 0; k < NUM_RANKS; k++) begin
        idle_run[k] = cq_rank_busy[k] ? 0 : idle_run[k] + 1;
        busy_prev[k] = cq_rank_busy[k];
        rh_prev[k] = rh_ip_rank_want[k];
      end
    end
    run_prev = ip_run;
  end

  function automatic int unsigned ranks_present();
    return cfg.rank2 ? 2 : 1;
  endfunction

  task automatic wait_state(int r, m_state_e s, int unsigned bound, string what);
    int unsigned n;
    n = 0;
    while (m_state[r] != s) begin
      @(posedge clk);
      n++;
      if (n > bound) $fatal(1, "rank %0d not %s after %0d cycles (%s)", r, s.name(), bound, what);
    end
  endtask

  task automatic power_clear();
    @(negedge clk);
    cfg.pwr = '0;
    cq_rank_busy = '0;
    rh_ip_rank_want = '0;
    rh_ip_sre_block = '0;
  endtask

  // every rank back to active with everything disabled
  task automatic power_quiet();
    power_clear();
    for (int r = 0; r < ranks_present(); r++) begin
      if (m_state[r] != M_ACTIVE) begin
        @(negedge clk);
        cq_rank_busy[r] = 1'b1;
        wait_state(r, M_ACTIVE, WAKE_BOUND, "quiet");
        @(negedge clk);
        cq_rank_busy[r] = 1'b0;
      end
    end
    for (int r = 0; r < ranks_present(); r++) begin
      int unsigned n;
      n = 0;
      while (zq_open[r]) begin
        @(posedge clk);
        if (++n > zq_wait_cycles() + WAKE_BOUND) $fatal(1, "ZQ latch missing on rank %0d", r);
      end
    end
    repeat (40) @(posedge clk);
  endtask

  // periodic zq against the model's due points
  task automatic scenario_zq();
    int unsigned interval;
    int unsigned begin_cycle;
    int unsigned periods;
    interval = zq_wait_cycles() + $urandom_range(600, 100);
    periods = 5;
    for (int r = 0; r < NUM_RANKS; r++) zq_start_cycles[r].delete();
    @(negedge clk);
    cfg.pwr.zq_interval = 24'(interval);
    begin_cycle = cycle;
    repeat (periods * interval + 2) begin
      @(negedge clk);
      for (int r = 0; r < NUM_RANKS; r++) if ($urandom_range(9, 0) == 0) cq_rank_busy[r] = !cq_rank_busy[r];
    end
    for (int r = 0; r < ranks_present(); r++) begin
      if (zq_start_cycles[r].size() < periods - 2 || zq_start_cycles[r].size() > periods)
        $fatal(1, "rank %0d: %0d ZQ starts in %0d intervals", r, zq_start_cycles[r].size(), periods);
      foreach (zq_start_cycles[r][k]) begin
        int unsigned due;
        due = ((k == 0) ? begin_cycle : zq_start_cycles[r][k-1]) + interval;
        if (zq_start_cycles[r][k] < due || zq_start_cycles[r][k] > due + WAKE_BOUND)
          $fatal(1, "rank %0d ZQ start %0d at cycle %0d, due at %0d", r, k, zq_start_cycles[r][k], due);
      end
    end
    if (!cfg.rank2 && zq_start_cycles[1].size() != 0) $fatal(1, "ZQ to an absent rank");
    power_quiet();
  endtask

  // software request with writes still queued
  task automatic scenario_sr_request();
    int unsigned entries;
    int unsigned exits;
    entries = entry_pulses;
    exits = exit_pulses;
    @(negedge clk);
    for (int r = 0; r < ranks_present(); r++) cq_rank_busy[r] = 1'b1;
    cfg.pwr.sr_req = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    if (!ip_qa_hold) $fatal(1, "no admission hold after SR_REQ");
    repeat ($urandom_range(200, 20)) @(posedge clk);
    for (int r = 0; r < ranks_present(); r++) begin
      if (m_state[r] != M_ACTIVE) $fatal(1, "rank %0d left active with work queued", r);
      @(negedge clk);
      cq_rank_busy[r] = 1'b0;
      wait_state(r, M_SR, WAKE_BOUND, "SR_REQ after drain");
      repeat ($urandom_range(30, 0)) @(posedge clk);
    end
    repeat (3) @(posedge clk);
    #1;
    if (ip_qa_hold) $fatal(1, "admission hold after every rank entered self-refresh");
    if (entry_pulses - entries != ranks_present()) $fatal(1, "%0d entry pulses", entry_pulses - entries);

    // work and refresh requests do not wake a rank held by SR_REQ
    @(negedge clk);
    cq_rank_busy[0] = 1'b1;
    rh_ip_rank_want = '1;
    repeat ($urandom_range(300, 50)) @(posedge clk);
    for (int r = 0; r < ranks_present(); r++)
      if (m_state[r] != M_SR) $fatal(1, "rank %0d left self-refresh with SR_REQ set", r);
    @(negedge clk);
    rh_ip_rank_want = '0;
    cfg.pwr.sr_req = 1'b0;
    for (int r = 0; r < ranks_present(); r++) wait_state(r, M_ACTIVE, WAKE_BOUND, "SR_REQ clear");
    repeat (3) @(posedge clk);
    if (exit_pulses - exits != ranks_present()) $fatal(1, "%0d exit pulses", exit_pulses - exits);
    power_quiet();
  endtask

  // idle timer entry, exit on work
  task automatic scenario_sr_idle();
    int unsigned idle;
    idle = $urandom_range(300, 20);
    @(negedge clk);
    cfg.pwr.sr_idle = 24'(idle);
    for (int r = 0; r < ranks_present(); r++) wait_state(r, M_SR, idle + WAKE_BOUND, "SR_IDLE");

    // work wakes only its own rank
    @(negedge clk);
    cq_rank_busy[0] = 1'b1;
    wait_state(0, M_ACTIVE, WAKE_BOUND, "work after idle entry");
    repeat ($urandom_range(100, 10)) @(posedge clk);
    if (cfg.rank2 && m_state[1] != M_SR) $fatal(1, "rank 1 woke for rank 0 work");

    // work that arrives while the hold is up is drained before SRE
    @(negedge clk);
    cq_rank_busy[0] = 1'b0;
    while (!ip_qa_hold) @(posedge clk);
    @(negedge clk);
    cq_rank_busy[0] = 1'b1;
    repeat ($urandom_range(40, 1)) @(posedge clk);
    if (m_state[0] == M_SR) $fatal(1, "rank 0 entered self-refresh with work queued");
    @(negedge clk);
    cq_rank_busy[0] = 1'b0;
    wait_state(0, M_SR, WAKE_BOUND, "SR_IDLE after late work");

    @(negedge clk);
    cfg.pwr.sr_idle = '0;
    if (cfg.rank2) begin
      cq_rank_busy[1] = 1'b1;
      wait_state(1, M_ACTIVE, WAKE_BOUND, "work on rank 1");
    end
    power_quiet();
  endtask

  // bursty work with power-down
  task automatic scenario_pd();
    int unsigned pdes;
    pdes = pde_count;
    @(negedge clk);
    cfg.pwr.pd_idle = 16'($urandom_range(60, 1));
    repeat (4000) begin
      @(negedge clk);
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (cq_rank_busy[r] ? $urandom_range(19, 0) == 0 : $urandom_range(199, 0) == 0)
          cq_rank_busy[r] = !cq_rank_busy[r];
      end
    end
    if (pde_count == pdes) $fatal(1, "no power-down entry in bursty traffic");
    power_quiet();
  endtask

  // refresh request and mailbox command for a powered-down rank
  task automatic scenario_pd_refresh();
    @(negedge clk);
    cfg.pwr.pd_idle = 16'($urandom_range(40, 1));
    for (int k = 0; k < 3; k++) begin
      int r;
      r = $urandom_range(ranks_present() - 1, 0);
      wait_state(r, M_PD, 100 + WAKE_BOUND, "PD_IDLE");
      repeat ($urandom_range(50, 0)) @(posedge clk);
      @(negedge clk);
      rh_ip_rank_want = '0;
      rh_ip_rank_want[r] = 1'b1;
      wait_state(r, M_ACTIVE, WAKE_BOUND, "refresh request");
      repeat ($urandom_range(20, 1)) @(posedge clk);
      @(negedge clk);
      rh_ip_rank_want = '0;
    end

    // mailbox command wakes the rank first
    begin
      qs_mr_req_t req;
      int unsigned picks_before;
      int unsigned rsp_before;
      int unsigned n;
      wait_state(0, M_PD, 100 + WAKE_BOUND, "PD_IDLE before mailbox");
      picks_before = picked.size();
      rsp_before = rsp_count;
      req = '0;
      req.valid = 1'b1;
      req.sc = 1'(SC_ID);
      req.addr = 8'h11;
      req.data = 8'h22;
      @(negedge clk);
      reg_sc_mr_req = req;
      @(negedge clk);
      reg_sc_mr_req = '0;
      n = 0;
      while (rsp_count == rsp_before) begin
        @(posedge clk);
        if (++n > WAKE_BOUND) $fatal(1, "mailbox command to a powered-down rank not answered");
      end
      // the rank's own picks are PDX then the MRW, other ranks may interleave
      begin
        tb_cmd_t own[$];
        for (int i = picks_before; i < picked.size(); i++) if (picked[i].rank == 0) own.push_back(picked[i]);
        if (own.size() != 2 || own[0].cmd != CMD_PDX || own[1].cmd != CMD_MRW || own[1].addr != 8'h11)
          $fatal(1, "mailbox to a powered-down rank picked %p", own);
      end
    end
    power_quiet();
  endtask

  // reset or stop in each power state, then power-up reruns
  task automatic scenario_reset(int unsigned which);
    case (which % 4)
      0: begin
        @(negedge clk);
        cfg.pwr.pd_idle = 16'($urandom_range(40, 1));
        wait_state(0, M_PD, 100 + WAKE_BOUND, "PD before reset");
      end
      1: begin
        @(negedge clk);
        cfg.pwr.sr_idle = 24'($urandom_range(40, 1));
        wait_state(0, M_SR, 100 + WAKE_BOUND, "SR before reset");
      end
      2: begin
        @(negedge clk);
        cq_rank_busy[0] = 1'b1;
        cfg.pwr.sr_req = 1'b1;
        repeat ($urandom_range(40, 5)) @(posedge clk);
        if (!ip_qa_hold) $fatal(1, "no hold during SR entry");
      end
      default: begin
        @(negedge clk);
        cfg.timing.zqcal = 16'(3000);
        cfg.pwr.zq_interval = 24'($urandom_range(60, 10));
        while (!zq_open[0]) @(posedge clk);
        repeat ($urandom_range(100, 1)) @(posedge clk);
      end
    endcase
    stop_controller(1'($urandom_range(1, 0)));
    @(posedge clk);
    #1;
    for (int r = 0; r < NUM_RANKS; r++) if (ip_rank_pwr[r] != PWR_ACTIVE) $fatal(1, "rank %0d power state kept over a stop", r);
    if (ip_qa_hold || ip_sr_active || ip_rh_rank_asleep != '0 || ip_sch_act_block != '0)
      $fatal(1, "power outputs kept over a stop");
    power_clear();
    monitor_clear();
    @(negedge clk);
    cfg.start = 1'b1;
    wait_cycles_until_done();
    repeat (4) @(posedge clk);
    check_sequence();
  endtask

  // Self-refresh entry is held back while the refresh unit blocks it. A blocked rank stays active
  // under SR_REQ, an SRE already requested is withdrawn, and entry follows once the block drops. The
  // block is raised at random points around the SRE request and its acknowledge, so some SREs are
  // acknowledged in the cycle of their withdrawal and still enter.
  task automatic scenario_sr_block();
    int unsigned sres;
    int unsigned delay_saved;
    sres = sre_count;
    @(negedge clk);
    rh_ip_sre_block[0] = 1'b1;
    cfg.pwr.sr_req = 1'b1;
    repeat ($urandom_range(400, 100)) @(posedge clk);
    if (m_state[0] != M_ACTIVE) $fatal(1, "rank 0 entered self-refresh while its entry was blocked");
    if (cfg.rank2 && m_state[1] != M_SR) $fatal(1, "rank 1 held back by the block of rank 0");
    @(negedge clk);
    rh_ip_sre_block[0] = 1'b0;
    wait_state(0, M_SR, WAKE_BOUND, "SR_REQ after the block dropped");
    @(negedge clk);
    cfg.pwr.sr_req = 1'b0;
    for (int r = 0; r < ranks_present(); r++) wait_state(r, M_ACTIVE, WAKE_BOUND, "SR_REQ clear");
    repeat (20) @(posedge clk);

    // block raised while the SRE waits for the scheduler
    delay_saved = max_pick_delay;
    max_pick_delay = 12;
    for (int k = 0; k < 24; k++) begin
      int unsigned n;
      @(negedge clk);
      cfg.pwr.sr_req = 1'b1;
      n = 0;
      while (!(ip_sch_maint.valid && ip_sch_maint.cmd == CMD_SRE && ip_sch_maint.rank == 0)) begin
        @(negedge clk);
        if (++n > WAKE_BOUND) $fatal(1, "no SRE request to rank 0");
      end
      repeat ($urandom_range(12, 0)) @(negedge clk);
      rh_ip_sre_block[0] = 1'b1;
      repeat ($urandom_range(40, 3)) @(negedge clk);
      if (m_state[0] == M_ACTIVE && ip_sch_maint.valid && ip_sch_maint.cmd == CMD_SRE && ip_sch_maint.rank == 0)
        $fatal(1, "SRE to rank 0 requested under the block");
      rh_ip_sre_block[0] = 1'b0;
      wait_state(0, M_SR, WAKE_BOUND, "SRE after the block dropped");
      @(negedge clk);
      cfg.pwr.sr_req = 1'b0;
      for (int r = 0; r < ranks_present(); r++) wait_state(r, M_ACTIVE, WAKE_BOUND, "SR_REQ clear");
      repeat ($urandom_range(20, 1)) @(posedge clk);
    end
    max_pick_delay = delay_saved;
    if (sre_count - sres < 25) $fatal(1, "%0d SREs in the block scenario", sre_count - sres);
    power_quiet();
  endtask

  task automatic power_scenario(int unsigned iter);
    case (iter % 7)
      0: scenario_zq();
      1: scenario_sr_request();
      2: scenario_sr_idle();
      3: scenario_pd();
      4: scenario_pd_refresh();
      5: scenario_sr_block();
      default: scenario_reset(iter / 7 + $urandom_range(3, 0));
    endcase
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
    rh_ip_rank_want = '0;
    rh_ip_sre_block = '0;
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

    model_reset();
    run_prev = 1'b0;
    entry_pulses = 0;
    exit_pulses = 0;
    pde_count = 0;
    sre_count = 0;
    srx_count = 0;
    late_ack_count = 0;
    withdraw_count = 0;
    for (int iter = 0; iter < 21; iter++) begin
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
      power_scenario(iter);
      stop_controller(1'($urandom_range(1, 0)));
    end

    $display("power: %0d PDE, %0d SRE, %0d SRX, %0d entry and %0d exit pulses", pde_count, sre_count,
             srx_count, entry_pulses, exit_pulses);
    $display("blocked SRE: %0d withdrawn, %0d acknowledged in the cycle after the withdrawal", withdraw_count,
             late_ack_count);
    if (pde_count == 0 || sre_count == 0 || srx_count == 0) $fatal(1, "power scenarios did not run");
    if (withdraw_count == 0) $fatal(1, "no SRE was withdrawn");
    $display("TEST PASSED");
    $finish;
  end

endmodule
