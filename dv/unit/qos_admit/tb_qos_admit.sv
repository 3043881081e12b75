module tb_qos_admit;
  import qs_pkg::*;

  localparam int unsigned NUM_QUEUES = 2;
  localparam int unsigned NUM_REQ = NUM_QUEUES * NUM_SRC;
  localparam int unsigned NUM_EPOCHS = 12;
  localparam int unsigned EPOCH_CYCLES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;
  qs_cfg_t cfg;
  logic [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_valid;
  logic [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_ready;
  qs_line_req_t [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_req;
  logic [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_valid;
  logic [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_ready;
  qs_line_req_t [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_req;
  logic [NUM_SC-1:0] ras_qa_rd_valid;
  logic [NUM_SC-1:0] ras_qa_rd_ready;
  qs_line_req_t [NUM_SC-1:0] ras_qa_rd_req;
  logic [NUM_SC-1:0] ras_qa_wr_valid;
  logic [NUM_SC-1:0] ras_qa_wr_ready;
  qs_line_req_t [NUM_SC-1:0] ras_qa_wr_req;
  logic [NUM_SC-1:0] qa_sc_insert_valid;
  qs_line_req_t [NUM_SC-1:0] qa_sc_insert;
  qs_retire_t [NUM_SC-1:0] sc_qa_retire;
  qs_service_t [NUM_SC-1:0] sc_qa_service;
  logic [NUM_SC-1:0] sc_qa_hold;
  logic qa_reg_idle;

  qs_qos_admit u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .hp_qa_rd_valid    (hp_qa_rd_valid),
      .hp_qa_rd_ready    (hp_qa_rd_ready),
      .hp_qa_rd_req      (hp_qa_rd_req),
      .hp_qa_wr_valid    (hp_qa_wr_valid),
      .hp_qa_wr_ready    (hp_qa_wr_ready),
      .hp_qa_wr_req      (hp_qa_wr_req),
      .ras_qa_rd_valid   (ras_qa_rd_valid),
      .ras_qa_rd_ready   (ras_qa_rd_ready),
      .ras_qa_rd_req     (ras_qa_rd_req),
      .ras_qa_wr_valid   (ras_qa_wr_valid),
      .ras_qa_wr_ready   (ras_qa_wr_ready),
      .ras_qa_wr_req     (ras_qa_wr_req),
      .qa_sc_insert_valid(qa_sc_insert_valid),
      .qa_sc_insert      (qa_sc_insert),
      .sc_qa_retire      (sc_qa_retire),
      .sc_qa_service     (sc_qa_service),
      .sc_qa_hold        (sc_qa_hold),
      .qa_reg_idle       (qa_reg_idle)
  );

  int unsigned seed;
  longint unsigned cycle;
  bit in_reset;
  bit traffic_on;
  bit drain;
  int unsigned request_percent[NUM_REQ];
  int unsigned retire_percent;
  int unsigned hold_percent;

  // model
  int unsigned depth[NUM_QUEUES];
  int unsigned reserve[NUM_QUEUES][NUM_SRC];
  int unsigned occ[NUM_SC][NUM_QUEUES][NUM_SRC];
  int unsigned fresh[NUM_SC][NUM_QUEUES][NUM_SRC];
  int unsigned waited[NUM_SC][NUM_REQ];
  bit exp_insert_valid[NUM_SC];
  qs_line_req_t exp_insert[NUM_SC];
  bit exp_idle;
  int unsigned inserts;
  int unsigned shared_inserts;
  int unsigned reserve_inserts;
  int unsigned full_cycles;
  int unsigned max_wait;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned total(int unsigned sc, int unsigned q);
    int unsigned sum;
    sum = 0;
    for (int s = 0; s < NUM_SRC; s++) sum += occ[sc][q][s];
    return sum;
  endfunction

  function automatic int unsigned shared_used(int unsigned sc, int unsigned q);
    int unsigned sum;
    sum = 0;
    for (int s = 0; s < NUM_SRC; s++) if (occ[sc][q][s] > reserve[q][s]) sum += occ[sc][q][s] - reserve[q][s];
    return sum;
  endfunction

  function automatic int unsigned shared_size(int unsigned q);
    int unsigned sum;
    sum = 0;
    for (int s = 0; s < NUM_SRC; s++) sum += reserve[q][s];
    return (sum >= depth[q]) ? 0 : depth[q] - sum;
  endfunction

  function automatic bit input_valid(int unsigned sc, int unsigned q, int unsigned s);
    if (s == SRC_RAS) return (q == 0) ? ras_qa_rd_valid[sc] : ras_qa_wr_valid[sc];
    return (q == 0) ? hp_qa_rd_valid[s][sc] : hp_qa_wr_valid[s][sc];
  endfunction

  function automatic bit input_ready(int unsigned sc, int unsigned q, int unsigned s);
    if (s == SRC_RAS) return (q == 0) ? ras_qa_rd_ready[sc] : ras_qa_wr_ready[sc];
    return (q == 0) ? hp_qa_rd_ready[s][sc] : hp_qa_wr_ready[s][sc];
  endfunction

  function automatic qs_line_req_t input_req(int unsigned sc, int unsigned q, int unsigned s);
    if (s == SRC_RAS) return (q == 0) ? ras_qa_rd_req[sc] : ras_qa_wr_req[sc];
    return (q == 0) ? hp_qa_rd_req[s][sc] : hp_qa_wr_req[s][sc];
  endfunction

  // the rule under test, from the model's own occupancy
  function automatic bit eligible(int unsigned sc, int unsigned q, int unsigned s);
    if (sc_qa_hold[sc]) return 1'b0;
    if (s != SRC_RAS && cfg.hold) return 1'b0;
    if (total(sc, q) >= depth[q]) return 1'b0;
    return (occ[sc][q][s] < reserve[q][s]) || (shared_used(sc, q) < shared_size(q));
  endfunction

  function automatic qs_line_req_t random_req();
    qs_line_req_t req;
    req = qs_line_req_t'({$urandom(), $urandom()});
    return req;
  endfunction

  task automatic pick_config();
    int unsigned budget;
    cfg = '0;
    depth[0] = RQ_DEPTH;
    depth[1] = WQ_DEPTH;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      budget = depth[q] - $urandom_range(1, 8);
      for (int s = 0; s < NUM_SRC; s++) begin
        reserve[q][s] = $urandom_range(0, 31);
        if ($urandom_range(0, 3) == 0) reserve[q][s] = 0;
        if (reserve[q][s] > budget) reserve[q][s] = budget;
        budget -= reserve[q][s];
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.qos.port[p].rsv_rd = 5'(reserve[0][p]);
      cfg.qos.port[p].rsv_wr = 5'(reserve[1][p]);
      cfg.qos.port[p].cls = qs_class_e'($urandom_range(1, 3));
      cfg.qos.port[p].weight = 4'($urandom());
    end
    cfg.qos.ras_rsv_rd = 5'(reserve[0][SRC_RAS]);
    cfg.qos.ras_rsv_wr = 5'(reserve[1][SRC_RAS]);
    for (int r = 0; r < NUM_REQ; r++) request_percent[r] = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(5, 60);
    retire_percent = $urandom_range(5, 60);
    hold_percent = $urandom_range(0, 1) * 3;
  endtask

  task automatic clear_model();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      exp_insert_valid[sc] = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) for (int s = 0; s < NUM_SRC; s++) fresh[sc][q][s] = 0;
      for (int q = 0; q < NUM_QUEUES; q++) for (int s = 0; s < NUM_SRC; s++) occ[sc][q][s] = 0;
      for (int r = 0; r < NUM_REQ; r++) waited[sc][r] = 0;
    end
    exp_idle = 1'b0;
  endtask

  task automatic check_cycle();
    int unsigned grants;
    bit any_eligible;
    bit any_valid;
    bit el[NUM_QUEUES][NUM_SRC];
    int unsigned gq;
    int unsigned gs;
    qs_line_req_t req;
    bit all_zero;

    if (qa_reg_idle !== exp_idle) $fatal(1, "cycle %0d: qa_reg_idle %0d, expected %0d", cycle, qa_reg_idle, exp_idle);
    any_valid = 1'b0;
    all_zero = 1'b1;

    for (int sc = 0; sc < NUM_SC; sc++) begin
      // insert registered from the previous grant
      if (qa_sc_insert_valid[sc] !== exp_insert_valid[sc]) $fatal(1, "cycle %0d sc %0d: insert valid wrong", cycle, sc);
      if (exp_insert_valid[sc] && qa_sc_insert[sc] !== exp_insert[sc]) begin
        $fatal(1, "cycle %0d sc %0d: insert %h, expected %h", cycle, sc, qa_sc_insert[sc], exp_insert[sc]);
      end

      // grant against the model
      grants = 0;
      any_eligible = 1'b0;
      gq = 0;
      gs = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          el[q][s] = input_valid(sc, q, s) && eligible(sc, q, s);
          if (input_valid(sc, q, s)) any_valid = 1'b1;
          if (el[q][s]) any_eligible = 1'b1;
          if (input_ready(sc, q, s)) begin
            if (!input_valid(sc, q, s)) $fatal(1, "cycle %0d sc %0d: ready without valid (q %0d src %0d)", cycle, sc, q, s);
            if (!el[q][s]) $fatal(1, "cycle %0d sc %0d: q %0d src %0d admitted while not eligible", cycle, sc, q, s);
            grants++;
            gq = q;
            gs = s;
          end
          if (input_valid(sc, q, s) && occ[sc][q][s] < reserve[q][s] && !el[q][s] && !sc_qa_hold[sc]
              && !(cfg.hold && s != SRC_RAS)) begin
            $fatal(1, "cycle %0d sc %0d: q %0d src %0d refused within its reserve", cycle, sc, q, s);
          end
        end
      end
      if (grants > 1) $fatal(1, "cycle %0d sc %0d: %0d grants", cycle, sc, grants);
      if (any_eligible && grants == 0) $fatal(1, "cycle %0d sc %0d: eligible requests but no grant", cycle, sc);

      // round-robin bound
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (!el[q][s] || input_ready(sc, q, s)) begin
            waited[sc][q*NUM_SRC+s] = 0;
          end else begin
            waited[sc][q*NUM_SRC+s]++;
            if (waited[sc][q*NUM_SRC+s] > max_wait) max_wait = waited[sc][q*NUM_SRC+s];
            if (waited[sc][q*NUM_SRC+s] >= NUM_REQ) $fatal(1, "cycle %0d sc %0d: q %0d src %0d passed over %0d times", cycle, sc, q, s, waited[sc][q*NUM_SRC+s]);
          end
        end
      end

      // occupancy model
      exp_insert_valid[sc] = (grants == 1);
      for (int q = 0; q < NUM_QUEUES; q++) for (int s = 0; s < NUM_SRC; s++) fresh[sc][q][s] = 0;
      if (grants == 1) begin
        req = input_req(sc, gq, gs);
        req.is_write = (gq == 1);
        req.src = SRC_W'(gs);
        req.urgent = 1'b0;
        req.cls = (gs == SRC_RAS) ? CLS_SCRUB : cfg.qos.port[gs].cls;
        exp_insert[sc] = req;
        if (occ[sc][gq][gs] < reserve[gq][gs]) reserve_inserts++;
        else shared_inserts++;
        occ[sc][gq][gs]++;
        fresh[sc][gq][gs] = 1;
        inserts++;
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (occ[sc][0][s] < sc_qa_retire[sc].rd_count[s] || occ[sc][1][s] < sc_qa_retire[sc].wr_count[s]) begin
          $fatal(1, "testbench retired more than it held");
        end
        occ[sc][0][s] -= sc_qa_retire[sc].rd_count[s];
        occ[sc][1][s] -= sc_qa_retire[sc].wr_count[s];
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (total(sc, q) > depth[q]) $fatal(1, "cycle %0d sc %0d: queue %0d overfilled to %0d", cycle, sc, q, total(sc, q));
        if (total(sc, q) == depth[q]) full_cycles++;
        if (total(sc, q) != 0) all_zero = 1'b0;
      end
    end
    exp_idle = !any_valid && all_zero;
  endtask

  task automatic drive_inputs();
    qs_retire_t [NUM_SC-1:0] retire;
    int unsigned count;
    int unsigned rate;
    // alternate slow and fast retirement so that queues fill and drain
    rate = ((cycle / 400) % 2 == 0 && !drain) ? 1 : retire_percent;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          // a request stays until it is taken
          if (input_valid(sc, q, s) && !input_ready(sc, q, s)) continue;
          if (traffic_on && $urandom_range(0, 99) < request_percent[q*NUM_SRC+s]) begin
            if (s == SRC_RAS && q == 0) begin
              ras_qa_rd_valid[sc] <= 1'b1;
              ras_qa_rd_req[sc] <= random_req();
            end else if (s == SRC_RAS) begin
              ras_qa_wr_valid[sc] <= 1'b1;
              ras_qa_wr_req[sc] <= random_req();
            end else if (q == 0) begin
              hp_qa_rd_valid[s][sc] <= 1'b1;
              hp_qa_rd_req[s][sc] <= random_req();
            end else begin
              hp_qa_wr_valid[s][sc] <= 1'b1;
              hp_qa_wr_req[s][sc] <= random_req();
            end
          end else begin
            if (s == SRC_RAS && q == 0) ras_qa_rd_valid[sc] <= 1'b0;
            else if (s == SRC_RAS) ras_qa_wr_valid[sc] <= 1'b0;
            else if (q == 0) hp_qa_rd_valid[s][sc] <= 1'b0;
            else hp_qa_wr_valid[s][sc] <= 1'b0;
          end
        end
      end

      // an entry admitted this cycle reaches the queue next cycle and can
      // retire only after that
      retire[sc] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        count = occ[sc][0][s] - fresh[sc][0][s];
        if (count > 3) count = 3;
        if ($urandom_range(0, 99) < rate) retire[sc].rd_count[s] = 2'($urandom_range(0, count));
        count = occ[sc][1][s] - fresh[sc][1][s];
        if (count > 3) count = 3;
        if ($urandom_range(0, 99) < rate) retire[sc].wr_count[s] = 2'($urandom_range(0, count));
      end

      if ($urandom_range(0, 999) < hold_percent * 10) sc_qa_hold[sc] <= !sc_qa_hold[sc];
    end
    sc_qa_retire <= retire;
    sc_qa_service <= qs_service_t'({$urandom(), $urandom()});
    if ($urandom_range(0, 999) < hold_percent * 5) cfg.hold <= !cfg.hold;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (!in_reset && rst_n) begin
      check_cycle();
      drive_inputs();
    end
  end

  task automatic idle_inputs();
    hp_qa_rd_valid <= '0;
    hp_qa_wr_valid <= '0;
    hp_qa_rd_req <= '0;
    hp_qa_wr_req <= '0;
    ras_qa_rd_valid <= '0;
    ras_qa_wr_valid <= '0;
    ras_qa_rd_req <= '0;
    ras_qa_wr_req <= '0;
    sc_qa_retire <= '0;
    sc_qa_service <= '0;
    sc_qa_hold <= '0;
  endtask

  task automatic do_reset();
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    clear_model();
    pick_config();
    repeat ($urandom_range(1, 4)) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    in_reset = 1'b1;
    traffic_on = 1'b1;
    drain = 1'b0;
    inserts = 0;
    shared_inserts = 0;
    reserve_inserts = 0;
    full_cycles = 0;
    max_wait = 0;
    rst_n = 1'b0;
    cfg = '0;
    idle_inputs();
    clear_model();

    for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
      do_reset();
      repeat (EPOCH_CYCLES) @(negedge clk);
    end

    // drain to idle
    traffic_on = 1'b0;
    retire_percent = 100;
    drain = 1'b1;
    hold_percent = 0;
    sc_qa_hold <= '0;
    cfg.hold <= 1'b0;
    repeat (200) @(negedge clk);
    if (!qa_reg_idle) $fatal(1, "qa_reg_idle low after draining");

    $display("inserts %0d (%0d within reserve, %0d shared), full-queue cycles %0d, longest wait %0d",
             inserts, reserve_inserts, shared_inserts, full_cycles, max_wait);
    if (full_cycles == 0 || inserts < 20000) $fatal(1, "stimulus too weak");
    $display("TEST PASSED");
    $finish;
  end

endmodule
