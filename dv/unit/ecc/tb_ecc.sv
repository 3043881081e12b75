module tb_ecc;
  import qs_pkg::*;
  import tb_ecc_model_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int DEC_ID_W = 16;

  logic clk;
  logic rst_n;
  int unsigned seed;
  string vec_dir;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // encoder and syndrome under test
  logic [LINE_W-1:0] enc_line;
  logic [CHECK_W-1:0] enc_check;
  logic [CW_W-1:0] syn_burst;
  logic [CHECK_W-1:0] syn_syndrome;

  qs_ecc_enc u_enc (
      .line (enc_line),
      .check(enc_check)
  );

  qs_ecc_syn u_syn (
      .burst   (syn_burst),
      .syndrome(syn_syndrome)
  );

  // decoder under test
  logic dec_in_valid;
  logic dec_in_ready;
  logic [CHECK_W-1:0] dec_in_syndrome;
  qs_mark_t dec_in_erase;
  logic [DEC_ID_W-1:0] dec_in_id;
  logic dec_out_valid;
  logic dec_out_ready;
  logic [CW_W-1:0] dec_out_error;
  logic dec_out_fail;
  logic [DEC_ID_W-1:0] dec_out_id;
  logic dec_idle;

  qs_ecc_dec #(
      .ID_W(DEC_ID_W)
  ) u_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dec_in_valid),
      .in_ready   (dec_in_ready),
      .in_syndrome(dec_in_syndrome),
      .in_erase   (dec_in_erase),
      .in_id      (dec_in_id),
      .out_valid  (dec_out_valid),
      .out_ready  (dec_out_ready),
      .out_error  (dec_out_error),
      .out_fail   (dec_out_fail),
      .out_id     (dec_out_id),
      .idle       (dec_idle)
  );


  // full datapath under test
  qs_cfg_t cfg;
  qs_mark_t [NUM_RANKS-1:0] marks;
  qs_mark_t [NUM_RANKS-1:0] marks_next;
  logic wr_tag_valid;
  qs_wr_tag_t wr_tag;
  qs_wbuf_ref_t wbuf_rd;
  qs_wbuf_data_t wbuf_data;
  logic phy_wr_valid;
  logic [CW_W-1:0] phy_wr_burst;
  logic rd_valid;
  logic [CW_W-1:0] rd_burst;
  qs_rd_tag_t rd_tag;
  logic credit_ok;
  logic rd_issue;
  qs_merge_done_t merge_done;
  qs_fwd_t fwd;
  logic fwd_ready;
  qs_ret_data_t rr_data;
  qs_ret_status_t rr_status;
  qs_ecc_event_t ras_event;
  logic ecc_idle;

  qs_ecc u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .ras_sc_mark         (marks),
      .cq_ecc_wr_tag_valid (wr_tag_valid),
      .cq_ecc_wr_tag       (wr_tag),
      .ecc_wbuf_rd         (wbuf_rd),
      .hp_ecc_wbuf_data    (wbuf_data),
      .ecc_phy_wr_valid    (phy_wr_valid),
      .ecc_phy_wr_burst    (phy_wr_burst),
      .phy_ecc_rd_valid    (rd_valid),
      .phy_ecc_rd_burst    (rd_burst),
      .phy_ecc_rd_tag      (rd_tag),
      .ecc_sch_rd_credit_ok(credit_ok),
      .sch_ecc_rd_issue    (rd_issue),
      .ecc_cq_merge_done   (merge_done),
      .cq_ecc_fwd          (fwd),
      .ecc_cq_fwd_ready    (fwd_ready),
      .sc_rr_data          (rr_data),
      .sc_rr_status        (rr_status),
      .sc_ras_event        (ras_event),
      .ecc_idle            (ecc_idle)
  );

  // line kinds injected on the read side
  typedef enum int {
    LINE_CLEAN,
    LINE_CORRECTABLE,
    LINE_UNCORRECTABLE,
    LINE_POISON,
    LINE_DEAD_DEVICE
  } line_kind_e;

  typedef struct {
    bit                                  active;
    qs_rd_dst_e                          dst;
    line_kind_e                          kind;
    bit [511:0]                          line;
    bit [639:0]                          burst;
    qs_rd_tag_t                          tag;
    bit [NUM_DEV-1:0][DEV_SYM_CNT_W-1:0] dev_syms;
    bit                                  seen_data;
    bit                                  seen_final;
    bit                                  seen_event;
    bit                                  seen_merge;
    longint unsigned                     data_cycle;
    // outcome predicted by the model when the line arrives
    int                                  mark_dev;
    bit                                  long_path;
    longint unsigned                     arrive_cycle;
    bit [511:0]                          exp_first;
    bit                                  exp_decode;
    bit [511:0]                          exp_final;
    qs_line_status_e                     exp_status;
    bit                                  exp_event;
    qs_ecc_event_e                       exp_kind;
    bit [NUM_DEV-1:0][DEV_SYM_CNT_W-1:0] exp_dev_syms;
    bit                                  exp_beyond;
    bit                                  exp_merge_poison;
    bit [511:0]                          exp_merge_line;
  } rd_rec_t;

  typedef struct {
    longint unsigned due;
    int              id;
  } arrival_t;

  typedef struct {
    longint unsigned due;
    bit [639:0]      burst;
    qs_wr_tag_t      tag;
  } wr_expect_t;

  localparam int MAX_LINES = 1 << 16;
  localparam int ROB_SLOTS = 64;
  localparam int POISON_CB_W = 8;

  rd_rec_t recs[int];
  int rob_owner[NUM_PORTS][ROB_SLOTS];
  int wq_owner[WQ_DEPTH];
  bit [511:0] merge_line[MERGE_DEPTH];
  bit merge_poison[MERGE_DEPTH];
  bit merge_known[MERGE_DEPTH];
  rd_rec_t merge_src[MERGE_DEPTH];
  int merge_busy[MERGE_DEPTH];
  qs_wbuf_data_t wbuf_mem[NUM_PORTS][WBUF_DEPTH];
  qs_wbuf_ref_t wbuf_req_q[2];
  arrival_t arrivals[$];
  wr_expect_t wr_expects[$];
  int fwd_owner[NUM_PORTS][ROB_SLOTS];
  bit [511:0] fwd_line[int];
  int next_id;
  int lines_done;
  int picks;
  int issue_pending;

  // traffic mix, in percent
  int mix_correctable;
  int mix_uncorrectable;
  int mix_poison;
  int rd_rate;
  int wr_rate;
  int fwd_rate;
  int rd_latency;
  qs_ecc_mode_e mode;
  int errors_seen;
  int rob_writes;
  int marked_fast;
  int marked_decoded;
  int merges_poisoned;
  int writes_back_poisoned;
  int writes_partial_poisoned;

  // device failures and marks
  int dead_dev[NUM_RANKS];
  int mix_dead;
  int mix_further;
  int mark_rate;
  int mark_changes;
  int mark_changes_busy;
  int lines_long;
  int lines_short;
  bit long_hist[2];
  int writes_full;
  int writes_partial;
  int writes_back;
  int writes_poisoned;

  function automatic qs_dram_addr_t id_addr(bit [ROW_W-1:0] id);
    qs_dram_addr_t addr;
    addr = '0;
    addr.row = id;
    addr.col = COL_W'($urandom);
    addr.bg = BG_W'($urandom);
    addr.rank = RANK_W'($urandom);
    return addr;
  endfunction

  function automatic int row_id(bit [ROW_W-1:0] row);
    return int'(row);
  endfunction

  function automatic bit [639:0] poison_burst(bit [639:0] burst);
    for (int b = 0; b < BURST_BEATS; b++)
    burst[40*b+32+:POISON_CB_W] = ~burst[40*b+32+:POISON_CB_W];
    return burst;
  endfunction

  // one read line, with its error pattern
  function automatic int new_read(qs_rd_dst_e dst, bit [PORT_W-1:0] port,
                                  bit [BUF_SLOT_W-1:0] slot);
    rd_rec_t rec;
    word_t word;
    int id;
    int roll;
    int count;
    id = next_id;
    next_id = (next_id + 1) % MAX_LINES;
    rec.active = 1;
    rec.dev_syms = '0;
    rec.seen_data = 0;
    rec.seen_final = 0;
    rec.seen_event = 0;
    rec.seen_merge = 0;
    rec.data_cycle = 0;
    rec.dst = dst;
    for (int i = 0; i < 16; i++) rec.line[32*i+:32] = $urandom;
    rec.burst = line_to_burst(rec.line);
    rec.tag = '0;
    rec.tag.dst = dst;
    rec.tag.src = (dst == DST_SCRUB) ? SRC_RAS : SRC_W'(port);
    rec.tag.slot = BUF_SLOT_W'(slot);
    rec.tag.wq_idx = WQ_IDX_W'(slot);
    rec.tag.addr = id_addr(ROW_W'(id));
    roll = $urandom % 100;
    word = burst_to_word(rec.burst);
    if (dead_dev[rec.tag.addr.rank] >= 0 && ($urandom % 100) < mix_dead) begin
      int further;
      int positions[$];
      int dead;
      rec.kind = LINE_DEAD_DEVICE;
      dead = dead_dev[rec.tag.addr.rank];
      for (int j = 0; j < 8; j++) word[8*dead+j] = sym_t'($urandom);
      roll = $urandom % 100;
      further = (roll >= mix_further) ? 0 : (roll < mix_further * 5 / 6) ? 1 + $urandom % 4 :
          5 + $urandom % 2;
      while (positions.size() < further) begin
        int p;
        p = $urandom % N;
        if (p / 8 != dead && !(p inside {positions})) positions.push_back(p);
      end
      foreach (positions[i]) word[positions[i]] ^= sym_t'(1 + $urandom % 255);
      if (($urandom % 100) < 5) word = poison_word(word);
      rec.burst = word_to_burst(word);
    end else if (roll < mix_correctable) begin
      int positions[$];
      rec.kind = LINE_CORRECTABLE;
      count = 1 + $urandom % T;
      while (positions.size() < count) begin
        int p;
        p = $urandom % N;
        if (!(p inside {positions})) positions.push_back(p);
      end
      foreach (positions[i]) begin
        word[positions[i]] ^= sym_t'(1 + $urandom % 255);
        rec.dev_syms[positions[i]/8] = rec.dev_syms[positions[i]/8] + 1;
      end
      rec.burst = word_to_burst(word);
    end else if (roll < mix_correctable + mix_uncorrectable) begin
      int first;
      int second;
      rec.kind = LINE_UNCORRECTABLE;
      first = $urandom % 10;
      do second = $urandom % 10; while (second == first);
      for (int j = 0; j < 8; j++) begin
        word[8*first+j] ^= sym_t'(1 + $urandom % 255);
        word[8*second+j] ^= sym_t'(1 + $urandom % 255);
      end
      rec.burst = word_to_burst(word);
    end else if (roll < mix_correctable + mix_uncorrectable + mix_poison) begin
      rec.kind  = LINE_POISON;
      rec.burst = poison_burst(rec.burst);
    end else begin
      rec.kind = LINE_CLEAN;
    end
    recs[id] = rec;
    return id;
  endfunction

  function automatic bit line_has_error(rd_rec_t rec);
    return rec.exp_event;
  endfunction

  function automatic bit [NUM_DEV-1:0][DEV_SYM_CNT_W-1:0] symbols_changed(word_t a, word_t b);
    bit [NUM_DEV-1:0][DEV_SYM_CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < N; i++) if (a[i] != b[i]) count[i/8] = count[i/8] + 1;
    return count;
  endfunction

  // the model's outcome for a line, with the mark of its rank at arrival
  task automatic predict(int id, int dev);
    word_t word;
    word_t filled;
    word_t corrected;
    word_t scratch;
    int roots;
    bit ok;
    rd_rec_t rec;
    rec = recs[id];
    word = burst_to_word(rec.burst);
    rec.mark_dev = dev;
    rec.exp_first = burst_to_line(rec.burst);
    rec.exp_decode = 0;
    rec.exp_final = rec.exp_first;
    rec.exp_status = LST_OK;
    rec.exp_event = 0;
    rec.exp_kind = EV_CORRECTED;
    rec.exp_dev_syms = '0;
    rec.exp_beyond = 0;
    rec.exp_merge_poison = 0;
    if (mode == ECC_CORRECT && dev >= 0) begin
      ok = erase_fill(word, dev, filled);
      rec.exp_first = burst_to_line(word_to_burst(filled));
      rec.exp_final = rec.exp_first;
    end
    if (mode == ECC_OFF || syndrome_zero(syndromes(word))) begin
      // clean, or not checked
    end else if (syndrome_zero(syndromes(poison_word(word)))) begin
      rec.exp_status = LST_POISON;
      rec.exp_event = 1;
      rec.exp_kind = EV_POISON;
      rec.exp_merge_poison = 1;
    end else if (mode == ECC_DETECT) begin
      rec.exp_status = LST_ERR;
      rec.exp_event = 1;
      rec.exp_kind = EV_DETECTED;
      rec.exp_merge_poison = 1;
    end else if (dev >= 0 && erase_fill(word, dev, filled)) begin
      rec.exp_event = 1;
      rec.exp_dev_syms = symbols_changed(word, filled);
    end else if (dev >= 0 && erase_fill(poison_word(word), dev, scratch)) begin
      rec.exp_status = LST_POISON;
      rec.exp_event = 1;
      rec.exp_kind = EV_POISON;
      rec.exp_merge_poison = 1;
    end else begin
      rec.exp_decode = 1;
      rec.exp_event  = 1;
      if (decode_marked(word, dev, corrected, roots)) begin
        rec.exp_final = burst_to_line(word_to_burst(corrected));
        rec.exp_dev_syms = symbols_changed(word, corrected);
        for (int d = 0; d < NUM_DEV; d++) begin
          if (d != dev && rec.exp_dev_syms[d] != 0) rec.exp_beyond = 1;
        end
      end else begin
        rec.exp_status = LST_POISON;
        rec.exp_kind = EV_UNCORR;
        rec.exp_merge_poison = 1;
      end
    end
    rec.exp_merge_line = (rec.exp_decode && rec.exp_status != LST_OK) ? burst_to_line(rec.burst) :
        rec.exp_final;

    // the model agrees with the injected pattern where the pattern decides the outcome
    if (mode == ECC_CORRECT && dev < 0) begin
      if (rec.kind == LINE_CORRECTABLE && (rec.exp_status != LST_OK || rec.exp_final != rec.line
          || rec.exp_dev_syms != rec.dev_syms))
        $fatal(1, "line %0d: model does not correct an injected correctable pattern", id);
      if (rec.kind == LINE_POISON && rec.exp_kind != EV_POISON)
        $fatal(1, "line %0d: model does not see poison", id);
    end
    recs[id] = rec;
  endtask

  function automatic bit rec_complete(rd_rec_t rec);
    bit done;
    done = 1;
    if (line_has_error(rec) && !rec.seen_event) done = 0;
    if (rec.dst == DST_ROB && !(rec.seen_data && rec.seen_final)) done = 0;
    if (rec.dst == DST_MERGE && !rec.seen_merge) done = 0;
    return done;
  endfunction

  task automatic retire(int id);
    rd_rec_t rec;
    rec = recs[id];
    if (rec.dst == DST_ROB) rob_owner[rec.tag.src[PORT_W-1:0]][rec.tag.slot] = -1;
    if (rec.dst == DST_MERGE) begin
      wq_owner[rec.tag.wq_idx] = -1;
      merge_busy[rec.tag.slot[MERGE_IDX_W-1:0]]--;
    end
    recs.delete(id);
    lines_done++;
  endtask

  // output checks, sampled in the middle of the cycle
  task automatic check_outputs();
    if (rr_data.valid) begin
      int id;
      int fid;
      id  = rob_owner[rr_data.port][rr_data.slot];
      fid = fwd_owner[rr_data.port][rr_data.slot];
      rob_writes++;
      if (fid >= 0) begin
        if (!rr_data.done || rr_data.status != LST_OK || rr_data.data != fwd_line[fid])
          $fatal(1, "forward to port %0d slot %0d returned wrongly", rr_data.port, rr_data.slot);
        fwd_owner[rr_data.port][rr_data.slot] = -1;
        fwd_line.delete(fid);
        lines_done++;
      end else if (id < 0) begin
        $fatal(1, "return data for port %0d slot %0d with no read in flight", rr_data.port,
               rr_data.slot);
      end else if (!recs[id].seen_data) begin
        longint unsigned due;
        due = recs[id].arrive_cycle + (recs[id].long_path ? 3 : 1);
        if (cycle != due)
          $fatal(
              1,
              "line %0d: written in cycle %0d, expected %0d (%s path)",
              id,
              cycle,
              due,
              recs[id].long_path ? "erasure" : "bypass"
          );
        recs[id].seen_data  = 1;
        recs[id].data_cycle = cycle;
        if (rr_data.data != recs[id].exp_first) $fatal(1, "line %0d: first data differs", id);
        if (rr_data.status != LST_OK)
          $fatal(1, "line %0d: first data with status %0d", id, rr_data.status);
        if (mode == ECC_OFF) begin
          if (!rr_data.done) $fatal(1, "line %0d: ecc off but data not done", id);
          recs[id].seen_final = 1;
        end else if (rr_data.done) begin
          $fatal(1, "line %0d: data done before its syndrome", id);
        end
      end else begin
        if (recs[id].seen_final) $fatal(1, "line %0d: second final result", id);
        if (!recs[id].exp_decode || recs[id].exp_status != LST_OK)
          $fatal(1, "line %0d: unexpected corrected data", id);
        if (!rr_data.done || rr_data.status != LST_OK || rr_data.data != recs[id].exp_final)
          $fatal(1, "line %0d: corrected data wrong", id);
        recs[id].seen_final = 1;
      end
      if (id >= 0 && fid < 0 && rec_complete(recs[id])) retire(id);
    end

    if (rr_status.valid) begin
      int id;
      id = rob_owner[rr_status.port][rr_status.slot];
      if (id < 0)
        $fatal(
            1, "status for port %0d slot %0d with no read in flight", rr_status.port, rr_status.slot
        );
      if (!recs[id].seen_data || recs[id].seen_final)
        $fatal(1, "line %0d: status out of order", id);
      if (rr_status.status != recs[id].exp_status)
        $fatal(1, "line %0d: status %0d, expected %0d", id, rr_status.status, recs[id].exp_status);
      if (!recs[id].exp_decode && cycle != recs[id].data_cycle + 1)
        $fatal(1, "line %0d: status of an undecoded line late", id);
      recs[id].seen_final = 1;
      if (rec_complete(recs[id])) retire(id);
    end

    if (merge_done.valid) begin
      int id;
      bit [MERGE_IDX_W-1:0] slot;
      id = wq_owner[merge_done.wq_idx];
      if (id < 0)
        $fatal(1, "merge done for queue entry %0d with no read in flight", merge_done.wq_idx);
      if (recs[id].seen_merge) $fatal(1, "line %0d: second merge done", id);
      if (merge_done.poison != recs[id].exp_merge_poison)
        $fatal(1, "line %0d: merge poison %0b", id, merge_done.poison);
      slot = recs[id].tag.slot[MERGE_IDX_W-1:0];
      merge_line[slot] = recs[id].exp_merge_line;
      merge_src[slot] = recs[id];
      merge_poison[slot] = merge_done.poison;
      merge_known[slot] = 1;
      recs[id].seen_merge = 1;
      if (rec_complete(recs[id])) retire(id);
    end

    if (ras_event.valid) begin
      int id;
      id = row_id(ras_event.addr.row);
      if (!recs.exists(id)) $fatal(1, "event for unknown line %0d", id);
      if (!recs[id].exp_event || recs[id].seen_event) $fatal(1, "line %0d: unexpected event", id);
      if (ras_event.kind != recs[id].exp_kind)
        $fatal(1, "line %0d: event kind %0d, expected %0d", id, ras_event.kind, recs[id].exp_kind);
      if (ras_event.dst != recs[id].dst || ras_event.src != recs[id].tag.src || ras_event.addr != recs[id].tag.addr)
        $fatal(1, "line %0d: event fields wrong", id);
      if (ras_event.dev_syms != recs[id].exp_dev_syms)
        $fatal(
            1,
            "line %0d: corrected symbols per device %h, expected %h",
            id,
            ras_event.dev_syms,
            recs[id].exp_dev_syms
        );
      if (ras_event.beyond_mark != recs[id].exp_beyond)
        $fatal(
            1,
            "line %0d: beyond_mark %0b, expected %0b",
            id,
            ras_event.beyond_mark,
            recs[id].exp_beyond
        );
      errors_seen++;
      if (recs[id].mark_dev >= 0 && ras_event.kind == EV_CORRECTED) begin
        if (recs[id].exp_decode) marked_decoded++;
        else marked_fast++;
      end
      if (recs[id].exp_merge_poison && recs[id].dst == DST_MERGE) merges_poisoned++;
      recs[id].seen_event = 1;
      if (rec_complete(recs[id])) retire(id);
    end

    if (phy_wr_valid) begin
      if (wr_expects.size() == 0 || wr_expects[0].due != cycle) $fatal(1, "unexpected write burst");
      if (phy_wr_burst != wr_expects[0].burst) begin
        rd_rec_t src;
        src = merge_src[wr_expects[0].tag.merge_slot];
        $display("merge source: kind %0d mark %0d decode %0b status %0d event %0d long %0b",
                 src.kind, src.mark_dev, src.exp_decode, src.exp_status, src.exp_kind,
                 src.long_path);
      end
      if (phy_wr_burst != wr_expects[0].burst)
        $fatal(
            1,
            "write burst differs, tag %p, diff %h",
            wr_expects[0].tag,
            phy_wr_burst ^ wr_expects[0].burst
        );
      void'(wr_expects.pop_front());
    end
    if (wr_expects.size() != 0 && wr_expects[0].due < cycle) $fatal(1, "write burst missing");
  endtask

  // one cycle of stimulus, driven in the middle of the cycle
  task automatic drive_inputs(bit allow_new);
    qs_wbuf_ref_t fetch;

    // write-buffer read port, shared by write fetches and forwards
    fetch = wbuf_rd;
    wr_tag_valid <= 1'b0;
    fwd <= '0;
    rd_issue <= issue_pending > 0;
    issue_pending = 0;

    // read picks, at most one per cycle and only on a credit
    if (allow_new && credit_ok && ($urandom % 100) < rd_rate) begin
      bit [PORT_W-1:0] port;
      int slot;
      int id;
      qs_rd_dst_e dst;
      int roll;
      roll = $urandom % 10;
      dst  = (roll < 6) ? DST_ROB : (roll < 8) ? DST_MERGE : DST_SCRUB;
      port = PORT_W'($urandom);
      slot = $urandom % ROB_SLOTS;
      if (dst == DST_MERGE) begin
        int free_slots[$];
        for (int m = 0; m < MERGE_DEPTH; m++) if (merge_busy[m] == 0) free_slots.push_back(m);
        if (free_slots.size() == 0) dst = DST_SCRUB;
        else
          slot = free_slots[$urandom%free_slots.size()] + MERGE_DEPTH * ($urandom % (WQ_DEPTH / MERGE_DEPTH));
      end
      if (!((dst == DST_ROB && (rob_owner[port][slot] >= 0 || fwd_owner[port][slot] >= 0))
          || (dst == DST_MERGE && (wq_owner[slot] >= 0 || merge_busy[slot%MERGE_DEPTH] != 0)))) begin
        id = new_read(dst, port, BUF_SLOT_W'(slot));
        if (dst == DST_ROB) rob_owner[port][slot] = id;
        if (dst == DST_MERGE) begin
          wq_owner[slot] = id;
          merge_busy[slot%MERGE_DEPTH]++;
          merge_known[slot%MERGE_DEPTH] = 0;
        end
        arrivals.push_back('{due: cycle + longint'(rd_latency), id: id});
        issue_pending = 1;
        picks++;
      end
    end

    // marks change at random, toward the rank's failed device or cleared
    if (allow_new && mark_rate > 0 && ($urandom % 1000) < mark_rate) begin
      int rank;
      rank = $urandom % NUM_RANKS;
      if (marks_next[rank].valid || dead_dev[rank] < 0) marks_next[rank] = '0;
      else marks_next[rank] = '{valid: 1'b1, dev: DEV_W'(dead_dev[rank])};
      if (long_hist[0] || long_hist[1]) mark_changes_busy++;
      mark_changes++;
    end
    marks <= marks_next;

    // read data from dram, with the path the erasure stage must give it
    rd_valid <= 1'b0;
    begin
      bit any_mark;
      bit arrived_long;
      any_mark = 0;
      arrived_long = 0;
      foreach (marks_next[r]) if (marks_next[r].valid) any_mark = 1;
      if (arrivals.size() != 0 && arrivals[0].due == cycle) begin
        arrival_t head;
        qs_mark_t mark;
        head = arrivals.pop_front();
        rd_valid <= 1'b1;
        rd_burst <= recs[head.id].burst;
        rd_tag   <= recs[head.id].tag;
        mark = marks_next[recs[head.id].tag.addr.rank];
        predict(head.id, mark.valid ? int'(mark.dev) : -1);
        recs[head.id].arrive_cycle = cycle;
        recs[head.id].long_path = any_mark || long_hist[0] || long_hist[1];
        arrived_long = recs[head.id].long_path;
        if (arrived_long) lines_long++;
        else lines_short++;
        if (recs[head.id].dst == DST_SCRUB && !line_has_error(recs[head.id])) retire(head.id);
      end
      long_hist[1] = long_hist[0];
      long_hist[0] = arrived_long;
    end

    // write tags
    if (allow_new && ($urandom % 100) < wr_rate) begin
      qs_wr_tag_t tag;
      bit [511:0] merged;
      bit [639:0] burst;
      int roll;
      tag = '0;
      tag.port = PORT_W'($urandom);
      tag.wbuf_slot = WBUF_SLOT_W'($urandom % (WBUF_DEPTH / 2));
      tag.merge_slot = MERGE_IDX_W'($urandom);
      tag.wq_idx = WQ_IDX_W'($urandom);
      roll = $urandom % 3;
      tag.from_host = (roll != 2);
      tag.full = (roll == 0);
      tag.rmw = (roll != 0);
      if (!tag.full && (!merge_known[tag.merge_slot] || merge_busy[tag.merge_slot] != 0)) begin
        tag.full = 1;
        tag.rmw = 0;
        tag.from_host = 1;
      end
      for (int b = 0; b < LINE_STRB_W; b++) begin
        bit take_new;
        take_new = tag.full || (tag.from_host && wbuf_mem[tag.port][tag.wbuf_slot].strb[b]);
        merged[8*b+:8] = take_new ? wbuf_mem[tag.port][tag.wbuf_slot].data[8*b+:8] : merge_line[tag.merge_slot][8*b+:8];
      end
      burst = line_to_burst(merged);
      if (!tag.full && merge_poison[tag.merge_slot]) burst = poison_burst(burst);
      wr_tag_valid <= 1'b1;
      wr_tag <= tag;
      wr_expects.push_back('{due: cycle + 4, burst: burst, tag: tag});
      if (tag.full) writes_full++;
      else if (tag.from_host) writes_partial++;
      else writes_back++;
      if (!tag.full && merge_poison[tag.merge_slot]) begin
        writes_poisoned++;
        if (tag.from_host) writes_partial_poisoned++;
        else writes_back_poisoned++;
      end
    end

    // forwards, only when the write side does not fetch in this cycle
    if (allow_new && !fetch.valid && fwd_ready && ($urandom % 100) < fwd_rate) begin
      bit [PORT_W-1:0] port;
      bit [ROB_SLOT_W-1:0] slot;
      port = PORT_W'($urandom);
      slot = ROB_SLOT_W'($urandom);
      if (rob_owner[port][slot] < 0 && fwd_owner[port][slot] < 0) begin
        int id;
        bit [WBUF_SLOT_W-1:0] wslot;
        id = next_id;
        next_id = (next_id + 1) % MAX_LINES;
        wslot = WBUF_SLOT_W'(WBUF_DEPTH / 2 + id % (WBUF_DEPTH / 2));
        for (int i = 0; i < 16; i++) wbuf_mem[port][wslot].data[32*i+:32] = $urandom;
        wbuf_mem[port][wslot].strb = '1;
        fwd_line[id] = wbuf_mem[port][wslot].data;
        fwd_owner[port][slot] = id;
        fwd <= '{valid: 1'b1, port: port, rob_slot: slot};
        fetch = '{valid: 1'b1, port: port, slot: wslot};
      end
    end

    // write-buffer data of the port that was read, two cycles after the request
    wbuf_data.strb <= LINE_STRB_W'({$urandom, $urandom});
    wbuf_data.data <= '1;
    if (wbuf_req_q[1].valid) wbuf_data <= wbuf_mem[wbuf_req_q[1].port][wbuf_req_q[1].slot];
    wbuf_req_q[1] = wbuf_req_q[0];
    wbuf_req_q[0] = fetch;
  endtask

  task automatic clear_model();
    recs.delete();
    arrivals.delete();
    wr_expects.delete();
    fwd_line.delete();
    foreach (rob_owner[p, s]) rob_owner[p][s] = -1;
    foreach (fwd_owner[p, s]) fwd_owner[p][s] = -1;
    foreach (wq_owner[i]) wq_owner[i] = -1;
    foreach (merge_known[i]) begin
      merge_known[i] = 0;
      merge_busy[i]  = 0;
    end
    wbuf_req_q[0] = '0;
    wbuf_req_q[1] = '0;
    issue_pending = 0;
    long_hist[0]  = 0;
    long_hist[1]  = 0;
  endtask

  task automatic datapath_idle_inputs();
    wr_tag_valid <= 1'b0;
    wr_tag <= '0;
    rd_valid <= 1'b0;
    rd_burst <= '0;
    rd_tag <= '0;
    rd_issue <= 1'b0;
    fwd <= '0;
    wbuf_data <= '0;
  endtask

  // traffic for a number of cycles, then drain and check that nothing is left
  task automatic run_traffic(string label, int cycles, int reset_at);
    int drain;
    int start_picks;
    start_picks = picks;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check_outputs();
      if (c == reset_at) begin
        rst_n <= 1'b0;
        datapath_idle_inputs();
        clear_model();
        repeat (3) @(negedge clk);
        if (!ecc_idle || rr_data.valid || rr_status.valid || merge_done.valid || ras_event.valid
            || phy_wr_valid || credit_ok || fwd_ready)
          $fatal(1, "%s: outputs not idle in reset", label);
        rst_n <= 1'b1;
        $display("%s: reset in mid-traffic at cycle %0d", label, c);
      end
      drive_inputs(1);
    end
    $display("%s: %0d reads in %0d cycles", label, picks - start_picks, cycles);
    drain = 0;
    while (recs.size() != 0 || arrivals.size() != 0 || fwd_line.size() != 0 || wr_expects.size() != 0 || !ecc_idle) begin
      @(negedge clk);
      check_outputs();
      drive_inputs(0);
      drain++;
      if (drain > 20000) begin
        foreach (recs[id]) begin
          $display("stuck line %0d dst %0d kind %0d data %0b final %0b event %0b merge %0b", id,
                   recs[id].dst, recs[id].kind, recs[id].seen_data, recs[id].seen_final,
                   recs[id].seen_event, recs[id].seen_merge);
          break;
        end
        $fatal(1, "%s: %0d lines never completed, %0d arrivals, %0d forwards, %0d writes, idle %0b",
               label, recs.size(), arrivals.size(), fwd_line.size(), wr_expects.size(), ecc_idle);
      end
    end
    if (!credit_ok) begin
      @(negedge clk);
      if (!credit_ok) $fatal(1, "%s: credits not returned", label);
    end
  endtask

  // decoder jobs and results, in order
  typedef struct {
    word_t sent;
    word_t received;
    int    weight;
    int    erase_dev;
    bit    must_correct;
    bit    expect_flag;
    bit    check_exact;
    word_t expected;
  } dec_job_t;

  dec_job_t dec_jobs[$];
  int dec_miscorrected;
  int dec_flagged;

  function automatic bit [CHECK_W-1:0] pack_syndrome(syn_t s);
    bit [CHECK_W-1:0] value;
    for (int i = 0; i < NROOTS; i++) value[8*i+:8] = s[i];
    return value;
  endfunction

  // run every queued job through the decoder, back to back, and check each
  task automatic run_decoder(input string label, input bit random_ready, output int cycles);
    int sent_count;
    int done_count;
    longint unsigned start;
    dec_job_t pending[$];
    pending = dec_jobs;
    dec_jobs.delete();
    sent_count = 0;
    done_count = 0;
    start = cycle;
    while (done_count < pending.size()) begin
      dec_in_valid <= (sent_count < pending.size());
      if (sent_count < pending.size()) begin
        dec_in_syndrome <= pack_syndrome(syndromes(pending[sent_count].received));
        dec_in_erase <= (pending[sent_count].erase_dev >= 0) ?
        '{valid: 1'b1, dev: DEV_W'(pending[sent_count].erase_dev)}
        : '0;
        dec_in_id <= DEC_ID_W'(sent_count);
      end
      dec_out_ready <= random_ready ? ($urandom % 4 != 0) : 1'b1;
      @(posedge clk);
      if (dec_in_valid && dec_in_ready) sent_count++;
      if (dec_out_valid && dec_out_ready) begin
        dec_job_t job;
        word_t result;
        if (int'(dec_out_id) != done_count)
          $fatal(1, "%s: decoder returned id %0d, expected %0d", label, dec_out_id, done_count);
        job = pending[done_count];
        result = hex_to_word(word_to_hex(job.received) ^ dec_out_error);
        if (dec_out_fail) begin
          dec_flagged++;
          if (job.must_correct)
            $fatal(
                1,
                "%s: job %0d with %0d errors flagged uncorrectable",
                label,
                done_count,
                job.weight
            );
        end else begin
          if (job.expect_flag)
            $fatal(1, "%s: job %0d not flagged where galois flags it", label, done_count);
          if (job.check_exact && result != job.expected)
            $fatal(1, "%s: job %0d corrected wrongly", label, done_count);
          if (result != job.sent) dec_miscorrected++;
          if (!syndrome_zero(syndromes(result)))
            $fatal(1, "%s: job %0d returned a non-codeword", label, done_count);
        end
        done_count++;
      end
    end
    dec_in_valid  <= 1'b0;
    dec_out_ready <= 1'b0;
    cycles = int'(cycle - start);
    @(posedge clk);
    if (!dec_idle) $fatal(1, "%s: decoder not idle after its last result", label);
  endtask

  function automatic word_t random_codeword();
    sym_t message[K];
    foreach (message[i]) message[i] = sym_t'($urandom);
    return encode(message);
  endfunction

  function automatic dec_job_t random_job(int weight, bit devices);
    dec_job_t job;
    int positions[$];
    job.sent = random_codeword();
    job.received = job.sent;
    job.weight = weight;
    job.erase_dev = -1;
    job.must_correct = (weight <= T);
    job.expect_flag = 0;
    job.check_exact = 0;
    if (devices) begin
      int first;
      int second;
      first = $urandom % 10;
      do second = $urandom % 10; while (second == first);
      for (int j = 0; j < 8; j++) begin
        positions.push_back(8 * first + j);
        positions.push_back(8 * second + j);
      end
    end else begin
      while (positions.size() < weight) begin
        int p;
        p = $urandom % N;
        if (!(p inside {positions})) positions.push_back(p);
      end
    end
    foreach (positions[i]) begin
      sym_t flip;
      if (devices) flip = sym_t'($urandom);
      else flip = sym_t'(1 + $urandom % 255);
      job.received[positions[i]] ^= flip;
    end
    return job;
  endfunction

  // codeword vectors
  task automatic check_codeword_vectors();
    int fd;
    int count;
    string line;
    bit [639:0] value;
    fd = $fopen({vec_dir, "/ecc_codewords.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ecc_codewords.txt", vec_dir);
    count = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      word_t word;
      word_t model;
      sym_t  message[K];
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h", value) != 1) continue;
      word = hex_to_word(value);
      foreach (message[i]) message[i] = word[i];
      model = encode(message);
      if (model != word) $fatal(1, "model encoder differs from galois on codeword %0d", count);
      if (!syndrome_zero(syndromes(word)))
        $fatal(1, "model syndrome nonzero on codeword %0d", count);
      enc_line  = burst_to_line(word_to_burst(word));
      syn_burst = word_to_burst(word);
      #1;
      if (enc_check != value[639:512])
        $fatal(1, "encoder differs from galois on codeword %0d", count);
      if (syn_syndrome != '0) $fatal(1, "syndrome nonzero on codeword %0d", count);
      count++;
    end
    $fclose(fd);
    if (count == 0) $fatal(1, "no codeword vectors read");
    $display("codeword vectors: %0d checked", count);
  endtask

  // decode vectors: model and rtl syndrome, then rtl decoder
  task automatic check_decode_vectors();
    int fd;
    int count;
    int cycles;
    string line;
    int weight;
    bit flagged;
    bit [639:0] sent;
    bit [639:0] received;
    bit [639:0] decoded;
    fd = $fopen({vec_dir, "/ecc_decode.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ecc_decode.txt", vec_dir);
    count = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      dec_job_t job;
      word_t model;
      int errors;
      bit ok;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h", weight, sent, received, flagged, decoded) != 5) continue;
      job.sent = hex_to_word(sent);
      job.received = hex_to_word(received);
      job.weight = weight;
      job.erase_dev = -1;
      job.must_correct = (weight <= T);
      job.expect_flag = flagged;
      job.check_exact = 1;
      job.expected = hex_to_word(decoded);
      ok = decode(job.received, model, errors);
      if (flagged && ok) $fatal(1, "model corrects decode vector %0d that galois flags", count);
      if (!flagged && (!ok || model != job.expected))
        $fatal(1, "model differs from galois on decode vector %0d", count);
      if (!flagged && weight <= T && errors != weight)
        $fatal(1, "model counts %0d errors on decode vector %0d", errors, count);
      syn_burst = word_to_burst(job.received);
      #1;
      if (syn_syndrome != pack_syndrome(syndromes(job.received)))
        $fatal(1, "syndrome differs on decode vector %0d", count);
      dec_jobs.push_back(job);
      count++;
    end
    $fclose(fd);
    if (count == 0) $fatal(1, "no decode vectors read");
    run_decoder("decode vectors", 0, cycles);
    $display("decode vectors: %0d checked in %0d cycles", count, cycles);
  endtask

  // random error patterns against the rtl decoder
  task automatic check_random_decodes(int trials);
    int cycles;
    for (int i = 0; i < trials; i++) dec_jobs.push_back(random_job(1 + $urandom % T, 0));
    run_decoder("random correctable", 0, cycles);
    if (dec_miscorrected != 0) $fatal(1, "correctable patterns miscorrected");
    if (cycles > 20 * trials + 40)
      $fatal(1, "decoder took %0d cycles for %0d lines", cycles, trials);
    $display("random 1 to 8 errors: %0d corrected, %0d cycles per line", trials, cycles / trials);
    dec_flagged = 0;
    for (int i = 0; i < trials; i++) dec_jobs.push_back(random_job(T + 1 + $urandom % 24, 0));
    run_decoder("random heavy", 1, cycles);
    $display("random 9 to 32 errors: %0d flagged of %0d", dec_flagged, trials);
  endtask

  // every symbol of two devices random, with the first of them marked or not
  function automatic dec_job_t two_device_job(bit marked);
    dec_job_t job;
    int first;
    int second;
    job.sent = random_codeword();
    job.received = job.sent;
    job.weight = 16;
    job.must_correct = 0;
    job.expect_flag = 0;
    job.check_exact = 0;
    first = $urandom % 10;
    do second = $urandom % 10; while (second == first);
    for (int j = 0; j < 8; j++) begin
      job.received[8*first+j]  = sym_t'($urandom);
      job.received[8*second+j] = sym_t'($urandom);
    end
    job.erase_dev = marked ? first : -1;
    return job;
  endfunction

  task automatic check_two_device(int trials);
    int cycles;
    string name;
    for (int marked = 0; marked < 2; marked++) begin
      name = marked ? "marked" : "unmarked";
      dec_miscorrected = 0;
      dec_flagged = 0;
      for (int i = 0; i < trials; i++) dec_jobs.push_back(two_device_job(marked != 0));
      run_decoder({"two devices ", name}, 0, cycles);
      $display("two-device errors, %s: %0d flagged of %0d in %0d cycles", name, dec_flagged,
               trials, cycles);
      $display("METRIC miscorrection_two_device_%s %0d/%0d", name, dec_miscorrected, trials);
    end
  endtask

  // galois erasure vectors: model first, then the rtl decoder
  task automatic check_erase_vectors();
    int fd;
    int count;
    int cycles;
    int flagged_count;
    string line;
    int dev;
    int garbage;
    int further;
    bit flagged;
    bit [639:0] sent;
    bit [639:0] received;
    bit [639:0] decoded;
    bit [NUM_DEV-1:0] devices_seen;
    fd = $fopen({vec_dir, "/ecc_erase.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ecc_erase.txt", vec_dir);
    count = 0;
    flagged_count = 0;
    devices_seen = '0;
    while ($fgets(
        line, fd
    ) != 0) begin
      dec_job_t job;
      word_t model;
      word_t filled;
      int roots;
      bit ok;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(
              line, "%h %h %h %h %h %h %h", dev, garbage, further, sent, received, flagged, decoded
          ) != 7)
        continue;
      job.sent = hex_to_word(sent);
      job.received = hex_to_word(received);
      job.weight = 8 + further;
      job.erase_dev = dev;
      job.must_correct = (further <= 4);
      job.expect_flag = flagged;
      job.check_exact = 1;
      job.expected = hex_to_word(decoded);
      ok = decode_marked(job.received, dev, model, roots);
      if (flagged && ok) $fatal(1, "model corrects erasure vector %0d that is flagged", count);
      if (!flagged && (!ok || model != job.expected))
        $fatal(1, "model differs on erasure vector %0d", count);
      if (further == 0 && (!erase_fill(job.received, dev, filled) || filled != job.sent))
        $fatal(1, "model erasure fill wrong on vector %0d", count);
      if (further != 0 && erase_fill(job.received, dev, filled))
        $fatal(1, "model erasure fill passes vector %0d with further errors", count);
      syn_burst = word_to_burst(job.received);
      #1;
      if (syn_syndrome != pack_syndrome(syndromes(job.received)))
        $fatal(1, "syndrome differs on erasure vector %0d", count);
      devices_seen[dev] = 1;
      flagged_count += flagged;
      dec_jobs.push_back(job);
      count++;
    end
    $fclose(fd);
    if (count == 0 || devices_seen != '1) $fatal(1, "erasure vectors missing");
    run_decoder("erasure vectors", 1, cycles);
    $display("erasure vectors: %0d checked, %0d flagged, every device", count, flagged_count);
  endtask

  // marked device garbage plus up to four further errors must always correct
  task automatic check_random_erasures(int trials);
    int cycles;
    dec_miscorrected = 0;
    for (int i = 0; i < trials; i++) begin
      dec_job_t job;
      int dev;
      int further;
      int positions[$];
      job.sent = random_codeword();
      job.received = job.sent;
      dev = $urandom % 10;
      further = $urandom % 5;
      for (int j = 0; j < 8; j++) job.received[8*dev+j] = sym_t'($urandom);
      while (positions.size() < further) begin
        int p;
        p = $urandom % N;
        if (p / 8 != dev && !(p inside {positions})) positions.push_back(p);
      end
      foreach (positions[k]) job.received[positions[k]] ^= sym_t'(1 + $urandom % 255);
      job.weight = 8 + further;
      job.erase_dev = dev;
      job.must_correct = 1;
      job.expect_flag = 0;
      job.check_exact = 1;
      job.expected = job.sent;
      dec_jobs.push_back(job);
    end
    run_decoder("random erasures", 0, cycles);
    if (cycles > 20 * trials + 40)
      $fatal(1, "decoder took %0d cycles for %0d marked lines", cycles, trials);
    $display("random marked device plus 0 to 4 errors: %0d corrected, %0d cycles per line", trials,
             cycles / trials);
    $display("METRIC decoder_cycles_per_marked_line %0d", cycles / trials);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = "dv/tests/cases";
    void'($urandom(seed));
    init();
    cycle = 0;
    rst_n = 1'b0;
    dec_in_valid = 1'b0;
    dec_out_ready = 1'b0;
    dec_in_syndrome = '0;
    dec_in_erase = '0;
    dec_in_id = '0;
    cfg = '0;
    marks = '0;
    marks_next = '0;
    dead_dev[0] = -1;
    dead_dev[1] = -1;
    mix_dead = 0;
    mix_further = 60;
    mark_rate = 0;
    mark_changes = 0;
    mark_changes_busy = 0;
    lines_long = 0;
    lines_short = 0;
    rob_writes = 0;
    marked_fast = 0;
    marked_decoded = 0;
    merges_poisoned = 0;
    writes_back_poisoned = 0;
    writes_partial_poisoned = 0;
    datapath_idle_inputs();
    foreach (wbuf_mem[p, w]) begin
      for (int i = 0; i < 16; i++) wbuf_mem[p][w].data[32*i+:32] = $urandom;
      wbuf_mem[p][w].strb = {$urandom, $urandom};
    end
    next_id = 0;
    picks = 0;
    lines_done = 0;
    errors_seen = 0;
    writes_full = 0;
    writes_partial = 0;
    writes_back = 0;
    writes_poisoned = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    check_codeword_vectors();
    check_decode_vectors();
    check_random_decodes(2000);
    check_erase_vectors();
    check_random_erasures(2000);
    check_two_device(4000);

    // full-rate clean reads, 27 cycles from pick to data as at the largest phy read latency
    clear_model();
    next_id = 0;
    mode = ECC_CORRECT;
    cfg = '0;
    cfg.ecc_mode = mode;
    if (!$value$plusargs("clean_latency=%d", rd_latency)) rd_latency = 27;
    rd_rate = 100;
    wr_rate = 0;
    fwd_rate = 0;
    mix_correctable = 0;
    mix_uncorrectable = 0;
    mix_poison = 0;
    run_traffic("clean full rate", 2000, -1);
    if (picks < 1900)
      $fatal(1, "read issue throttled with clean lines: %0d picks in 2000 cycles", picks);
    if (lines_long != 0) $fatal(1, "%0d lines took the erasure stage with no mark", lines_long);

    // mixed errors, writes and forwards
    mix_correctable = 15;
    mix_uncorrectable = 3;
    mix_poison = 3;
    rd_rate = 70;
    wr_rate = 30;
    fwd_rate = 20;
    rd_latency = 20;
    run_traffic("correct mode", 6000, -1);
    run_traffic("correct mode with reset", 4000, 1500);
    rd_latency = 40;
    rd_rate = 100;
    run_traffic("long latency", 3000, -1);

    // correction backlog throttles read issue
    mix_correctable = 100;
    mix_uncorrectable = 0;
    mix_poison = 0;
    rd_rate = 100;
    rd_latency = 20;
    picks = 0;
    run_traffic("correction backlog", 3000, -1);
    if (picks > 3000 / 15) $fatal(1, "backlog did not throttle read issue: %0d picks", picks);

    // a failed device on each rank, marked
    for (int r = 0; r < NUM_RANKS; r++) begin
      dead_dev[r]   = $urandom % NUM_DEV;
      marks_next[r] = '{valid: 1'b1, dev: DEV_W'(dead_dev[r])};
    end
    mix_dead = 40;
    mix_correctable = 10;
    mix_uncorrectable = 3;
    mix_poison = 3;
    rd_rate = 70;
    wr_rate = 30;
    fwd_rate = 20;
    run_traffic("marked devices", 6000, -1);
    run_traffic("marked devices with reset", 3000, 1200);
    if (marked_fast == 0 || marked_decoded == 0)
      $fatal(1, "marked lines not covered: %0d fast, %0d decoded", marked_fast, marked_decoded);

    // full-rate reads with both ranks marked, failed devices but no further errors
    mix_dead = 50;
    mix_further = 0;
    mix_correctable = 0;
    mix_uncorrectable = 0;
    mix_poison = 0;
    rd_rate = 100;
    wr_rate = 0;
    fwd_rate = 0;
    if (!$value$plusargs("clean_latency=%d", rd_latency)) rd_latency = 27;
    picks = 0;
    run_traffic("marked full rate", 2000, -1);
    if (picks < 1900)
      $fatal(1, "read issue throttled with marked devices: %0d picks in 2000 cycles", picks);
    mix_further = 60;

    // marks set and cleared under a full-rate stream of lines
    lines_long = 0;
    lines_short = 0;
    rob_writes = 0;
    mark_rate = 15;
    rd_rate = 100;
    wr_rate = 5;
    fwd_rate = 5;
    rd_latency = 20;
    mix_dead = 6;
    mix_correctable = 1;
    mix_uncorrectable = 0;
    mix_poison = 1;
    picks = 0;
    run_traffic("mark switch", 8000, -1);
    $display(
        "mark switch: %0d reads, %0d return writes, %0d mark changes (%0d with lines in the erasure stage), %0d lines through it and %0d past it",
        picks, rob_writes, mark_changes, mark_changes_busy, lines_long, lines_short);
    $display("METRIC mark_switch_changes %0d", mark_changes);
    if (mark_changes_busy == 0 || lines_short == 0 || lines_long == 0 || picks < 6000)
      $fatal(1, "mark switch not covered");
    mark_rate = 0;

    // the same with the first rank marked
    marks_next[0] = '{valid: 1'b1, dev: DEV_W'(dead_dev[0])};
    marks_next[1] = '0;
    rd_rate = 70;
    wr_rate = 30;
    mix_correctable = 15;
    mix_uncorrectable = 5;
    mix_poison = 5;

    mode = ECC_DETECT;
    cfg.ecc_mode = mode;
    mix_correctable = 15;
    mix_uncorrectable = 5;
    mix_poison = 5;
    rd_rate = 70;
    run_traffic("detect mode", 3000, -1);

    mode = ECC_OFF;
    cfg.ecc_mode = mode;
    run_traffic("ecc off", 3000, -1);
    marks_next  = '0;
    dead_dev[0] = -1;
    dead_dev[1] = -1;
    run_traffic("ecc off, no mark", 1000, -1);
    $display("datapath: %0d lines and forwards checked, %0d error events", lines_done, errors_seen);
    $display(
        "writes: %0d full, %0d partial, %0d write-back, %0d poisoned (%0d partial, %0d write-back), %0d poisoned merges",
        writes_full, writes_partial, writes_back, writes_poisoned, writes_partial_poisoned,
        writes_back_poisoned, merges_poisoned);
    $display("marked lines: %0d corrected by the erasure stage, %0d by the decoder", marked_fast,
             marked_decoded);
    if (writes_partial == 0 || writes_back == 0 || writes_partial_poisoned == 0
        || writes_back_poisoned == 0)
      $fatal(1, "write kinds not covered");

    $display("TEST PASSED");
    $finish;
  end

endmodule
