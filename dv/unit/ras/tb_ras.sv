module tb_ras;
  import qs_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int CNT_MAX = (1 << DEV_CNT_W) - 1;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int cycle;

  qs_cfg_t cfg;
  qs_ecc_event_t [NUM_SC-1:0] events;
  qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] marks;
  logic mark_wr;
  logic mark_sc;
  logic [RANK_W-1:0] mark_rank;
  qs_mark_t mark;
  qs_err_log_t first;
  qs_err_log_t last;
  logic log_clear;
  logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0][DEV_CNT_W-1:0] dev_cnt;
  logic [DEV_CNT_W-1:0] wb_dropped;
  logic [NUM_IRQ-1:0] irq;
  logic [NUM_SC-1:0] qa_rd_valid;
  logic [NUM_SC-1:0] qa_rd_ready;
  qs_line_req_t [NUM_SC-1:0] qa_rd_req;
  logic [NUM_SC-1:0] qa_wr_valid;
  logic [NUM_SC-1:0] qa_wr_ready;
  qs_line_req_t [NUM_SC-1:0] qa_wr_req;

  qs_ras u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .sc_ras_event      (events),
      .ras_sc_mark       (marks),
      .reg_ras_mark_wr   (mark_wr),
      .reg_ras_mark_sc   (mark_sc),
      .reg_ras_mark_rank (mark_rank),
      .reg_ras_mark      (mark),
      .ras_reg_first     (first),
      .ras_reg_last      (last),
      .reg_ras_log_clear (log_clear),
      .ras_reg_dev_cnt   (dev_cnt),
      .ras_reg_wb_dropped(wb_dropped),
      .ras_reg_irq       (irq),
      .ras_qa_rd_valid   (qa_rd_valid),
      .ras_qa_rd_ready   (qa_rd_ready),
      .ras_qa_rd_req     (qa_rd_req),
      .ras_qa_wr_valid   (qa_wr_valid),
      .ras_qa_wr_ready   (qa_wr_ready),
      .ras_qa_wr_req     (qa_wr_req)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // reference state
  int model_cnt[NUM_SC][NUM_RANKS][NUM_DEV];
  qs_err_log_t model_first;
  qs_err_log_t model_last;
  qs_mark_t model_mark[NUM_SC][NUM_RANKS];
  logic [NUM_IRQ-1:0] model_irq;
  int corrected_events;
  int checks;

  task automatic model_reset();
    foreach (model_cnt[s, r, d]) model_cnt[s][r][d] = 0;
    foreach (model_mark[s, r]) model_mark[s][r] = '0;
    model_first = '0;
    model_last  = '0;
    model_irq   = '0;
  endtask

  // the event's valid and destination do not enter the log
  function automatic qs_err_log_t log_record(bit sc, qs_ecc_event_t ev);
    /* verilator lint_off UNUSEDSIGNAL */
    qs_ecc_event_t unused;
    /* verilator lint_on UNUSEDSIGNAL */
    qs_err_log_t   rec;
    rec.valid = 1'b1;
    rec.kind = ev.kind;
    unused = ev;
    rec.sc = sc;
    rec.src = ev.src;
    rec.addr = ev.addr;
    rec.dev = '0;
    for (int d = 0; d < NUM_DEV; d++) begin
      if (ev.dev_syms[d] != 0) begin
        rec.dev = DEV_W'(d);
        break;
      end
    end
    return rec;
  endfunction

  task automatic check_outputs();
    foreach (model_cnt[s, r, d]) begin
      if (int'(dev_cnt[s][r][d]) != model_cnt[s][r][d])
        $fatal(
            1,
            "counter sc %0d rank %0d device %0d is %0d, expected %0d",
            s,
            r,
            d,
            dev_cnt[s][r][d],
            model_cnt[s][r][d]
        );
    end
    if (first != model_first) $fatal(1, "first error log %p, expected %p", first, model_first);
    if (last != model_last) $fatal(1, "last error log %p, expected %p", last, model_last);
    foreach (model_mark[s, r]) begin
      if (marks[s][r] != model_mark[s][r]) $fatal(1, "mark sc %0d rank %0d wrong", s, r);
    end
    if (irq != model_irq) $fatal(1, "interrupt causes %b, expected %b", irq, model_irq);
    if (qa_rd_valid != '0 || qa_wr_valid != '0 || wb_dropped != '0 || qa_rd_req != '0 || qa_wr_req != '0)
      $fatal(1, "scrub or write-back request raised");
    checks++;
  endtask

  // one cycle: check, then drive new inputs and advance the model
  task automatic step(int event_rate, bit sat_rank, int sat_dev);
    @(negedge clk);
    check_outputs();
    drive(event_rate, sat_rank, sat_dev);
  endtask

  task automatic drive(int event_rate, bit sat_rank, int sat_dev);
    bit clear;
    clear = ($urandom % 200) == 0;
    log_clear <= clear;
    if (clear) begin
      model_first = '0;
      model_last  = '0;
    end
    model_irq = '0;
    for (int s = 0; s < NUM_SC; s++) begin
      qs_ecc_event_t ev;
      ev = '0;
      if (($urandom % 100) < event_rate) begin
        ev.valid = 1'b1;
        ev.kind  = (sat_dev >= 0) ? EV_CORRECTED : qs_ecc_event_e'($urandom % 4);
        ev.dst   = qs_rd_dst_e'($urandom % 3);
        ev.src   = SRC_W'($urandom % NUM_SRC);
        ev.addr  = qs_dram_addr_t'({$urandom, $urandom});
        if (ev.kind == EV_CORRECTED) begin
          if (sat_dev >= 0) begin
            ev.addr.rank = RANK_W'(sat_rank);
            ev.dev_syms[sat_dev] = DEV_SYM_CNT_W'(8);
          end else begin
            for (int n = 1 + $urandom % 8; n > 0; n--) begin
              int d;
              d = $urandom % NUM_DEV;
              if (ev.dev_syms[d] < 8) ev.dev_syms[d] = ev.dev_syms[d] + 1;
            end
          end
        end
      end
      events[s] <= ev;
      if (ev.valid) begin
        if (!model_first.valid) model_first = log_record(s[0], ev);
        model_last = log_record(s[0], ev);
        case (ev.kind)
          EV_CORRECTED: model_irq[IRQ_CORR] = 1'b1;
          EV_POISON: model_irq[IRQ_POISON] = 1'b1;
          default: model_irq[IRQ_UNCORR] = 1'b1;
        endcase
        if (ev.kind == EV_CORRECTED) begin
          corrected_events++;
          for (int d = 0; d < NUM_DEV; d++) begin
            model_cnt[s][ev.addr.rank][d] += int'(ev.dev_syms[d]);
            if (model_cnt[s][ev.addr.rank][d] > CNT_MAX) model_cnt[s][ev.addr.rank][d] = CNT_MAX;
          end
        end
      end
    end
    mark_wr <= 1'b0;
    if (($urandom % 20) == 0) begin
      qs_mark_t value;
      bit s;
      bit r;
      s = 1'($urandom);
      r = 1'($urandom);
      value.valid = 1'($urandom);
      value.dev = DEV_W'($urandom % 12);
      mark_wr <= 1'b1;
      mark_sc <= s;
      mark_rank <= RANK_W'(r);
      mark <= value;
      model_mark[s][r].dev   = value.dev;
      model_mark[s][r].valid = value.valid && (int'(value.dev) < NUM_DEV);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    corrected_events = 0;
    cfg = '0;
    events = '0;
    mark_wr = 1'b0;
    mark_sc = 1'b0;
    mark_rank = '0;
    mark = '0;
    log_clear = 1'b0;
    qa_rd_ready = '1;
    qa_wr_ready = '1;
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    // random events, clears and marks
    repeat (5000) step(60, 0, -1);

    // reset in mid-traffic, then an event in the first cycle after it
    @(negedge clk);
    rst_n <= 1'b0;
    events <= '0;
    mark_wr <= 1'b0;
    log_clear <= 1'b0;
    model_reset();
    @(negedge clk);
    check_outputs();
    rst_n <= 1'b1;
    drive(100, 0, -1);
    repeat (2000) step(60, 0, -1);

    // saturation of one counter
    repeat (9000) step(100, 1, 7);
    if (model_cnt[0][1][7] != CNT_MAX || model_cnt[1][1][7] != CNT_MAX)
      $fatal(1, "saturation not reached");
    repeat (2) step(0, 0, -1);

    $display("ras: %0d cycles checked, %0d corrected events", checks, corrected_events);
    $display("TEST PASSED");
    $finish;
  end

endmodule
