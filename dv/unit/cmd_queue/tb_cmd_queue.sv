// model integers and unpacked tags use only some of their bits
/* verilator lint_off UNUSEDSIGNAL */
module tb_cmd_queue;
  import qs_pkg::*;

  localparam int unsigned NUM_LINES = 24;
  localparam int unsigned HOT_LINES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned STALL_CYCLES = 3000;

  typedef enum int {
    POL_RANDOM,
    POL_DRAIN,
    POL_READS
  } policy_e;

  logic clk;
  logic rst_n;
  qs_cfg_t cfg;

  logic qa_cq_insert_valid;
  qs_line_req_t qa_cq_insert;
  qs_cq_entry_t [RQ_DEPTH-1:0] cq_sch_rd_entry;
  qs_cq_entry_t [WQ_DEPTH-1:0] cq_sch_wr_entry;
  qs_cas_issue_t sch_cq_cas;
  qs_bank_evt_t [NUM_BANK_EVT-1:0] sch_cq_bank_evt;
  logic [NUM_BANKS-1:0] te_cq_bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row;
  logic cq_phy_rd_tag_valid;
  qs_rd_tag_t cq_phy_rd_tag;
  logic cq_ecc_wr_tag_valid;
  qs_wr_tag_t cq_ecc_wr_tag;
  qs_merge_done_t ecc_cq_merge_done;
  qs_wbuf_ref_t cq_fwd_wbuf_rd;
  qs_fwd_t cq_ecc_fwd;
  logic fwd_grant;
  logic ecc_cq_fwd_ready;
  qs_wbuf_ref_t cq_hp_wbuf_rel;
  qs_retire_t cq_qa_retire;
  logic [NUM_RANKS-1:0] cq_rank_busy;
  logic cq_empty;

  qs_cmd_queue u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .qa_cq_insert_valid (qa_cq_insert_valid),
      .qa_cq_insert       (qa_cq_insert),
      .cq_sch_rd_entry    (cq_sch_rd_entry),
      .cq_sch_wr_entry    (cq_sch_wr_entry),
      .sch_cq_cas         (sch_cq_cas),
      .sch_cq_bank_evt    (sch_cq_bank_evt),
      .te_cq_bank_open    (te_cq_bank_open),
      .te_cq_open_row     (te_cq_open_row),
      .cq_phy_rd_tag_valid(cq_phy_rd_tag_valid),
      .cq_phy_rd_tag      (cq_phy_rd_tag),
      .cq_ecc_wr_tag_valid(cq_ecc_wr_tag_valid),
      .cq_ecc_wr_tag      (cq_ecc_wr_tag),
      .ecc_cq_merge_done  (ecc_cq_merge_done),
      .cq_fwd_wbuf_rd     (cq_fwd_wbuf_rd),
      .cq_ecc_fwd         (cq_ecc_fwd),
      .fwd_grant          (fwd_grant),
      .ecc_cq_fwd_ready   (ecc_cq_fwd_ready),
      .cq_hp_wbuf_rel     (cq_hp_wbuf_rel),
      .cq_qa_retire       (cq_qa_retire),
      .cq_rank_busy       (cq_rank_busy),
      .cq_empty           (cq_empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference model: a line is two halves, and a partial write only sets the low one
  typedef struct {
    int unsigned lo;
    int unsigned hi;
  } line_val_t;

  qs_dram_addr_t line_addr        [  NUM_LINES];
  line_val_t     mem              [  NUM_LINES];
  line_val_t     shadow           [  NUM_LINES];

  // host write buffers and reorder buffers
  bit            wbuf_held        [  NUM_PORTS] [WBUF_DEPTH];
  int unsigned   wbuf_data        [  NUM_PORTS] [WBUF_DEPTH];
  int            wbuf_tag_cycle   [  NUM_PORTS] [WBUF_DEPTH];
  bit            rob_busy         [  NUM_PORTS] [ ROB_DEPTH];
  line_val_t     rob_expect       [  NUM_PORTS] [ ROB_DEPTH];
  int unsigned   data_id;

  // write datapath and merge buffer
  bit            wr_fetch_valid;
  qs_wr_tag_t    wr_fetch_tag;
  line_val_t     merge_buf        [MERGE_DEPTH];
  bit            merge_busy       [MERGE_DEPTH];
  int            merge_land_cycle [MERGE_DEPTH];
  int unsigned   merge_wq_idx     [MERGE_DEPTH];
  bit            merge_landing    [MERGE_DEPTH];

  // scheduler and bank table
  qs_cas_issue_t pick_q;
  bit            bank_open        [  NUM_BANKS];
  int unsigned   bank_row         [  NUM_BANKS];

  // admission accounting
  int            rd_occupancy;
  int            wr_occupancy;
  int            exp_rd_retire    [    NUM_SRC];
  int            exp_wr_retire    [    NUM_SRC];

  // knobs
  policy_e       policy;
  int unsigned   insert_pct;
  int unsigned   pick_pct;
  int unsigned   ready_pct;
  int unsigned   grant_pct;
  int unsigned   event_pct;
  int unsigned   merge_delay_max;
  bit            random_inserts;
  bit            wide_lines;
  bit            insert_on_wr_cas;
  qs_line_req_t  script_q         [          $];

  int            cycle;
  int            last_progress;
  int            forwards;
  int            rd_issued;
  int            wr_issued;
  int            rmw_issued;
  int            scrub_issued;
  int            wr_dep_seen;
  int            rd_dep_seen;
  int            seed;

  function automatic int line_index(qs_dram_addr_t addr);
    for (int n = 0; n < NUM_LINES; n++) begin
      if (line_addr[n] == addr) return n;
    end
    $fatal(1, "address outside the test pool");
    return 0;
  endfunction

  function automatic int bank_of(qs_dram_addr_t addr);
    return int'({addr.rank, addr.bg, addr.ba});
  endfunction

  function automatic int free_wbuf_slot(int port);
    int start;
    start = $urandom_range(WBUF_DEPTH - 1);
    for (int k = 0; k < WBUF_DEPTH; k++) begin
      if (!wbuf_held[port][(start+k)%WBUF_DEPTH]) return (start + k) % WBUF_DEPTH;
    end
    return -1;
  endfunction

  function automatic int free_rob_slot(int port);
    int start;
    start = $urandom_range(ROB_DEPTH - 1);
    for (int k = 0; k < ROB_DEPTH; k++) begin
      if (!rob_busy[port][(start+k)%ROB_DEPTH]) return (start + k) % ROB_DEPTH;
    end
    return -1;
  endfunction

  function automatic qs_line_req_t make_req(bit is_write, bit full, int src, int line);
    qs_line_req_t req;
    req = '0;
    req.is_write = is_write;
    req.full = is_write && full && (src != int'(SRC_RAS));
    req.urgent = ($urandom_range(15) == 0);
    req.cls = (src == int'(SRC_RAS)) ? CLS_SCRUB : qs_class_e'($urandom_range(3, 1));
    req.src = SRC_W'(src);
    req.addr = line_addr[line];
    return req;
  endfunction

  // fill a request's slot and update the reference model as admission does
  function automatic bit admit(inout qs_line_req_t req);
    int port;
    int slot;
    int line;
    port = int'(req.src);
    line = line_index(req.addr);
    if (req.is_write) begin
      if (wr_occupancy >= int'(WQ_DEPTH)) return 1'b0;
      if (req.src != SRC_RAS) begin
        slot = free_wbuf_slot(port);
        if (slot < 0) return 1'b0;
        data_id++;
        wbuf_held[port][slot] = 1'b1;
        wbuf_data[port][slot] = data_id;
        req.slot = BUF_SLOT_W'(slot);
        shadow[line].lo = data_id;
        if (req.full) shadow[line].hi = data_id;
      end
      wr_occupancy++;
    end else begin
      if (rd_occupancy >= int'(RQ_DEPTH)) return 1'b0;
      if (req.src != SRC_RAS) begin
        slot = free_rob_slot(port);
        if (slot < 0) return 1'b0;
        rob_busy[port][slot] = 1'b1;
        rob_expect[port][slot] = shadow[line];
        req.slot = BUF_SLOT_W'(slot);
      end
      rd_occupancy++;
    end
    return 1'b1;
  endfunction

  function automatic qs_line_req_t random_req();
    int src;
    int kind;
    src  = ($urandom_range(15) == 0) ? int'(SRC_RAS) : $urandom_range(NUM_PORTS - 1);
    kind = $urandom_range(9);
    return make_req(
        kind >= 5,
        kind >= 7 || kind == 5,
        src,
        $urandom_range(
            wide_lines ? NUM_LINES - 1 : HOT_LINES - 1)
    );
  endfunction

  task automatic model_reset();
    for (int n = 0; n < NUM_LINES; n++) begin
      mem[n] = '{lo: 0, hi: 0};
      shadow[n] = '{lo: 0, hi: 0};
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < WBUF_DEPTH; s++) begin
        wbuf_held[p][s] = 1'b0;
        wbuf_tag_cycle[p][s] = -100;
      end
      for (int s = 0; s < ROB_DEPTH; s++) rob_busy[p][s] = 1'b0;
    end
    for (int m = 0; m < MERGE_DEPTH; m++) begin
      merge_busy[m] = 1'b0;
      merge_landing[m] = 1'b0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = 1'b0;
      bank_row[b]  = 0;
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      exp_rd_retire[s] = 0;
      exp_wr_retire[s] = 0;
    end
    wr_fetch_valid = 1'b0;
    pick_q = '0;
    rd_occupancy = 0;
    wr_occupancy = 0;
    script_q.delete();
  endtask

  task automatic drive_idle();
    qa_cq_insert_valid = 1'b0;
    qa_cq_insert = '0;
    sch_cq_cas = '0;
    sch_cq_bank_evt = '0;
    te_cq_bank_open = '0;
    te_cq_open_row = '0;
    ecc_cq_merge_done = '0;
    fwd_grant = 1'b0;
    ecc_cq_fwd_ready = 1'b0;
  endtask

  // scheduler: a random legal pick among the summaries, masked for one cycle
  function automatic qs_cas_issue_t pick_entry();
    int rd_cand[$];
    int wr_cand[$];
    int choice;
    qs_cas_issue_t pick;
    pick = '0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (cq_sch_rd_entry[i].valid && cq_sch_rd_entry[i].cas_ok &&
          !(sch_cq_cas.valid && !sch_cq_cas.is_write_q && sch_cq_cas.idx == RQ_IDX_W'(i))) begin
        if (policy != POL_DRAIN || cq_sch_rd_entry[i].rd_dep) rd_cand.push_back(i);
      end
    end
    for (int j = 0; j < WQ_DEPTH; j++) begin
      if (cq_sch_wr_entry[j].valid && cq_sch_wr_entry[j].cas_ok &&
          !(sch_cq_cas.valid && sch_cq_cas.is_write_q && sch_cq_cas.idx == RQ_IDX_W'(j))) begin
        if (policy != POL_READS || cq_sch_wr_entry[j].wr_dep) wr_cand.push_back(j);
      end
    end
    if ($urandom_range(99) >= pick_pct) return pick;
    if (rd_cand.size() == 0 && wr_cand.size() == 0) return pick;
    if (wr_cand.size() == 0 || (rd_cand.size() != 0 && $urandom_range(1) == 0)) begin
      choice = rd_cand[$urandom_range(rd_cand.size()-1)];
      pick.valid = 1'b1;
      pick.is_rd = 1'b1;
      pick.idx = RQ_IDX_W'(choice);
    end else begin
      choice = wr_cand[$urandom_range(wr_cand.size()-1)];
      pick.valid = 1'b1;
      pick.is_write_q = 1'b1;
      pick.is_rd = cq_sch_wr_entry[choice].need_rd;
      pick.idx = RQ_IDX_W'(choice);
    end
    return pick;
  endfunction

  // bank events and the registered bank table
  task automatic drive_bank_events();
    for (int k = 0; k < NUM_BANK_EVT; k++) begin
      sch_cq_bank_evt[k] = '0;
      if ($urandom_range(99) < event_pct) begin
        qs_dram_addr_t a;
        a = line_addr[$urandom_range(NUM_LINES-1)];
        sch_cq_bank_evt[k].valid = 1'b1;
        sch_cq_bank_evt[k].kind = qs_bank_evt_e'($urandom_range(2));
        sch_cq_bank_evt[k].bank = '{rank: a.rank, bg: a.bg, ba: a.ba};
        sch_cq_bank_evt[k].row = ($urandom_range(1) == 0) ? a.row : ROW_W'($urandom);
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      te_cq_bank_open[b] = bank_open[b];
      te_cq_open_row[b]  = ROW_W'(bank_row[b]);
    end
  endtask

  task automatic apply_bank_events();
    for (int k = 0; k < NUM_BANK_EVT; k++) begin
      if (sch_cq_bank_evt[k].valid) begin
        int b;
        b = int'(qs_bank_index(sch_cq_bank_evt[k].bank));
        case (sch_cq_bank_evt[k].kind)
          BEV_ACT: begin
            bank_open[b] = 1'b1;
            bank_row[b]  = int'(sch_cq_bank_evt[k].row);
          end
          BEV_PRE: bank_open[b] = 1'b0;
          default: begin
            for (int c = 0; c < NUM_BANKS; c++) begin
              if ((c >> (BG_W + BA_W)) == int'(sch_cq_bank_evt[k].bank.rank)) bank_open[c] = 1'b0;
            end
          end
        endcase
      end
    end
  endtask

  // age tiers of the summary start at 32, 128 and 512 cycles
  function automatic int age_tier(int age);
    if (age >= 512) return 3;
    if (age >= 128) return 2;
    if (age >= 32) return 1;
    return 0;
  endfunction

  // summaries against the bank table and the queue's own state
  task automatic check_summaries();
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (cq_sch_rd_entry[i].valid) begin
        int b;
        b = bank_of(cq_sch_rd_entry[i].addr);
        if (cq_sch_rd_entry[i].row_hit != (bank_open[b] && bank_row[b] == int'(cq_sch_rd_entry[i].addr.row)))
          $fatal(1, "read entry %0d row_hit wrong at cycle %0d", i, cycle);
        if (cq_sch_rd_entry[i].rd_dep) rd_dep_seen++;
      end
    end
    for (int j = 0; j < WQ_DEPTH; j++) begin
      if (cq_sch_wr_entry[j].valid) begin
        int b;
        b = bank_of(cq_sch_wr_entry[j].addr);
        if (cq_sch_wr_entry[j].row_hit != (bank_open[b] && bank_row[b] == int'(cq_sch_wr_entry[j].addr.row)))
          $fatal(1, "write entry %0d row_hit wrong at cycle %0d", j, cycle);
        if (cq_sch_wr_entry[j].wr_dep) wr_dep_seen++;
      end
    end
  endtask

  // one cycle: inputs are driven after the falling edge and outputs sampled
  // before the rising edge
  task automatic step();
    qs_line_req_t req;
    int landed;
    int ret_rd[NUM_SRC];
    int ret_wr[NUM_SRC];

    @(negedge clk);
    cycle++;
    if (cycle > int'(WATCHDOG_CYCLES)) $fatal(1, "watchdog expired");
    if ((rd_occupancy + wr_occupancy) == 0) last_progress = cycle;
    if (cycle - last_progress > int'(STALL_CYCLES))
      $fatal(1, "queue made no progress for %0d cycles", STALL_CYCLES);

    check_summaries();

    // retire counts are registered, so they match last cycle's expectation
    for (int s = 0; s < NUM_SRC; s++) begin
      if (int'(cq_qa_retire.rd_count[s]) != exp_rd_retire[s] ||
          int'(cq_qa_retire.wr_count[s]) != exp_wr_retire[s])
        $fatal(1, "retire count for source %0d wrong at cycle %0d", s, cycle);
      rd_occupancy -= exp_rd_retire[s];
      wr_occupancy -= exp_wr_retire[s];
      ret_rd[s] = 0;
      ret_wr[s] = 0;
    end

    sch_cq_cas = pick_q;
    pick_q = pick_entry();
    drive_bank_events();
    ecc_cq_fwd_ready = ($urandom_range(99) < ready_pct);
    fwd_grant = ($urandom_range(99) < grant_pct);

    // one merge fill per cycle
    ecc_cq_merge_done = '0;
    landed = -1;
    for (int m = 0; m < MERGE_DEPTH; m++) begin
      if (landed < 0 && merge_landing[m] && merge_land_cycle[m] <= cycle) landed = m;
    end
    if (landed >= 0) begin
      merge_landing[landed] = 1'b0;
      ecc_cq_merge_done.valid = 1'b1;
      ecc_cq_merge_done.wq_idx = WQ_IDX_W'(merge_wq_idx[landed]);
    end

    // admission
    qa_cq_insert_valid = 1'b0;
    qa_cq_insert = '0;
    if (script_q.size() != 0) begin
      if (!insert_on_wr_cas || (sch_cq_cas.valid && sch_cq_cas.is_write_q && !sch_cq_cas.is_rd)) begin
        req = script_q[0];
        if (admit(req)) begin
          void'(script_q.pop_front());
          qa_cq_insert_valid = 1'b1;
          qa_cq_insert = req;
          insert_on_wr_cas = 1'b0;
        end
      end
    end else if (random_inserts && $urandom_range(99) < insert_pct) begin
      req = random_req();
      if (admit(req)) begin
        qa_cq_insert_valid = 1'b1;
        qa_cq_insert = req;
      end
    end

    #1;

    // write data fetched the cycle after its tag
    if (wr_fetch_valid) begin
      int n;
      line_val_t v;
      n = line_index(wr_fetch_tag.addr);
      v = mem[n];
      if (wr_fetch_tag.rmw) begin
        if (!merge_busy[wr_fetch_tag.merge_slot] || merge_landing[wr_fetch_tag.merge_slot])
          $fatal(1, "WR fetched merge slot %0d that holds no old data", wr_fetch_tag.merge_slot);
        v = merge_buf[wr_fetch_tag.merge_slot];
        merge_busy[wr_fetch_tag.merge_slot] = 1'b0;
      end
      if (wr_fetch_tag.from_host) begin
        if (!wbuf_held[wr_fetch_tag.port][wr_fetch_tag.wbuf_slot])
          $fatal(1, "WR fetched a released write-buffer slot");
        v.lo = wbuf_data[wr_fetch_tag.port][wr_fetch_tag.wbuf_slot];
        if (wr_fetch_tag.full) v.hi = v.lo;
      end
      mem[n] = v;
      wr_fetch_valid = 1'b0;
    end

    if (cq_phy_rd_tag_valid) begin
      int n;
      n = line_index(cq_phy_rd_tag.addr);
      last_progress = cycle;
      case (cq_phy_rd_tag.dst)
        DST_ROB: begin
          int p;
          int s;
          p = int'(cq_phy_rd_tag.src);
          s = int'(cq_phy_rd_tag.slot);
          if (!rob_busy[p][s]) $fatal(1, "RD for an unallocated reorder-buffer slot");
          if (mem[n] != rob_expect[p][s])
            $fatal(
                1,
                "port %0d slot %0d read %0d/%0d, expected %0d/%0d at cycle %0d",
                p,
                s,
                mem[n].lo,
                mem[n].hi,
                rob_expect[p][s].lo,
                rob_expect[p][s].hi,
                cycle
            );
          rob_busy[p][s] = 1'b0;
          ret_rd[p]++;
          rd_issued++;
        end
        DST_SCRUB: begin
          ret_rd[SRC_RAS]++;
          scrub_issued++;
        end
        DST_MERGE: begin
          int m;
          m = int'(cq_phy_rd_tag.slot);
          if (merge_busy[m]) $fatal(1, "merge slot %0d allocated while in use", m);
          merge_busy[m] = 1'b1;
          merge_landing[m] = 1'b1;
          merge_land_cycle[m] = cycle + 1 + $urandom_range(merge_delay_max);
          merge_wq_idx[m] = int'(cq_phy_rd_tag.wq_idx);
          merge_buf[m] = mem[n];
          rmw_issued++;
        end
        default: $fatal(1, "unexpected read destination");
      endcase
    end

    if (cq_ecc_wr_tag_valid) begin
      wr_fetch_valid = 1'b1;
      wr_fetch_tag   = cq_ecc_wr_tag;
      last_progress  = cycle;
      if (cq_ecc_wr_tag.from_host)
        wbuf_tag_cycle[cq_ecc_wr_tag.port][cq_ecc_wr_tag.wbuf_slot] = cycle;
      ret_wr[cq_ecc_wr_tag.from_host?int'(cq_ecc_wr_tag.port) : int'(SRC_RAS)]++;
      wr_issued++;
    end

    if (cq_ecc_fwd.valid) begin
      int p;
      int s;
      line_val_t v;
      p = int'(cq_ecc_fwd.port);
      s = int'(cq_ecc_fwd.rob_slot);
      if (!cq_fwd_wbuf_rd.valid || !fwd_grant || !ecc_cq_fwd_ready)
        $fatal(1, "forward without its buffer read");
      if (!wbuf_held[cq_fwd_wbuf_rd.port][cq_fwd_wbuf_rd.slot])
        $fatal(1, "forward from a released slot");
      if (!rob_busy[p][s]) $fatal(1, "forward to an unallocated reorder-buffer slot");
      v.lo = wbuf_data[cq_fwd_wbuf_rd.port][cq_fwd_wbuf_rd.slot];
      v.hi = v.lo;
      if (v != rob_expect[p][s])
        $fatal(1, "forward to port %0d slot %0d returned the wrong write", p, s);
      rob_busy[p][s] = 1'b0;
      ret_rd[p]++;
      forwards++;
      last_progress = cycle;
    end

    if (cq_hp_wbuf_rel.valid) begin
      if (!wbuf_held[cq_hp_wbuf_rel.port][cq_hp_wbuf_rel.slot]) $fatal(1, "slot released twice");
      if (cycle - wbuf_tag_cycle[cq_hp_wbuf_rel.port][cq_hp_wbuf_rel.slot] < 2)
        $fatal(
            1,
            "slot released %0d cycles after its tag",
            cycle - wbuf_tag_cycle[cq_hp_wbuf_rel.port][cq_hp_wbuf_rel.slot]
        );
      wbuf_held[cq_hp_wbuf_rel.port][cq_hp_wbuf_rel.slot] = 1'b0;
    end

    apply_bank_events();

    for (int s = 0; s < NUM_SRC; s++) begin
      exp_rd_retire[s] = ret_rd[s];
      exp_wr_retire[s] = ret_wr[s];
    end
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain(int limit);
    int start;
    random_inserts = 1'b0;
    start = cycle;
    while (rd_occupancy + wr_occupancy != 0 || script_q.size() != 0 || !cq_empty ||
           exp_rd_retire.sum() != 0 || exp_wr_retire.sum() != 0) begin
      step();
      if (cycle - start > limit) $fatal(1, "drain did not finish");
    end
    if (cq_rank_busy != '0) $fatal(1, "rank busy after the queue drained");
    for (int n = 0; n < NUM_LINES; n++) begin
      if (mem[n] != shadow[n])
        $fatal(
            1,
            "line %0d ends with %0d/%0d, last write %0d/%0d",
            n,
            mem[n].lo,
            mem[n].hi,
            shadow[n].lo,
            shadow[n].hi
        );
    end
  endtask

  task automatic default_knobs();
    policy = POL_RANDOM;
    insert_pct = 60;
    pick_pct = 70;
    ready_pct = 80;
    grant_pct = 70;
    event_pct = 10;
    merge_delay_max = 12;
    random_inserts = 1'b0;
    wide_lines = 1'b0;
    insert_on_wr_cas = 1'b0;
  endtask

  task automatic run_cycles(int n);
    repeat (n) step();
  endtask

  task automatic wait_wr_cas_ok(int j);
    int start;
    start = cycle;
    while (!(cq_sch_wr_entry[j].valid && cq_sch_wr_entry[j].cas_ok)) begin
      step();
      if (cycle - start > 200) $fatal(1, "write entry %0d never became ready", j);
    end
  endtask

  // two ports write one line back to back; the second insert lands in the
  // cycle the first WR is picked, then a third port reads it
  task automatic test_same_cycle_waw();
    int fwd_before;
    default_knobs();
    pick_pct = 0;
    script_q.push_back(make_req(1, 1, 0, 0));
    run_cycles(2);
    wait_wr_cas_ok(0);
    pick_pct = 100;
    policy   = POL_DRAIN;
    script_q.push_back(make_req(1, 1, 1, 0));
    step();
    if (!(pick_q.valid && pick_q.is_write_q && !pick_q.is_rd && pick_q.idx == '0 && qa_cq_insert_valid))
      $fatal(1, "second write did not meet the pick of the first");
    pick_pct = 0;
    run_cycles(3);
    fwd_before = forwards;
    script_q.push_back(make_req(0, 0, 2, 0));
    run_cycles(3);
    pick_pct = 100;
    policy   = POL_RANDOM;
    drain(2000);
    if (forwards != fwd_before + 1) $fatal(1, "read after back-to-back writes was not forwarded");
  endtask

  task automatic test_read_after_full_write();
    int fwd_before;
    int rd_before;
    default_knobs();
    pick_pct   = 0;
    fwd_before = forwards;
    rd_before  = rd_issued;
    script_q.push_back(make_req(1, 1, 0, 1));
    script_q.push_back(make_req(0, 0, 1, 1));
    script_q.push_back(make_req(0, 0, 0, 1));
    run_cycles(10);
    pick_pct = 100;
    drain(2000);
    if (forwards != fwd_before + 2 || rd_issued != rd_before)
      $fatal(1, "reads after a full write were not forwarded");
  endtask

  task automatic test_read_after_partial_write();
    int start;
    default_knobs();
    policy = POL_READS;
    pick_pct = 100;
    start = cycle;
    script_q.push_back(make_req(1, 0, 0, 2));
    script_q.push_back(make_req(0, 0, 1, 2));
    script_q.push_back(make_req(0, 0, 3, 2));
    run_cycles(5);
    if (!cq_sch_rd_entry[0].rd_blocked || cq_sch_rd_entry[0].cas_ok)
      $fatal(1, "read behind a partial write is not blocked");
    // the turnaround of the write is billed to every source with a read waiting on it
    if (!cq_sch_wr_entry[0].wr_dep || cq_sch_wr_entry[0].dep_srcs != NUM_SRC'('b01010))
      $fatal(1, "write with waiting reads shows wr_dep %0d and dep_srcs %b, expected sources 1 and 3",
             cq_sch_wr_entry[0].wr_dep, cq_sch_wr_entry[0].dep_srcs);
    drain(500);
    if (cycle - start > 200)
      $fatal(1, "read behind a partial write waited %0d cycles", cycle - start);
  endtask

  task automatic test_write_after_read();
    default_knobs();
    pick_pct = 0;
    script_q.push_back(make_req(0, 0, 0, 3));
    script_q.push_back(make_req(1, 1, 1, 3));
    run_cycles(4);
    if (!cq_sch_rd_entry[0].rd_dep || !cq_sch_wr_entry[0].rd_blocked || cq_sch_wr_entry[0].cas_ok)
      $fatal(1, "write behind a read is not held");
    policy   = POL_DRAIN;
    pick_pct = 100;
    drain(500);
  endtask

  task automatic test_write_after_write();
    default_knobs();
    pick_pct = 0;
    for (int k = 0; k < 6; k++) script_q.push_back(make_req(1, k % 3 != 1, k % NUM_PORTS, 4));
    run_cycles(12);
    pick_pct = 100;
    policy   = POL_DRAIN;
    drain(2000);
  endtask

  task automatic test_rmw();
    default_knobs();
    merge_delay_max = 30;
    pick_pct = 100;
    for (int k = 0; k < 20; k++) script_q.push_back(make_req(1, 0, k % (NUM_PORTS + 1), k % 2));
    script_q.push_back(make_req(0, 0, 3, 0));
    script_q.push_back(make_req(0, 0, 3, 1));
    drain(4000);
  endtask

  // a read to a line whose write is queued while the scheduler drains writes
  task automatic test_read_during_drain();
    default_knobs();
    policy   = POL_DRAIN;
    pick_pct = 100;
    for (int k = 0; k < 8; k++) script_q.push_back(make_req(1, 1, k % NUM_PORTS, 5));
    script_q.push_back(make_req(0, 0, 1, 5));
    script_q.push_back(make_req(1, 0, 2, 5));
    script_q.push_back(make_req(0, 0, 3, 5));
    script_q.push_back(make_req(1, 1, 0, 5));
    run_cycles(60);
    policy = POL_RANDOM;
    drain(2000);
  endtask

  // model counterexample: a read inserted in the cycle its partial write's
  // WR is applied must go to DRAM instead of waiting on that write
  task automatic test_insert_on_retiring_write();
    int rd_before;
    default_knobs();
    pick_pct = 0;
    script_q.push_back(make_req(1, 0, 0, 0));
    run_cycles(3);
    pick_pct  = 100;
    rd_before = rd_issued;
    script_q.push_back(make_req(0, 0, 1, 0));
    insert_on_wr_cas = 1'b1;
    drain(500);
    if (rd_issued != rd_before + 1)
      $fatal(1, "read inserted against a retiring write did not issue");
  endtask

  // model counterexample: release and merge slot reuse under back-to-back RMWs
  task automatic test_release_timing();
    default_knobs();
    pick_pct = 100;
    policy = POL_DRAIN;
    merge_delay_max = 0;
    for (int k = 0; k < 24; k++)
      script_q.push_back(make_req(1, k % 4 == 0, k % NUM_PORTS, k % NUM_LINES));
    drain(4000);
  endtask

  // more rmw reads in flight than merge slots, picked back to back
  task automatic test_merge_pressure();
    default_knobs();
    pick_pct = 0;
    merge_delay_max = 80;
    for (int n = 0; n < NUM_LINES; n++) script_q.push_back(make_req(1, 0, n % (NUM_PORTS + 1), n));
    run_cycles(NUM_LINES + 2);
    pick_pct = 100;
    policy   = POL_DRAIN;
    drain(4000);
  endtask

  // a forward held off by the ECC keeps its write's slot while later WRs
  // fill the release queue behind it
  task automatic test_release_backpressure();
    default_knobs();
    ready_pct = 0;
    pick_pct  = 0;
    script_q.push_back(make_req(1, 1, 0, 0));
    script_q.push_back(make_req(0, 0, 1, 0));
    for (int n = 1; n < 20; n++) script_q.push_back(make_req(1, 1, n % NUM_PORTS, n));
    run_cycles(24);
    pick_pct = 100;
    policy   = POL_DRAIN;
    run_cycles(200);
    ready_pct = 100;
    policy = POL_RANDOM;
    drain(2000);
  endtask

  // status flags of an empty queue in reset and in the first cycle after it
  task automatic check_reset_status(string when);
    if (cq_empty !== 1'b1) $fatal(1, "cq_empty %b %s", cq_empty, when);
    if (cq_rank_busy !== '0) $fatal(1, "cq_rank_busy %b %s", cq_rank_busy, when);
    if (cq_qa_retire !== '0) $fatal(1, "retire counts not zero %s", when);
  endtask

  task automatic test_reset_status();
    int length;
    default_knobs();
    random_inserts = 1'b1;
    for (int round = 0; round < 8; round++) begin
      run_cycles($urandom_range(20, 300));
      length = $urandom_range(1, 4);
      @(negedge clk);
      rst_n = 1'b0;
      drive_idle();
      model_reset();
      #1;
      check_reset_status("in reset");
      repeat (length) begin
        @(negedge clk);
        #1;
        check_reset_status("in reset");
      end
      rst_n = 1'b1;
      #1;
      check_reset_status("in the first cycle after reset");
    end
    random_inserts = 1'b0;
    pick_pct = 100;
    ready_pct = 100;
    grant_pct = 100;
    drain(20000);
  endtask

  // escalation age above the summary's age field: the age field saturates at
  // 1023 while urgency still follows the full count
  task automatic test_long_escalation_age();
    qs_line_req_t rd_req;
    qs_line_req_t wr_req;
    int age;
    int rd_idx;
    int wr_idx;
    int rd_flip;
    int wr_flip;
    int esc;
    default_knobs();
    pick_pct = 0;
    esc = 1500 + $urandom_range(0, 400);
    cfg.sched.esc_age = 16'(esc);
    rd_req = make_req(0, 0, 1, 7);
    rd_req.urgent = 1'b0;
    wr_req = make_req(1, 1, 2, 8);
    wr_req.urgent = 1'b0;
    script_q.push_back(rd_req);
    script_q.push_back(wr_req);
    rd_idx = -1;
    wr_idx = -1;
    rd_flip = -1;
    wr_flip = -1;
    for (int k = 0; k < esc + 40; k++) begin
      step();
      if (rd_idx < 0) begin
        for (int i = 0; i < RQ_DEPTH; i++) if (cq_sch_rd_entry[i].valid) rd_idx = i;
        if (rd_idx >= 0 && cq_sch_rd_entry[rd_idx].tier != '0) $fatal(1, "read entry starts in tier %0d", cq_sch_rd_entry[rd_idx].tier);
      end
      if (wr_idx < 0) begin
        for (int j = 0; j < WQ_DEPTH; j++) if (cq_sch_wr_entry[j].valid) wr_idx = j;
        if (wr_idx >= 0 && cq_sch_wr_entry[wr_idx].tier != '0) $fatal(1, "write entry starts in tier %0d", cq_sch_wr_entry[wr_idx].tier);
      end
      if (rd_idx >= 0) begin
        rd_flip++;
        age = age_tier(rd_flip);
        if (int'(cq_sch_rd_entry[rd_idx].tier) != age) $fatal(1, "read tier %0d after %0d cycles", cq_sch_rd_entry[rd_idx].tier, rd_flip);
        if (cq_sch_rd_entry[rd_idx].urgent != (rd_flip >= esc))
          $fatal(1, "read urgent %0d after %0d cycles with esc_age %0d", cq_sch_rd_entry[rd_idx].urgent, rd_flip, esc);
      end
      if (wr_idx >= 0) begin
        wr_flip++;
        age = age_tier(wr_flip);
        if (int'(cq_sch_wr_entry[wr_idx].tier) != age) $fatal(1, "write tier %0d after %0d cycles", cq_sch_wr_entry[wr_idx].tier, wr_flip);
        if (cq_sch_wr_entry[wr_idx].urgent != (wr_flip >= esc))
          $fatal(1, "write urgent %0d after %0d cycles with esc_age %0d", cq_sch_wr_entry[wr_idx].urgent, wr_flip, esc);
      end
    end
    if (rd_flip < esc || wr_flip < esc) $fatal(1, "entries did not reach the escalation age");
    cfg.sched.esc_age = 16'd300;
    pick_pct = 100;
    drain(2000);
  endtask

  task automatic test_random(int cycles, bit with_reset, bit wide);
    default_knobs();
    random_inserts = 1'b1;
    wide_lines = wide;
    for (int k = 0; k < cycles; k++) begin
      if (k % 500 == 0) begin
        policy = policy_e'($urandom_range(2));
        insert_pct = $urandom_range(90, 20);
        pick_pct = $urandom_range(100, 30);
        ready_pct = $urandom_range(100, 30);
        grant_pct = $urandom_range(100, 30);
      end
      step();
      if (with_reset && k == cycles / 2) begin
        do_reset(3);
        step();
        script_q.push_back(make_req(1, 1, 0, 0));
      end
    end
    policy = POL_RANDOM;
    pick_pct = 100;
    ready_pct = 100;
    grant_pct = 100;
    drain(20000);
  endtask

  // a stop clears the row hits of queued requests, which stay queued and are served afterwards
  task automatic test_stop_row_hits();
    int hits;
    int queued;
    default_knobs();
    pick_pct = 0;
    event_pct = 0;
    for (int n = 0; n < 6; n++) begin
      bank_open[bank_of(line_addr[n])] = 1'b1;
      bank_row[bank_of(line_addr[n])] = int'(line_addr[n].row);
    end
    for (int n = 0; n < 6; n++) script_q.push_back(make_req(n == 5, 1, n % NUM_PORTS, n));
    run_cycles(10);
    hits = 0;
    queued = 0;
    for (int i = 0; i < RQ_DEPTH; i++) if (cq_sch_rd_entry[i].valid) hits += int'(cq_sch_rd_entry[i].row_hit);
    for (int j = 0; j < WQ_DEPTH; j++) if (cq_sch_wr_entry[j].valid) hits += int'(cq_sch_wr_entry[j].row_hit);
    if (hits == 0) $fatal(1, "no queued row hit before the stop");

    @(negedge clk);
    drive_idle();
    cfg.start = 1'b0;
    repeat (3) @(negedge clk);
    hits = 0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      queued += int'(cq_sch_rd_entry[i].valid);
      if (cq_sch_rd_entry[i].valid) hits += int'(cq_sch_rd_entry[i].row_hit);
    end
    for (int j = 0; j < WQ_DEPTH; j++) begin
      queued += int'(cq_sch_wr_entry[j].valid);
      if (cq_sch_wr_entry[j].valid) hits += int'(cq_sch_wr_entry[j].row_hit);
    end
    if (hits != 0 || queued != 6)
      $fatal(1, "after a stop %0d of %0d queued requests keep a row hit, expected 0 of 6", hits, queued);
    for (int b = 0; b < NUM_BANKS; b++) bank_open[b] = 1'b0;
    cfg.start = 1'b1;
    pick_pct = 100;
    drain(2000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int n = 0; n < NUM_LINES; n++) begin
      line_addr[n] = '0;
      line_addr[n].rank = RANK_W'(n % 2);
      line_addr[n].bg = BG_W'(n / 3);
      line_addr[n].ba = BA_W'(n / 12 + 1);
      line_addr[n].row = ROW_W'(100 + n / 2);
      line_addr[n].col = COL_W'(n);
    end
    cfg = '0;
    cfg.start = 1'b1;
    cfg.sched.esc_age = 16'd300;
    cycle = 0;
    data_id = 0;
    forwards = 0;
    rd_issued = 0;
    wr_issued = 0;
    rmw_issued = 0;
    scrub_issued = 0;
    wr_dep_seen = 0;
    rd_dep_seen = 0;
    default_knobs();
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_same_cycle_waw();
    test_read_after_full_write();
    test_read_after_partial_write();
    test_write_after_read();
    test_write_after_write();
    test_rmw();
    test_read_during_drain();
    test_insert_on_retiring_write();
    test_release_timing();
    test_merge_pressure();
    test_release_backpressure();
    test_long_escalation_age();
    test_stop_row_hits();
    test_random(20000, 1'b1, 1'b0);
    test_random(20000, 1'b0, 1'b1);
    test_random(20000, 1'b0, 1'b0);
    test_reset_status();

    if (wr_dep_seen == 0 || rd_dep_seen == 0 || scrub_issued == 0 || rmw_issued == 0)
      $fatal(1, "random traffic missed a dependency kind");
    $display("cycles %0d reads %0d forwards %0d writes %0d rmw %0d scrub %0d", cycle, rd_issued,
             forwards, wr_issued, rmw_issued, scrub_issued);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
