module tb_refresh_rh;
  import qs_pkg::*;

  // model state in the clocked processes is updated with blocking assignments on purpose
  /* verilator lint_off BLKSEQ */

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned MAX_URGENT_DELAY = 24;

  logic clk;
  // the testbench samples the reset in clocked processes
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  qs_cfg_t cfg;
  logic ip_rh_run;
  logic [NUM_RANKS-1:0] cq_rank_busy;
  qs_act_evt_t sch_rh_act;
  qs_maint_req_t rh_sch_maint;
  logic sch_rh_maint_ack;
  logic [NUM_BANKS-1:0] rh_sch_act_block;
  logic rh_refab_pulse;
  logic rh_refsb_pulse;
  logic rh_rfm_pulse;

  qs_refresh_rh u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .ip_rh_run       (ip_rh_run),
      .cq_rank_busy    (cq_rank_busy),
      .sch_rh_act      (sch_rh_act),
      .rh_sch_maint    (rh_sch_maint),
      .sch_rh_maint_ack(sch_rh_maint_ack),
      .rh_sch_act_block(rh_sch_act_block),
      .rh_refab_pulse  (rh_refab_pulse),
      .rh_refsb_pulse  (rh_refsb_pulse),
      .rh_rfm_pulse    (rh_rfm_pulse)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // busy pattern kinds
  localparam int unsigned BUSY_RANDOM = 0;
  localparam int unsigned BUSY_ALL = 1;
  localparam int unsigned BUSY_NONE = 2;

  int unsigned seed;
  int unsigned cycle;
  int unsigned busy_kind;
  int unsigned busy_flip_chance;
  int unsigned pullin_chance;

  // model state
  longint run_cycles;
  longint issued[NUM_RANKS];
  longint max_credit[NUM_RANKS];
  longint min_credit[NUM_RANKS];
  int refi_nck;
  int unsigned acks_seen;
  int unsigned pulses_seen;
  int postpone_max;
  int pullin_max;

  // responder state
  int unsigned pick_delay;
  logic pick_armed;
  qs_maint_req_t maint_prev;
  logic unused_maint_prev;
  logic ack_prev;
  logic fire_prev;
  logic [NUM_RANKS-1:0] busy_prev;

  assign unused_maint_prev = ^maint_prev;

  function automatic longint model_credit(logic [RANK_W-1:0] r);
    return (run_cycles * 8) / longint'(refi_nck) - issued[r];
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // scheduler responder, model and checks
  always @(posedge clk) begin
    if (!rst_n) begin
      sch_rh_maint_ack <= 1'b0;
      pick_armed <= 1'b0;
      maint_prev <= '0;
      ack_prev <= 1'b0;
      fire_prev <= 1'b0;
    end else begin
      if (rh_refsb_pulse || rh_rfm_pulse || rh_sch_act_block != '0)
        $fatal(1, "refsb, rfm or act block driven");

      if (rh_sch_maint.valid) begin
        if (rh_sch_maint.cmd != CMD_REFAB) $fatal(1, "request is not REFab");
        if (rh_sch_maint.rank != 0 && !cfg.rank2) $fatal(1, "REFab to an absent rank");
        if (maint_prev.valid && !ack_prev) begin
          if (rh_sch_maint.rank != maint_prev.rank) $fatal(1, "request rank changed before ack");
          if (maint_prev.urgent && !rh_sch_maint.urgent) $fatal(1, "urgency dropped before ack");
        end
        if (!maint_prev.valid && !rh_sch_maint.urgent && busy_prev[rh_sch_maint.rank])
          $fatal(1, "pull-in REFab requested for a busy rank %0d", rh_sch_maint.rank);
      end else if (maint_prev.valid && !ack_prev && ip_rh_run) begin
        $fatal(1, "request withdrawn before ack");
      end
      if (maint_prev.valid && ack_prev && rh_sch_maint.valid)
        $fatal(1, "request still valid the cycle after its ack");

      // model credit of the cycle, against the bounds and the design
      if (ip_rh_run) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          longint credit;
          if (r == 1 && !cfg.rank2) continue;
          credit = model_credit(RANK_W'(r));
          if (credit > longint'(postpone_max))
            $fatal(1, "rank %0d credit %0d above postpone limit %0d", r, credit, postpone_max);
          if (credit < -longint'(pullin_max))
            $fatal(1, "rank %0d credit %0d below pull-in limit %0d", r, credit, pullin_max);
          if (credit != longint'(u_dut.credit_q[r]))
            $fatal(1, "rank %0d model credit %0d, design %0d", r, credit, u_dut.credit_q[r]);
          if (credit > max_credit[r]) max_credit[r] = credit;
          if (credit < min_credit[r]) min_credit[r] = credit;
        end
        if (rh_sch_maint.valid && sch_rh_maint_ack) begin
          issued[rh_sch_maint.rank]++;
          acks_seen++;
        end
        run_cycles++;
      end
      if (rh_refab_pulse) pulses_seen++;
      if (rh_refab_pulse != fire_prev) $fatal(1, "refab pulse does not follow its ack");
      fire_prev <= rh_sch_maint.valid && sch_rh_maint_ack;

      // pick, then ack one cycle later
      sch_rh_maint_ack <= 1'b0;
      if (rh_sch_maint.valid && !sch_rh_maint_ack) begin
        if (!pick_armed) begin
          pick_armed <= 1'b1;
          pick_delay <= $urandom_range(MAX_URGENT_DELAY, 0);
        end else if (rh_sch_maint.urgent) begin
          if (pick_delay == 0) begin
            sch_rh_maint_ack <= 1'b1;
            pick_armed <= 1'b0;
          end else begin
            pick_delay <= pick_delay - 1;
          end
        end else if (!cq_rank_busy[rh_sch_maint.rank] && $urandom_range(99, 0) < pullin_chance) begin
          sch_rh_maint_ack <= 1'b1;
          pick_armed <= 1'b0;
        end
      end
      maint_prev <= rh_sch_maint;
      ack_prev <= sch_rh_maint_ack;
    end
    busy_prev <= cq_rank_busy;
  end

  // busy stimulus
  always @(posedge clk) begin
    case (busy_kind)
      BUSY_ALL:  cq_rank_busy <= '1;
      BUSY_NONE: cq_rank_busy <= '0;
      default: begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if ($urandom_range(999, 0) < busy_flip_chance) cq_rank_busy[r] <= ~cq_rank_busy[r];
        end
      end
    endcase
  end

  task automatic model_clear();
    run_cycles = 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      issued[r] = 0;
      max_credit[r] = 0;
      min_credit[r] = 0;
    end
  endtask

  task automatic configure(int unsigned postpone, int unsigned pullin, int unsigned refi,
                           logic rank2, qs_ref_mode_e mode);
    cfg = '0;
    cfg.rank2 = rank2;
    cfg.rh.ref_mode = mode;
    cfg.rh.postpone_max = 4'(postpone);
    cfg.rh.pullin_max = 4'(pullin);
    cfg.timing.refi1 = REFI_W'(refi);
    cfg.timing.refi2 = REFI_W'(refi);
    if (mode == REF_1X_AB) cfg.timing.refi2 = REFI_W'($urandom_range(20000, 9));
    else cfg.timing.refi1 = REFI_W'($urandom_range(20000, 9));
    postpone_max = int'(postpone);
    pullin_max = int'(pullin);
    refi_nck = int'(refi);
  endtask

  task automatic run_phase(int unsigned kind, int unsigned cycles);
    busy_kind = kind;
    repeat (cycles) @(posedge clk);
  endtask

  // a whole test of one setting: pull in, postpone, random, reset or stop mid-run
  task automatic run_setting(int unsigned postpone, int unsigned pullin, int unsigned refi,
                             logic rank2, qs_ref_mode_e mode, int unsigned stop_kind);
    int unsigned interval_cycles;
    int unsigned limit;
    configure(postpone, pullin, refi, rank2, mode);
    interval_cycles = (refi + 7) / 8;
    @(posedge clk);
    model_clear();
    ip_rh_run <= 1'b1;

    run_phase(BUSY_NONE, interval_cycles * 2 + 100 * (pullin + 2));
    for (int r = 0; r < (rank2 ? 2 : 1); r++) begin
      if (model_credit(RANK_W'(r)) > -longint'(pullin) + 1)
        $fatal(1, "idle rank %0d was not pulled in (credit %0d)", r, model_credit(RANK_W'(r)));
    end

    run_phase(BUSY_ALL, interval_cycles * (postpone + pullin + 3));
    for (int r = 0; r < (rank2 ? 2 : 1); r++) begin
      if (max_credit[r] != longint'(postpone))
        $fatal(1, "busy rank %0d peaked at credit %0d, not %0d", r, max_credit[r], postpone);
    end

    busy_flip_chance = $urandom_range(200, 1);
    run_phase(BUSY_RANDOM, interval_cycles * 30);
    busy_flip_chance = $urandom_range(20, 1);
    run_phase(BUSY_RANDOM, interval_cycles * 30);

    limit = $urandom_range(interval_cycles * 4, 1);
    run_phase(BUSY_RANDOM, limit);
    if (stop_kind == 1) begin
      rst_n <= 1'b0;
      ip_rh_run <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      ip_rh_run <= 1'b0;
      @(posedge clk);
    end
    @(posedge clk);
    if (rh_sch_maint.valid) $fatal(1, "request survived a stop");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_refresh_rh seed %0d", seed);
    cycle = 0;
    rst_n = 1'b0;
    ip_rh_run = 1'b0;
    cq_rank_busy = '0;
    sch_rh_act = '0;
    busy_kind = BUSY_NONE;
    busy_flip_chance = 10;
    pullin_chance = 30;
    acks_seen = 0;
    pulses_seen = 0;
    cfg = '0;
    refi_nck = 1000;
    model_clear();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // performance set, one and two ranks
    run_setting(4, 4, 11232, 1'b1, REF_1X_AB, 0);
    run_setting(4, 4, 5616, 1'b0, REF_2X_AB, 1);

    // no postponement, large pull-in
    run_setting(0, 15, $urandom_range(1600, 600), 1'b1, REF_1X_AB, 0);
    run_setting(0, 1, $urandom_range(1600, 600), 1'b1, REF_2X_SB, 1);

    // random limits
    for (int i = 0; i < 6; i++) begin
      pullin_chance = $urandom_range(100, 5);
      run_setting($urandom_range(8, 0), $urandom_range(15, 1), $urandom_range(2400, 600),
                  1'($urandom_range(1, 0)), REF_1X_AB, $urandom_range(1, 0));
    end

    repeat (2) @(posedge clk);
    $display("refreshes acknowledged %0d, refab pulses %0d", acks_seen, pulses_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
