module tb_ras;
  import qs_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int CNT_MAX = (1 << DEV_CNT_W) - 1;
  localparam int MARK_MAX = 65535;
  localparam int SCRUB_ROWS_BITS = 2;
  localparam int LINE_RECORD = 4;
  localparam int ROW_RECORD = 7;
  localparam int WB_ENTRIES = 4;

  typedef bit [29:0] line_key_t;
  typedef bit [22:0] row_key_t;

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
  logic [15:0] scrub_sweeps;
  logic scrub_behind;
  logic [NUM_SC-1:0] qa_rd_valid;
  logic [NUM_SC-1:0] qa_rd_ready;
  qs_line_req_t [NUM_SC-1:0] qa_rd_req;
  logic [NUM_SC-1:0] qa_wr_valid;
  logic [NUM_SC-1:0] qa_wr_ready;
  qs_line_req_t [NUM_SC-1:0] qa_wr_req;

  // rows swept are capped so that a sweep ends within a unit test
  qs_ras #(
      .SCRUB_ROW_W(SCRUB_ROWS_BITS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .sc_ras_event        (events),
      .ras_sc_mark         (marks),
      .reg_ras_mark_wr     (mark_wr),
      .reg_ras_mark_sc     (mark_sc),
      .reg_ras_mark_rank   (mark_rank),
      .reg_ras_mark        (mark),
      .ras_reg_first       (first),
      .ras_reg_last        (last),
      .reg_ras_log_clear   (log_clear),
      .ras_reg_dev_cnt     (dev_cnt),
      .ras_reg_wb_dropped  (wb_dropped),
      .ras_reg_irq         (irq),
      .ras_reg_scrub_sweeps(scrub_sweeps),
      .ras_reg_scrub_behind(scrub_behind),
      .ras_qa_rd_valid     (qa_rd_valid),
      .ras_qa_rd_ready     (qa_rd_ready),
      .ras_qa_rd_req       (qa_rd_req),
      .ras_qa_wr_valid     (qa_wr_valid),
      .ras_qa_wr_ready     (qa_wr_ready),
      .ras_qa_wr_req       (qa_wr_req)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // reference model, written from the RAS section of the specification

  // logging and symbol counters
  int model_cnt[NUM_SC][NUM_RANKS][NUM_DEV];
  qs_err_log_t model_first;
  qs_err_log_t model_last;
  logic [NUM_IRQ-1:0] model_irq;

  // marks and the marking records
  qs_mark_t model_mark[NUM_SC][NUM_RANKS];
  int m_count[NUM_SC][NUM_RANKS][NUM_DEV];
  int m_rows[NUM_SC][NUM_RANKS][NUM_DEV];
  line_key_t m_lines[NUM_SC][NUM_RANKS][NUM_DEV][$];
  row_key_t m_row_set[NUM_SC][NUM_RANKS][NUM_DEV][$];
  bit m_over_prev[NUM_SC][NUM_RANKS][NUM_DEV];
  int m_decay_timer;

  // the previous cycle's events, as seen by marking and write-back
  qs_ecc_event_t m_prev_event[NUM_SC];

  // write-back buffers and the dropped count
  qs_dram_addr_t m_wb[NUM_SC][$];
  int m_dropped;

  // patrol scrub
  int s_timer;
  bit s_pending;
  bit s_behind;
  bit s_valid[NUM_SC];
  bit s_urgent[NUM_SC];
  qs_dram_addr_t s_addr;
  longint s_index;
  bit s_last;
  int s_sweeps;

  // scenario bookkeeping
  int checks;
  int corrected_events;
  int wb_accepted;
  int scrub_accepted;
  int urgent_seen;
  int behind_cycles;
  int cause_mark_seen;
  int cause_log_seen;
  int cause_drop_seen;
  bit scrub_seen[longint];

  function automatic line_key_t line_key(qs_dram_addr_t a);
    return {a.bg, a.ba, a.row, a.col};
  endfunction

  function automatic row_key_t row_key(qs_dram_addr_t a);
    return {a.bg, a.ba, a.row};
  endfunction

  task automatic model_reset();
    foreach (model_cnt[s, r, d]) begin
      model_cnt[s][r][d] = 0;
      m_count[s][r][d] = 0;
      m_rows[s][r][d] = 0;
      m_lines[s][r][d].delete();
      m_row_set[s][r][d].delete();
      m_over_prev[s][r][d] = 1'b0;
    end
    foreach (model_mark[s, r]) model_mark[s][r] = '0;
    model_first = '0;
    model_last = '0;
    model_irq = '0;
    m_decay_timer = 0;
    for (int s = 0; s < NUM_SC; s++) begin
      m_prev_event[s] = '0;
      m_wb[s].delete();
      s_valid[s]  = 1'b0;
      s_urgent[s] = 1'b0;
    end
    m_dropped = 0;
    s_timer = 0;
    s_pending = 1'b0;
    s_behind = 1'b0;
    s_addr = '0;
    s_index = 0;
    s_last = 1'b0;
    s_sweeps = 0;
  endtask

  // the log names the lowest-numbered device with a corrected symbol
  function automatic qs_err_log_t log_record(bit sc, qs_ecc_event_t ev);
    qs_err_log_t rec;
    rec.valid = 1'b1;
    rec.kind = ev.kind;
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

  // sweep geometry
  function automatic int scrub_banks();
    return (cfg.density == DENS_8GB) ? 2 : 4;
  endfunction

  function automatic int scrub_rows();
    int bits;
    bits = int'(qs_row_bits(cfg.density));
    if (bits > SCRUB_ROWS_BITS) bits = SCRUB_ROWS_BITS;
    return 1 << bits;
  endfunction

  function automatic longint scrub_lines();
    return longint'(128) * 8 * scrub_banks() * scrub_rows() * (cfg.rank2 ? 2 : 1);
  endfunction

  // line n of a sweep: column fastest, then bank group, bank, row and rank
  function automatic qs_dram_addr_t scrub_line(longint n);
    qs_dram_addr_t a;
    a = '0;
    a.col = COL_W'(n % 128);
    n = n / 128;
    a.bg = BG_W'(n % 8);
    n = n / 8;
    a.ba = BA_W'(n % scrub_banks());
    n = n / scrub_banks();
    a.row = ROW_W'(n % scrub_rows());
    n = n / scrub_rows();
    a.rank = RANK_W'(n);
    return a;
  endfunction

  // a scrub read taken by admission, which must lie inside the configuration
  task automatic scrub_record(qs_dram_addr_t a);
    if ((!cfg.rank2 && a.rank != 0) || int'(a.ba) >= scrub_banks() || int'(a.row) >= scrub_rows())
      fail($sformatf("scrub read outside the configuration: %p", a));
    scrub_seen[longint'(a)] = 1'b1;
  endtask

  function automatic int rows_needed();
    int r;
    r = int'(cfg.ras.mark_rows);
    if (r < 2) r = 2;
    if (r > ROW_RECORD + 1) r = ROW_RECORD + 1;
    return r;
  endfunction

  task automatic fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endtask

  // compare every output with the model
  task automatic check_outputs();
    foreach (model_cnt[s, r, d]) begin
      if (int'(dev_cnt[s][r][d]) != model_cnt[s][r][d])
        fail($sformatf(
             "counter sc %0d rank %0d device %0d is %0d, expected %0d",
             s,
             r,
             d,
             dev_cnt[s][r][d],
             model_cnt[s][r][d]
             ));
    end
    if (first != model_first)
      fail($sformatf("first error log %p, expected %p", first, model_first));
    if (last != model_last) fail($sformatf("last error log %p, expected %p", last, model_last));
    foreach (model_mark[s, r]) begin
      if (marks[s][r] != model_mark[s][r])
        fail($sformatf(
             "mark sc %0d rank %0d is %p, expected %p", s, r, marks[s][r], model_mark[s][r]));
    end
    if (irq != model_irq) fail($sformatf("interrupt causes %b, expected %b", irq, model_irq));
    if (int'(wb_dropped) != m_dropped)
      fail($sformatf("dropped write-backs %0d, expected %0d", wb_dropped, m_dropped));
    for (int s = 0; s < NUM_SC; s++) begin
      if (qa_wr_valid[s] != (m_wb[s].size() != 0))
        fail(
            $sformatf(
            "write-back valid sc %0d is %b, expected %0d entries", s, qa_wr_valid[s], m_wb[s].size()
            ));
      if (qa_wr_valid[s]) begin
        qs_line_req_t exp;
        exp = '0;
        exp.is_write = 1'b1;
        exp.cls = CLS_SCRUB;
        exp.src = SRC_RAS;
        exp.addr = m_wb[s][0];
        if (qa_wr_req[s] != exp)
          fail($sformatf("write-back sc %0d is %p, expected %p", s, qa_wr_req[s], exp));
      end
      if (qa_rd_valid[s] != s_valid[s])
        fail($sformatf("scrub valid sc %0d is %b, expected %b", s, qa_rd_valid[s], s_valid[s]));
      if (qa_rd_valid[s]) begin
        qs_line_req_t exp;
        exp = '0;
        exp.urgent = s_urgent[s];
        exp.cls = CLS_SCRUB;
        exp.src = SRC_RAS;
        exp.addr = s_addr;
        if (qa_rd_req[s] != exp)
          fail($sformatf("scrub read sc %0d is %p, expected %p", s, qa_rd_req[s], exp));
      end
    end
    if (scrub_behind != s_behind)
      fail($sformatf("scrub behind %b, expected %b", scrub_behind, s_behind));
    if (int'(scrub_sweeps) != (s_sweeps & 16'hFFFF))
      fail($sformatf("sweeps %0d, expected %0d", scrub_sweeps, s_sweeps));
    if (irq[IRQ_MARK]) cause_mark_seen++;
    if (irq[IRQ_MARK_LOG]) cause_log_seen++;
    if (irq[IRQ_WB_DROP]) cause_drop_seen++;
    if (scrub_behind) behind_cycles++;
    checks++;
  endtask

  // advance the model by one cycle, with the inputs held during it
  task automatic model_advance();
    logic [NUM_IRQ-1:0] irq_next;
    qs_mark_t mark_next[NUM_SC][NUM_RANKS];
    bit over_now[NUM_SC][NUM_RANKS][NUM_DEV];
    bit tick;
    irq_next = '0;

    // log and symbol counters, from this cycle's events
    if (log_clear) begin
      model_first = '0;
      model_last  = '0;
    end
    for (int s = 0; s < NUM_SC; s++) begin
      qs_ecc_event_t ev;
      ev = events[s];
      if (!ev.valid) continue;
      if (!model_first.valid) model_first = log_record(s[0], ev);
      model_last = log_record(s[0], ev);
      case (ev.kind)
        EV_CORRECTED: irq_next[IRQ_CORR] = 1'b1;
        EV_POISON: irq_next[IRQ_POISON] = 1'b1;
        default: irq_next[IRQ_UNCORR] = 1'b1;
      endcase
      if (ev.kind == EV_CORRECTED) begin
        corrected_events++;
        for (int d = 0; d < NUM_DEV; d++) begin
          model_cnt[s][ev.addr.rank][d] += int'(ev.dev_syms[d]);
          if (model_cnt[s][ev.addr.rank][d] > CNT_MAX) model_cnt[s][ev.addr.rank][d] = CNT_MAX;
        end
      end
    end

    // write-back buffers: the entry taken in this cycle still absorbs a request
    for (int s = 0; s < NUM_SC; s++) begin
      qs_ecc_event_t ev;
      bit request;
      bit merged;
      bit popped;
      ev = m_prev_event[s];
      request = cfg.ras.writeback_en && ev.valid && ev.kind == EV_CORRECTED
          && (ev.dst == DST_ROB || ev.dst == DST_SCRUB)
          && (!model_mark[s][ev.addr.rank].valid || ev.beyond_mark);
      merged = 1'b0;
      foreach (m_wb[s][i]) if (m_wb[s][i] == ev.addr) merged = 1'b1;
      popped = seen_wr_valid[s] && qa_wr_ready[s];
      if (request && !merged && m_wb[s].size() == WB_ENTRIES) begin
        irq_next[IRQ_WB_DROP] = 1'b1;
        if (m_dropped < CNT_MAX) m_dropped++;
      end
      if (popped) begin
        void'(m_wb[s].pop_front());
        wb_accepted++;
      end
      if (request && !merged && m_wb[s].size() + int'(popped) < WB_ENTRIES)
        m_wb[s].push_back(ev.addr);
    end

    // crossings, from the records as they stand at the start of the cycle
    foreach (m_count[s, r, d]) begin
      over_now[s][r][d] = cfg.ras.auto_mark && (m_count[s][r][d] >= int'(cfg.ras.mark_threshold))
          && (m_rows[s][r][d] >= rows_needed());
    end
    foreach (model_mark[s, r]) begin
      bit sw_write;
      bit taken;
      bit auto_set;
      mark_next[s][r] = model_mark[s][r];
      sw_write = mark_wr && (mark_sc == s[0]) && (mark_rank == RANK_W'(r));
      taken = model_mark[s][r].valid || sw_write;
      auto_set = 1'b0;
      for (int d = 0; d < NUM_DEV; d++) begin
        if (!(over_now[s][r][d] && !m_over_prev[s][r][d])) continue;
        if (!taken) begin
          mark_next[s][r].valid = 1'b1;
          mark_next[s][r].dev = DEV_W'(d);
          irq_next[IRQ_MARK] = 1'b1;
          taken = 1'b1;
          auto_set = 1'b1;
        end else if (sw_write || auto_set || int'(model_mark[s][r].dev) != d) begin
          irq_next[IRQ_MARK_LOG] = 1'b1;
        end
      end
      if (sw_write) begin
        mark_next[s][r].valid = mark.valid && (int'(mark.dev) < NUM_DEV);
        mark_next[s][r].dev   = mark.dev;
      end
    end
    foreach (m_over_prev[s, r, d]) m_over_prev[s][r][d] = over_now[s][r][d];

    // decay, then the previous cycle's corrected errors
    tick = (cfg.ras.decay_interval != 0) && (m_decay_timer >= int'(cfg.ras.decay_interval) - 1);
    if (cfg.ras.decay_interval == 0 || tick) m_decay_timer = 0;
    else m_decay_timer++;
    foreach (m_count[s, r, d]) begin
      qs_ecc_event_t ev;
      ev = m_prev_event[s];
      if (!cfg.ras.auto_mark) begin
        m_count[s][r][d] = 0;
        m_rows[s][r][d]  = 0;
        m_lines[s][r][d].delete();
        m_row_set[s][r][d].delete();
        continue;
      end
      if (tick) begin
        if (m_count[s][r][d] > 0) m_count[s][r][d]--;
        if (m_count[s][r][d] == 0) begin
          m_rows[s][r][d] = 0;
          m_lines[s][r][d].delete();
          m_row_set[s][r][d].delete();
        end
      end
      if (ev.valid && ev.kind == EV_CORRECTED && int'(ev.addr.rank) == r && ev.dev_syms[d] != 0) begin
        bit repeated;
        bit row_known;
        repeated = 1'b0;
        foreach (m_lines[s][r][d][i]) if (m_lines[s][r][d][i] == line_key(ev.addr)) repeated = 1'b1;
        if (!repeated) begin
          if (m_count[s][r][d] < MARK_MAX) m_count[s][r][d]++;
          m_lines[s][r][d].push_back(line_key(ev.addr));
          if (m_lines[s][r][d].size() > LINE_RECORD) void'(m_lines[s][r][d].pop_front());
          row_known = 1'b0;
          foreach (m_row_set[s][r][d][i])
          if (m_row_set[s][r][d][i] == row_key(ev.addr)) row_known = 1'b1;
          if (!row_known && m_rows[s][r][d] < ROW_RECORD + 1) begin
            m_rows[s][r][d]++;
            if (m_row_set[s][r][d].size() < ROW_RECORD)
              m_row_set[s][r][d].push_back(row_key(ev.addr));
          end
        end
      end
    end
    foreach (model_mark[s, r]) model_mark[s][r] = mark_next[s][r];

    // patrol scrub
    begin
      bit enable;
      bit due;
      bit all_free;
      bit line_done;
      bit issue;
      bit behind_next;
      int period_last;
      enable = cfg.ras.scrub_en;
      period_last = (cfg.ras.scrub_interval == 0) ? 0 : int'(cfg.ras.scrub_interval) - 1;
      due = enable && (s_timer >= period_last);
      all_free = 1'b1;
      line_done = 1'b0;
      for (int s = 0; s < NUM_SC; s++) begin
        if (s_valid[s] && !qa_rd_ready[s]) all_free = 1'b0;
        if (s_valid[s]) line_done = 1'b1;
        if (seen_rd_valid[s] && qa_rd_ready[s]) begin
          scrub_accepted++;
          if (seen_rd_req[s].urgent) urgent_seen++;
          if (s == 0) scrub_record(seen_rd_req[s].addr);
        end
      end
      line_done = line_done && all_free;
      issue = enable && all_free && (due || s_pending);
      behind_next = s_behind;
      if (!enable) behind_next = 1'b0;
      else if (due && !all_free) behind_next = 1'b1;
      else if (due && !s_pending) behind_next = 1'b0;
      if (line_done && s_last) s_sweeps++;
      for (int s = 0; s < NUM_SC; s++) begin
        if (issue) begin
          s_valid[s]  = 1'b1;
          s_urgent[s] = behind_next;
        end else if (s_valid[s] && qa_rd_ready[s]) begin
          s_valid[s]  = 1'b0;
          s_urgent[s] = 1'b0;
        end else if (s_valid[s] && behind_next) begin
          s_urgent[s] = 1'b1;
        end
      end
      if (!enable) begin
        s_index = 0;
      end else if (issue) begin
        s_addr  = scrub_line(s_index);
        s_last  = (s_index == scrub_lines() - 1);
        s_index = s_last ? 0 : s_index + 1;
      end
      s_pending = enable && !issue && (due || s_pending);
      s_behind  = behind_next;
      s_timer   = (!enable || due) ? 0 : s_timer + 1;
    end

    for (int s = 0; s < NUM_SC; s++) m_prev_event[s] = events[s];
    model_irq = irq_next;
  endtask

  // write-backs taken by admission, per subchannel and line, counted from the ports
  bit acct_on;
  int acct_taken[NUM_SC][qs_dram_addr_t];

  always @(posedge clk) begin
    if (rst_n && acct_on) begin
      for (int s = 0; s < NUM_SC; s++) begin
        if (qa_wr_valid[s] && qa_wr_ready[s]) begin
          if (acct_taken[s].exists(qa_wr_req[s].addr)) acct_taken[s][qa_wr_req[s].addr]++;
          else acct_taken[s][qa_wr_req[s].addr] = 1;
        end
      end
    end
  end

  // stimulus

  // inputs for the next cycle, set by the scenarios
  qs_ecc_event_t next_event[NUM_SC];
  bit next_mark_wr;
  bit next_mark_sc;
  bit next_mark_rank;
  qs_mark_t next_mark;
  bit next_log_clear;
  int rd_ready_pct;
  int wr_ready_pct;

  task automatic clear_next();
    for (int s = 0; s < NUM_SC; s++) next_event[s] = '0;
    next_mark_wr   = 1'b0;
    next_log_clear = 1'b0;
  endtask

  // one cycle, at its falling edge: advance the model by the cycle that just
  // ended, check, and drive the next cycle's inputs. Settings changed between
  // steps therefore apply to the next cycle on both sides.
  logic [NUM_SC-1:0] seen_rd_valid;
  logic [NUM_SC-1:0] seen_wr_valid;
  qs_line_req_t [NUM_SC-1:0] seen_rd_req;
  bit model_pending;

  task automatic step_body();
    if (model_pending) model_advance();
    check_outputs();
    seen_rd_valid = qa_rd_valid;
    seen_wr_valid = qa_wr_valid;
    seen_rd_req   = qa_rd_req;
    for (int s = 0; s < NUM_SC; s++) events[s] = next_event[s];
    mark_wr = next_mark_wr;
    mark_sc = next_mark_sc;
    mark_rank = RANK_W'(next_mark_rank);
    mark = next_mark;
    log_clear = next_log_clear;
    for (int s = 0; s < NUM_SC; s++) begin
      qa_rd_ready[s] = (($urandom % 100) < rd_ready_pct);
      qa_wr_ready[s] = (($urandom % 100) < wr_ready_pct);
    end
    clear_next();
    model_pending = 1'b1;
  endtask

  task automatic step();
    @(negedge clk);
    step_body();
  endtask

  task automatic idle(int n);
    repeat (n) step();
  endtask

  function automatic qs_dram_addr_t rand_addr(int pool);
    qs_dram_addr_t a;
    a = qs_dram_addr_t'({$urandom, $urandom});
    if (pool > 0) begin
      a.bg  = BG_W'($urandom % 2);
      a.ba  = BA_W'($urandom % 2);
      a.row = ROW_W'($urandom % pool);
      a.col = COL_W'($urandom % 2);
    end
    return a;
  endfunction

  function automatic qs_ecc_event_t corrected_event(qs_dram_addr_t a, int dev, qs_rd_dst_e dst);
    qs_ecc_event_t ev;
    ev = '0;
    ev.valid = 1'b1;
    ev.kind = EV_CORRECTED;
    ev.dst = dst;
    ev.src = (dst == DST_SCRUB) ? SRC_RAS : SRC_W'($urandom % NUM_PORTS);
    ev.addr = a;
    ev.dev_syms[dev] = DEV_SYM_CNT_W'(1 + $urandom % 8);
    return ev;
  endfunction

  function automatic qs_ecc_event_t random_event(int pool);
    qs_ecc_event_t ev;
    ev = '0;
    ev.valid = 1'b1;
    ev.kind = qs_ecc_event_e'($urandom % 4);
    if (($urandom % 2) == 0) ev.kind = EV_CORRECTED;
    ev.dst = qs_rd_dst_e'($urandom % 3);
    ev.src = SRC_W'($urandom % NUM_SRC);
    ev.addr = rand_addr(pool);
    ev.beyond_mark = 1'($urandom);
    if (ev.kind == EV_CORRECTED) begin
      for (int n = 1 + $urandom % 3; n > 0; n--) begin
        int d;
        d = $urandom % NUM_DEV;
        if (ev.dev_syms[d] < 8) ev.dev_syms[d] = ev.dev_syms[d] + 1;
      end
    end
    return ev;
  endfunction

  task automatic random_cycles(int n, int event_pct, int pool, bit with_marks);
    repeat (n) begin
      for (int s = 0; s < NUM_SC; s++) begin
        if (($urandom % 100) < event_pct) next_event[s] = random_event(pool);
      end
      next_log_clear = (($urandom % 200) == 0);
      if (with_marks && ($urandom % 60) == 0) begin
        next_mark_wr = 1'b1;
        next_mark_sc = 1'($urandom);
        next_mark_rank = 1'($urandom);
        next_mark.valid = 1'($urandom);
        next_mark.dev = DEV_W'($urandom % 12);
      end
      step();
    end
  endtask

  task automatic write_mark(bit s, bit r, bit valid, int dev);
    next_mark_wr = 1'b1;
    next_mark_sc = s;
    next_mark_rank = r;
    next_mark.valid = valid;
    next_mark.dev = DEV_W'(dev);
    step();
  endtask

  function automatic qs_dram_addr_t coord(bit rank, int bg, int ba, int row, int col);
    qs_dram_addr_t a;
    a.rank = rank;
    a.bg   = BG_W'(bg);
    a.ba   = BA_W'(ba);
    a.row  = ROW_W'(row);
    a.col  = COL_W'(col);
    return a;
  endfunction

  task automatic report_event(bit s, qs_ecc_event_t ev);
    next_event[s] = ev;
    step();
  endtask

  task automatic expect_mark(string what, bit s, bit r, bit valid, int dev);
    if (model_mark[s][r].valid != valid || (valid && int'(model_mark[s][r].dev) != dev))
      fail($sformatf("%s: model mark sc %0d rank %0d is %p", what, s, r, model_mark[s][r]));
  endtask

  // reset for two cycles, with the first inputs after it in the cycle it ends
  task automatic do_reset(bit event_first);
    @(negedge clk);
    rst_n = 1'b0;
    events = '0;
    mark_wr = 1'b0;
    log_clear = 1'b0;
    clear_next();
    model_reset();
    model_pending = 1'b0;
    @(negedge clk);
    check_outputs();
    @(negedge clk);
    rst_n = 1'b1;
    if (event_first) begin
      for (int s = 0; s < NUM_SC; s++) next_event[s] = random_event(12);
    end
    step_body();
  endtask

  function automatic qs_cfg_t base_cfg();
    qs_cfg_t c;
    c = '0;
    c.density = DENS_16GB;
    c.rank2 = 1'b1;
    c.ras.mark_threshold = 16'd1024;
    c.ras.auto_mark = 1'b1;
    c.ras.writeback_en = 1'b1;
    c.ras.mark_rows = 4'd4;
    return c;
  endfunction

  // scenarios

  // a stuck cell read thousands of times, by demand, scrub and RMW reads
  task automatic stuck_cell();
    qs_dram_addr_t a;
    int marks_before;
    cfg = base_cfg();
    cfg.ras.mark_threshold = 16'd2;
    cfg.ras.mark_rows = 4'd0;
    marks_before = cause_mark_seen + cause_log_seen;
    a = coord(1, 5, 2, 4711, 33);
    repeat (4000) begin
      next_event[0] = corrected_event(a, 6, qs_rd_dst_e'($urandom % 3));
      step();
    end
    // more failing lines of the same row stay in one row
    for (int i = 0; i < 6; i++) begin
      report_event(0, corrected_event(coord(1, 5, 2, 4711, 40 + i), 6, DST_ROB));
    end
    idle(5);
    expect_mark("stuck cell", 0, 1, 1'b0, 0);
    if (marks[0][1].valid || cause_mark_seen + cause_log_seen != marks_before)
      fail("a stuck cell marked its device");
    if (wb_accepted == 0) fail("no write-back for the stuck cell");
  endtask

  // errors on distinct rows mark once both the count and the rows are reached
  task automatic spread_rows();
    int causes_before;
    cfg = base_cfg();
    cfg.ras.mark_threshold = 16'd6;
    cfg.ras.mark_rows = 4'd4;
    idle(3);
    causes_before = cause_mark_seen;
    // six errors on three rows, repeats included
    for (int i = 0; i < 6; i++) begin
      report_event(1, corrected_event(coord(0, 1, 1, 100 + i / 2, i), 3, DST_ROB));
      report_event(1, corrected_event(coord(0, 1, 1, 100 + i / 2, i), 3, DST_SCRUB));
    end
    idle(6);
    expect_mark("three rows", 1, 0, 1'b0, 0);
    if (marks[1][0].valid) fail("device marked on three rows");
    // the fourth row crosses
    report_event(1, corrected_event(coord(0, 2, 0, 900, 7), 3, DST_ROB));
    idle(2);
    if (marks[1][0].valid) fail("mark visible causes_before its latency");
    idle(1);
    if (!marks[1][0].valid || marks[1][0].dev != 4'd3 || !irq[IRQ_MARK])
      fail("device not marked on the fourth row");
    idle(4);
    if (cause_mark_seen != causes_before + 1) fail("mark cause raised more than once");
  endtask

  // a second device crossing on a marked rank only raises the logging cause
  task automatic second_device();
    int log_before;
    log_before = cause_log_seen;
    for (int i = 0; i < 8; i++) begin
      report_event(1, corrected_event(coord(0, 3, 2, 2000 + i, i), 7, DST_ROB));
    end
    idle(6);
    expect_mark("second device", 1, 0, 1'b1, 3);
    if (!marks[1][0].valid || marks[1][0].dev != 4'd3) fail("second device moved the mark");
    if (cause_log_seen != log_before + 1) fail("second device crossing not logged once");
  endtask

  // software moves and clears a mark, and an automatic mark then needs a new crossing
  task automatic software_marks();
    write_mark(1, 0, 1'b1, 8);
    idle(1);
    if (!marks[1][0].valid || marks[1][0].dev != 4'd8) fail("software move");
    write_mark(1, 0, 1'b0, 0);
    idle(1);
    if (marks[1][0].valid) fail("software clear");
    write_mark(0, 1, 1'b1, 12);
    idle(1);
    if (marks[0][1].valid) fail("reserved device number marked");
    // devices 3 and 7 are still over the limit, so no automatic mark follows
    idle(10);
    if (marks[1][0].valid) fail("mark set again without a new crossing");
  endtask

  // decay takes one from the counts per interval, so errors slower than one per interval never
  // mark, while a failed device that shows three per interval is marked. Halving per interval
  // would hold that device near six and never reach 16.
  task automatic decay();
    int sent;
    cfg = base_cfg();
    idle(2);
    cfg.ras.mark_threshold = 16'd4;
    cfg.ras.mark_rows = 4'd2;
    cfg.ras.decay_interval = 24'd200;
    idle(2);
    for (int i = 0; i < 12; i++) begin
      report_event(0, corrected_event(coord(0, i % 8, 0, 300 + i, 0), 1, DST_ROB));
      idle(230);
    end
    expect_mark("slow errors", 0, 0, 1'b0, 0);
    if (marks[0][0].valid) fail("slow errors marked through decay");

    cfg.ras.mark_threshold = 16'd16;
    sent = 0;
    while (!marks[0][0].valid && sent < 90) begin
      report_event(0, corrected_event(coord(0, sent % 8, 1, 600 + sent, sent % 128), 1, DST_SCRUB));
      idle(65);
      sent++;
    end
    if (!marks[0][0].valid || marks[0][0].dev != 4'd1)
      fail($sformatf("light traffic on a failed device did not mark it after %0d errors", sent));
    if (sent > 30) fail($sformatf("light traffic marked only after %0d errors", sent));
    write_mark(0, 0, 1'b0, 0);
  endtask

  // write-backs: corrected demand and scrub reads only, the mark rule and drops
  task automatic writebacks();
    int drops_before;
    int accepted_before;
    cfg = base_cfg();
    cfg.ras.auto_mark = 1'b0;
    for (int i = 0; i < 4; i++) write_mark(i[1], i[0], 1'b0, 0);
    idle(3);
    accepted_before = wb_accepted;
    wr_ready_pct = 100;
    report_event(0, corrected_event(coord(1, 0, 0, 10, 1), 2, DST_ROB));
    report_event(0, corrected_event(coord(1, 0, 0, 10, 2), 2, DST_SCRUB));
    report_event(0, corrected_event(coord(1, 0, 0, 10, 3), 2, DST_MERGE));
    begin
      qs_ecc_event_t ev;
      ev = corrected_event(coord(1, 0, 0, 10, 4), 2, DST_ROB);
      ev.kind = EV_UNCORR;
      report_event(0, ev);
      ev.kind = EV_POISON;
      report_event(0, ev);
      ev.kind = EV_DETECTED;
      ev.dst  = DST_SCRUB;
      report_event(0, ev);
    end
    idle(6);
    if (wb_accepted != accepted_before + 2)
      fail("write-backs not exactly for the two corrected reads");

    // a marked rank writes back only lines corrected outside the mark
    write_mark(0, 1, 1'b1, 2);
    accepted_before = wb_accepted;
    begin
      qs_ecc_event_t ev;
      ev = corrected_event(coord(1, 4, 1, 20, 1), 2, DST_ROB);
      ev.beyond_mark = 1'b0;
      report_event(0, ev);
      ev.addr.col = 2;
      ev.beyond_mark = 1'b1;
      report_event(0, ev);
      ev.addr.rank   = 0;
      ev.beyond_mark = 1'b0;
      report_event(0, ev);
    end
    idle(6);
    if (wb_accepted != accepted_before + 2) fail("beyond-mark rule");
    write_mark(0, 1, 1'b0, 0);

    // a full buffer drops, and a repeat of a waiting line is absorbed
    wr_ready_pct = 0;
    idle(2);
    drops_before = m_dropped;
    for (int i = 0; i < 7; i++) begin
      report_event(1, corrected_event(coord(0, 1, 2, 40 + i, 3), 4, DST_ROB));
    end
    report_event(1, corrected_event(coord(0, 1, 2, 40, 3), 4, DST_ROB));
    idle(3);
    if (m_dropped != drops_before + 3 || int'(wb_dropped) != drops_before + 3)
      fail($sformatf("dropped count %0d, expected %0d", wb_dropped, drops_before + 3));
    wr_ready_pct = 100;
    idle(10);
  endtask

  // one corrected scrub read of a line on both subchannels
  task automatic send_scrub_corrected(qs_dram_addr_t a, ref qs_dram_addr_t sent[NUM_SC][$]);
    for (int s = 0; s < NUM_SC; s++) begin
      next_event[s] = corrected_event(a, $urandom % NUM_DEV, DST_SCRUB);
      sent[s].push_back(a);
    end
    step();
  endtask

  // every corrected scrub read on distinct lines is taken by admission exactly once or counted
  // as dropped, first at the patrol-scrub pace of one line per 32 cycles on both subchannels,
  // then as a flood against slow admission
  task automatic writeback_accounting();
    qs_dram_addr_t sent[NUM_SC][$];
    int dropped_before;
    int taken;
    int n;
    cfg = base_cfg();
    cfg.ras.auto_mark = 1'b0;
    for (int i = 0; i < 4; i++) write_mark(i[1], i[0], 1'b0, 0);
    wr_ready_pct = 100;
    idle(8);
    dropped_before = int'(wb_dropped);
    for (int s = 0; s < NUM_SC; s++) acct_taken[s].delete();
    acct_on = 1'b1;
    n = 0;
    for (int i = 0; i < 250; i++) begin
      send_scrub_corrected(coord(0, n % 8, (n / 8) % 2, (n / 256) % 2, (n / 16) % 128), sent);
      n++;
      idle(31);
    end
    if (int'(wb_dropped) != dropped_before) fail("write-back dropped at the patrol-scrub pace");
    wr_ready_pct = 3;
    for (int i = 0; i < 200; i++) begin
      send_scrub_corrected(coord(1, n % 8, (n / 8) % 2, 2 + (n / 256) % 2, (n / 16) % 128), sent);
      n++;
      idle(1 + $urandom % 4);
    end
    wr_ready_pct = 100;
    idle(20);
    acct_on = 1'b0;
    taken   = 0;
    for (int s = 0; s < NUM_SC; s++) begin
      if (qa_wr_valid[s]) fail($sformatf("write-back buffer sc %0d not empty", s));
      foreach (sent[s][i]) begin
        if (acct_taken[s].exists(sent[s][i])) begin
          if (acct_taken[s][sent[s][i]] != 1)
            fail($sformatf(
                 "line %p taken %0d times on sc %0d", sent[s][i], acct_taken[s][sent[s][i]], s));
          acct_taken[s].delete(sent[s][i]);
          taken++;
        end
      end
      if (acct_taken[s].num() != 0)
        fail("a write-back was taken for a line that was not corrected");
    end
    if (taken + int'(wb_dropped) - dropped_before != sent[0].size() + sent[1].size())
      fail($sformatf(
           "%0d corrected scrub reads, %0d write-backs taken, %0d dropped",
           sent[0].size() + sent[1].size(),
           taken,
           int'(wb_dropped) - dropped_before
           ));
    if (int'(wb_dropped) == dropped_before) fail("the flood dropped no write-back");
  endtask

  // complete sweeps in address order, at full rate and under back-pressure
  task automatic scrub_sweep(qs_density_e density, bit rank2, int interval, int ready_pct,
                             int sweeps);
    int start;
    longint lines;
    cfg = base_cfg();
    cfg.ras.auto_mark = 1'b0;
    cfg.density = density;
    cfg.rank2 = rank2;
    idle(2);
    start = s_sweeps;
    scrub_seen.delete();
    rd_ready_pct = ready_pct;
    cfg.ras.scrub_interval = 24'(interval);
    cfg.ras.scrub_en = 1'b1;
    lines = scrub_lines();
    while (s_sweeps < start + sweeps) step();
    if (longint'(scrub_seen.num()) != lines)
      fail($sformatf("sweep covered %0d of %0d lines", scrub_seen.num(), lines));
    if (int'(scrub_sweeps) != s_sweeps) fail("sweep count");
    cfg.ras.scrub_en = 1'b0;
    rd_ready_pct = 100;
    idle(4);
  endtask

  // admission back-pressure makes the scrub fall behind and escalate
  task automatic scrub_escalation();
    int urgent_before;
    int behind_before;
    cfg = base_cfg();
    cfg.ras.scrub_interval = 24'd6;
    cfg.ras.scrub_en = 1'b1;
    urgent_before = urgent_seen;
    behind_before = behind_cycles;
    rd_ready_pct = 100;
    idle(60);
    if (behind_cycles != behind_before) fail("behind without back-pressure");
    rd_ready_pct = 0;
    idle(20);
    if (!scrub_behind) fail("not behind under back-pressure");
    if (!qa_rd_req[0].urgent) fail("waiting read not escalated");
    rd_ready_pct = 15;
    idle(400);
    rd_ready_pct = 100;
    idle(40);
    if (scrub_behind) fail("still behind after the back-pressure ended");
    if (urgent_seen == urgent_before) fail("no urgent scrub read accepted");
    cfg.ras.scrub_en = 1'b0;
    idle(4);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    corrected_events = 0;
    wb_accepted = 0;
    scrub_accepted = 0;
    urgent_seen = 0;
    behind_cycles = 0;
    cause_mark_seen = 0;
    cause_log_seen = 0;
    cause_drop_seen = 0;
    cfg = base_cfg();
    acct_on = 1'b0;
    events = '0;
    mark_wr = 1'b0;
    mark_sc = 1'b0;
    mark_rank = '0;
    mark = '0;
    log_clear = 1'b0;
    qa_rd_ready = '1;
    qa_wr_ready = '1;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    next_mark_sc = 1'b0;
    next_mark_rank = 1'b0;
    next_mark = '0;
    clear_next();
    rst_n = 1'b0;
    model_reset();

    // random traffic with every feature on, against the model
    cfg.ras.mark_threshold = 16'(2 + $urandom % 6);
    cfg.ras.mark_rows = 4'($urandom % 10);
    cfg.ras.decay_interval = 24'(100 + $urandom % 400);
    cfg.ras.scrub_interval = 24'($urandom % 4);
    cfg.ras.scrub_en = 1'b1;
    rd_ready_pct = 70;
    wr_ready_pct = 40;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step_body();
    random_cycles(6000, 60, 12, 1'b1);

    // reset in mid-traffic, then an event in the first cycle after it
    do_reset(1'b1);
    random_cycles(2000, 60, 12, 1'b1);
    cfg.ras.scrub_en = 1'b0;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    idle(20);
    do_reset(1'b0);
    idle(3);

    stuck_cell();
    spread_rows();
    second_device();
    software_marks();
    decay();
    writebacks();
    writeback_accounting();
    scrub_sweep(DENS_8GB, 1'b0, 1, 100, 3);
    scrub_sweep(DENS_16GB, 1'b1, 2, 80, 1);
    scrub_sweep(DENS_64GB, 1'b0, 0, 60, 1);
    scrub_escalation();

    // reset with scrub reads and write-backs waiting
    cfg.ras.scrub_interval = 24'd1;
    cfg.ras.scrub_en = 1'b1;
    rd_ready_pct = 10;
    wr_ready_pct = 10;
    random_cycles(300, 80, 12, 1'b1);
    do_reset(1'b1);
    random_cycles(300, 80, 12, 1'b1);

    // saturation of one symbol counter
    cfg = base_cfg();
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    repeat (9000) begin
      for (int s = 0; s < NUM_SC; s++) begin
        next_event[s] = corrected_event(rand_addr(0), 7, DST_ROB);
        next_event[s].addr.rank = 1'b1;
        next_event[s].dev_syms[7] = DEV_SYM_CNT_W'(8);
      end
      step();
    end
    if (model_cnt[0][1][7] != CNT_MAX || model_cnt[1][1][7] != CNT_MAX)
      fail("saturation not reached");
    idle(4);

    $display("ras: %0d cycles checked, %0d corrected events, %0d write-backs, %0d scrub reads",
             checks, corrected_events, wb_accepted, scrub_accepted);
    $display("ras: %0d urgent scrub reads, %0d cycles behind, causes mark %0d, log %0d, drop %0d",
             urgent_seen, behind_cycles, cause_mark_seen, cause_log_seen, cause_drop_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
