// model integers use only some of their bits
/* verilator lint_off UNUSEDSIGNAL */
module tb_qos_admit;
  import qs_pkg::*;

  localparam int NUM_QUEUES = 2;
  localparam int NUM_REQ = NUM_QUEUES * NUM_SRC;
  localparam int HIST = 8;
  localparam int LEVEL_CEIL = 1024;
  localparam int LEVEL_SATISFIED = 512;
  localparam int ESC_HEADROOM = 4;
  localparam int TURNOVER_WINDOW = 256;
  localparam int TURNOVER_FLOOR = 8;
  localparam int TURNOVER_MAX = 127;
  localparam int LEVEL_MIN = -32768;
  localparam int HAMMER_RESET = 65535;
  localparam int WAIT_MAX = 65535;
  localparam longint WATCHDOG_CYCLES = 64'd4000000;

  // tiers as the specification orders them, higher wins
  localparam int T_ESCALATED = 9;
  localparam int T_HIGH = 8;
  localparam int T_NORMAL = 7;
  localparam int T_LOW = 6;
  localparam int T_SCRUB = 5;
  localparam int T_OUT_TOP = 4;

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
  logic [NUM_PORTS-1:0] axi_qa_arvalid;
  logic [NUM_PORTS-1:0] hp_qa_arready;
  logic [NUM_PORTS-1:0] axi_qa_awvalid;
  logic [NUM_PORTS-1:0] hp_qa_awready;
  logic [NUM_PORTS-1:0] axi_qa_wvalid;
  logic [NUM_PORTS-1:0] hp_qa_wready;
  logic qa_reg_idle;
  logic [NUM_PORTS-1:0] qa_reg_throttled;
  logic [NUM_PORTS-1:0] qa_reg_in_profile;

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
      .axi_qa_arvalid    (axi_qa_arvalid),
      .hp_qa_arready     (hp_qa_arready),
      .axi_qa_awvalid    (axi_qa_awvalid),
      .hp_qa_awready     (hp_qa_awready),
      .axi_qa_wvalid     (axi_qa_wvalid),
      .hp_qa_wready      (hp_qa_wready),
      .sc_qa_retire      (sc_qa_retire),
      .sc_qa_service     (sc_qa_service),
      .sc_qa_hold        (sc_qa_hold),
      .qa_reg_idle       (qa_reg_idle),
      .qa_reg_throttled  (qa_reg_throttled),
      .qa_reg_in_profile (qa_reg_in_profile)
  );

  typedef struct {
    int src;
    bit is_write;
    longint ready_at;
    bit hammer;
    int bank;
  } entry_t;

  int unsigned seed;
  longint cycle;
  longint n;
  bit in_reset;

  // stimulus knobs
  int request_percent[NUM_SC][NUM_QUEUES][NUM_SRC];
  int serve_percent;
  int act_percent[NUM_SRC];
  int new_row_percent[NUM_SRC];
  int rfm_every[NUM_SRC];
  int rfm_cycles;
  int rfm_share_src;
  int rfm_share_percent;
  bit split_random;
  bit random_reports;
  int urgent_percent;
  int hold_percent;
  int second_retire_percent;
  int line_limit[NUM_SRC];
  int return_delay;
  bit serve_oldest;
  int axi_wait_percent[NUM_PORTS];
  // entries of a slow source leave at most once in that many cycles per subchannel, as reads
  // that all wait on one bank do
  int slow_every[NUM_SRC];
  longint slow_served[NUM_SC][NUM_SRC];
  // with a bank time, every entry has one of 64 banks (a one-bank source always bank 0), and a
  // bank serves one entry per bank time
  localparam int NUM_BANKS = 64;
  int bank_time;
  bit one_bank[NUM_SRC];
  longint bank_free_at[NUM_SC][NUM_BANKS];
  // the axi channels draw from a generator of their own, so the other stimulus keeps its
  // sequence; a seeded $random would reseed the simulator's generator
  int unsigned axi_state = 32'h2545_f491;

  function automatic int unsigned axi_draw();
    axi_state ^= axi_state << 13;
    axi_state ^= axi_state >> 17;
    axi_state ^= axi_state << 5;
    return axi_state;
  endfunction

  // tb queue contents, for the service model
  entry_t queued[NUM_SC][$];

  // lines a closed-loop port has presented and not yet had back, and the
  // cycles at which served lines come back
  int outstanding[NUM_SC][NUM_SRC];
  longint returns[NUM_SC][NUM_SRC][$];
  int rfm_count[NUM_SRC];

  // model state
  int depth[NUM_QUEUES];
  int occ[NUM_SC][NUM_QUEUES][NUM_SRC];
  int turnover[NUM_SC][NUM_SRC];
  int turnover_last[NUM_SC][NUM_SRC];
  int rd_limit[NUM_SC][NUM_SRC];
  int slow_level[NUM_SC][NUM_SRC];
  longint level[NUM_SRC];
  longint level_hist[HIST][NUM_SRC];
  longint flag_level[NUM_SRC];
  logic [NUM_SRC-1:0][15:0] dut_level_prev;
  longint level_zeroings;
  int idle_run[NUM_SRC];
  localparam int IDLE_RETURN = 1023;
  longint credit_drops;
  longint levels_checked;
  int hammer[NUM_PORTS];
  bit throttled[NUM_PORTS];
  bit in_profile[NUM_SRC];
  int src_tier[NUM_SRC];
  int wait_count[NUM_SC][NUM_QUEUES][NUM_SRC];
  bit escalated[NUM_SC][NUM_QUEUES][NUM_SRC];
  int gap[NUM_PORTS];
  int turn_sc[NUM_PORTS];
  bit hold_seen;
  int reserve_seen[NUM_QUEUES][NUM_SRC];
  qs_service_t [NUM_SC-1:0] service_hist[HIST];
  bit active_hist[HIST][NUM_SRC];
  bit refused_hist[HIST][NUM_SRC];
  int backlog[NUM_SRC];
  bit short_hist[HIST][NUM_PORTS];
  int want[NUM_PORTS];
  longint wanting_priced;
  qs_cfg_t cfg_hist[HIST];
  bit exp_insert_valid[NUM_SC];
  qs_line_req_t exp_insert[NUM_SC];
  bit exp_idle;
  int passed_over[NUM_SC][NUM_REQ];

  // measurements
  longint served[NUM_SRC];
  longint admitted[NUM_SRC];
  longint last_admit[NUM_PORTS];
  int max_admit_wait[NUM_SRC];
  longint admissions;
  longint busy_sc_cycles;
  longint decided_by_class;
  longint decided_by_profile;
  longint decided_by_level;
  longint decided_by_escalation;
  longint throttle_blocked;
  longint throttle_rises;
  longint throttle_falls;
  longint urgent_inserts;
  longint reserve_only_cycles;
  longint limit_refusals;
  longint rd_limit_holds;
  int max_rd_held[NUM_SRC];
  longint out_of_profile_cycles[NUM_PORTS];
  longint throttled_cycles[NUM_PORTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // requester access
  function automatic bit in_valid(int sc, int q, int s);
    if (s == int'(SRC_RAS)) return (q == 0) ? ras_qa_rd_valid[sc] : ras_qa_wr_valid[sc];
    return (q == 0) ? hp_qa_rd_valid[s][sc] : hp_qa_wr_valid[s][sc];
  endfunction

  function automatic bit in_ready(int sc, int q, int s);
    if (s == int'(SRC_RAS)) return (q == 0) ? ras_qa_rd_ready[sc] : ras_qa_wr_ready[sc];
    return (q == 0) ? hp_qa_rd_ready[s][sc] : hp_qa_wr_ready[s][sc];
  endfunction

  function automatic qs_line_req_t in_req(int sc, int q, int s);
    if (s == int'(SRC_RAS)) return (q == 0) ? ras_qa_rd_req[sc] : ras_qa_wr_req[sc];
    return (q == 0) ? hp_qa_rd_req[s][sc] : hp_qa_wr_req[s][sc];
  endfunction

  function automatic int weight_of(qs_cfg_t c, int s);
    if (s == int'(SRC_RAS)) return int'(c.qos.scrub_weight);
    return int'(c.qos.port[s].weight);
  endfunction

  function automatic int reserve_of(qs_cfg_t c, int q, int s);
    if (s == int'(SRC_RAS)) return (q == 0) ? int'(c.qos.ras_rsv_rd) : int'(c.qos.ras_rsv_wr);
    return (q == 0) ? int'(c.qos.port[s].rsv_rd) : int'(c.qos.port[s].rsv_wr);
  endfunction

  function automatic int total(int sc, int q);
    int sum = 0;
    for (int s = 0; s < NUM_SRC; s++) sum += occ[sc][q][s];
    return sum;
  endfunction

  function automatic int shared_used(int sc, int q);
    int sum = 0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (occ[sc][q][s] > reserve_seen[q][s]) sum += occ[sc][q][s] - reserve_seen[q][s];
    end
    return sum;
  endfunction

  function automatic int shared_size(int q);
    int sum = 0;
    for (int s = 0; s < NUM_SRC; s++) sum += reserve_seen[q][s];
    return (sum >= depth[q]) ? 0 : depth[q] - sum;
  endfunction

  // a source holds as many reads as its read limit allows
  function automatic bit at_limit(int sc, int s);
    return occ[sc][0][s] >= rd_limit[sc][s];
  endfunction

  // a slow reader holds at least 8 reads more than it retired in the current or the last window
  function automatic bit slow(int sc, int s);
    return occ[sc][0][s] >= slow_level[sc][s];
  endfunction

  // a source in profile holds entries above its reserve, and for reads is not slow
  function automatic bit profile_over(int sc, int q);
    for (int s = 0; s < NUM_SRC; s++)
      if (in_profile[s] && occ[sc][q][s] > reserve_seen[q][s] && !(q == 0 && slow(sc, s))) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit port_slow(int p);
    for (int sc = 0; sc < NUM_SC; sc++) if (slow(sc, p)) return 1'b1;
    return 1'b0;
  endfunction

  // room and hold, before throttling; while a source in profile holds shared
  // entries, a source out of profile may fill only the first quarter of them,
  // unless the subchannel reported no burst in the previous cycle
  function automatic bit open_at(int sc, int q, int s);
    if (n < 1 || !in_valid(sc, q, s)) return 1'b0;
    if (sc_qa_hold[sc]) return 1'b0;
    if (s != int'(SRC_RAS) && hold_seen) return 1'b0;
    if (total(sc, q) >= depth[q]) return 1'b0;
    if (q == 0 && at_limit(sc, s)) return 1'b0;
    if (occ[sc][q][s] < reserve_seen[q][s]) return 1'b1;
    if (req_escalated(sc, q, s)) return shared_used(sc, q) < shared_size(q);
    if (shared_used(sc, q) >= shared_size(q) - ESC_HEADROOM) return 1'b0;
    return in_profile[s] || !profile_over(sc, q) || (shared_used(sc, q) < shared_size(q) / 4)
        || !service_hist[(n-1)%HIST][sc].cas_valid;
  endfunction

  function automatic bit port_wants(int sc, int p);
    return open_at(sc, 0, p) || open_at(sc, 1, p);
  endfunction

  function automatic bit eligible_at(int sc, int q, int s);
    if (!open_at(sc, q, s)) return 1'b0;
    if (s == int'(SRC_RAS) || !throttled[s]) return 1'b1;
    if (gap[s] != 0) return 1'b0;
    if (turn_sc[s] != sc && port_wants(1 - sc, s)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int class_tier(qs_class_e cls);
    case (cls)
      CLS_HIGH: return T_HIGH;
      CLS_NORMAL: return T_NORMAL;
      default: return T_LOW;
    endcase
  endfunction

  function automatic bit req_escalated(int sc, int q, int s);
    return escalated[sc][q][s] || in_req(sc, q, s).urgent;
  endfunction

  function automatic int tier_at(int sc, int q, int s);
    return req_escalated(sc, q, s) ? T_ESCALATED : src_tier[s];
  endfunction

  task automatic model_reset();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      exp_insert_valid[sc] = 1'b0;
      queued[sc].delete();
      for (int s = 0; s < NUM_SRC; s++) begin
        outstanding[sc][s] = 0;
        returns[sc][s].delete();
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          occ[sc][q][s] = 0;
          wait_count[sc][q][s] = 0;
          escalated[sc][q][s] = 1'b0;
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        turnover[sc][s] = 0;
        turnover_last[sc][s] = 0;
        rd_limit[sc][s] = 255;
        slow_level[sc][s] = 255;
        slow_served[sc][s] = -1000000;
      end
      for (int b = 0; b < NUM_BANKS; b++) bank_free_at[sc][b] = 0;
      for (int r = 0; r < NUM_REQ; r++) passed_over[sc][r] = 0;
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      level[s] = 0;
      backlog[s] = 0;
      if (s < NUM_PORTS) want[s] = 0;
      for (int h = 0; h < HIST; h++) level_hist[h][s] = 0;
      flag_level[s] = 0;
      idle_run[s] = 0;
      in_profile[s] = 1'b1;
      src_tier[s] = 0;
      rfm_count[s] = 0;
    end
    for (int sc = 0; sc < NUM_SC; sc++) turn_last[sc] = NUM_SRC - 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hammer[p] = HAMMER_RESET;
      throttled[p] = 1'b0;
      gap[p] = 0;
      turn_sc[p] = 0;
      last_admit[p] = -1000000;
    end
    for (int h = 0; h < HIST; h++) begin
      service_hist[h] = '0;
      cfg_hist[h] = cfg;
      for (int s = 0; s < NUM_SRC; s++) begin
        active_hist[h][s] = 1'b0;
        refused_hist[h][s] = 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) short_hist[h][p] = 1'b0;
    end
    hold_seen = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) for (int s = 0; s < NUM_SRC; s++) reserve_seen[q][s] = 0;
    exp_idle = 1'b0;
  endtask

  task automatic clear_measurements();
    for (int s = 0; s < NUM_SRC; s++) begin
      served[s] = 0;
      admitted[s] = 0;
      max_admit_wait[s] = 0;
      max_rd_held[s] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      out_of_profile_cycles[p] = 0;
      throttled_cycles[p] = 0;
    end
    admissions = 0;
    busy_sc_cycles = 0;
  endtask

  // cost of one subchannel's report for source s: the hammer bucket pays ACT_COST per ACT, the
  // share bucket per ACT to a row new to its source
  int turn_last[NUM_SC];
  bit turn_pick[NUM_SC][NUM_SRC];

  // one turnaround is billed to one source of its mask, the first set after the one billed last
  task automatic pick_turn(qs_service_t r, int sc);
    for (int s = 0; s < NUM_SRC; s++) turn_pick[sc][s] = 1'b0;
    if (!r.turn_valid || r.turn_srcs == '0) return;
    for (int step = 1; step <= NUM_SRC; step++) begin
      int pos = (turn_last[sc] + step) % NUM_SRC;
      if (r.turn_srcs[pos]) begin
        turn_pick[sc][pos] = 1'b1;
        turn_last[sc] = pos;
        return;
      end
    end
  endtask

  function automatic longint report_cost(qs_service_t r, int sc, int s, qs_cfg_t c, bit hammer_only);
    longint cost = 0;
    if (r.rfm_valid) cost += r.rfm_cycles[s];
    if (hammer_only) begin
      if (r.act_valid && int'(r.act_src) == s) cost += c.qos.act_cost;
      return cost;
    end
    if (r.cas_valid && int'(r.cas_src) == s) cost += 1;
    if (turn_pick[sc][s]) cost += r.turn_cycles;
    return cost;
  endfunction

  // levels and flags from cycle n to n + 1
  task automatic advance_buckets();
    qs_service_t [NUM_SC-1:0] report;
    qs_cfg_t price_cfg;
    qs_cfg_t now_cfg;
    longint cost[NUM_SRC];
    longint cost_total;
    longint weight_sum;
    longint cost_free;
    longint weight_free;
    bit satisfied[NUM_SRC];
    longint hammer_charge[NUM_PORTS];
    longint sum;
    bit weights_changed;
    int rank;
    int recover;
    int refill;
    bit next_throttled[NUM_PORTS];

    now_cfg = cfg_hist[n%HIST];
    for (int s = 0; s < NUM_SRC; s++) level_hist[n%HIST][s] = level[s];

    // flags seen in n + 1 come from the levels of n
    for (int s = 0; s < NUM_SRC; s++) begin
      flag_level[s] = level[s];
      rank = 0;
      for (int o = 0; o < NUM_SRC; o++) if ((level[o] >>> 8) > (level[s] >>> 8)) rank++;
      in_profile[s] = (level[s] >= 0);
      if (!in_profile[s]) src_tier[s] = T_OUT_TOP - rank;
      else if (s == int'(SRC_RAS)) src_tier[s] = T_SCRUB;
      else src_tier[s] = class_tier(now_cfg.qos.port[s].cls);
    end
    recover = (int'(now_cfg.qos.hammer_budget) + 3) / 4;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (now_cfg.qos.hammer_budget == 0) next_throttled[p] = 1'b0;
      else if (hammer[p] <= 0) next_throttled[p] = 1'b1;
      else if (hammer[p] >= recover) next_throttled[p] = 1'b0;
      else next_throttled[p] = throttled[p];
      if (next_throttled[p] && !throttled[p]) throttle_rises++;
      if (!next_throttled[p] && throttled[p]) throttle_falls++;
      throttled[p] = next_throttled[p];
    end

    // the report of n - 3, priced with the settings of n - 2 among the sources
    // active in n - 3
    for (int s = 0; s < NUM_SRC; s++) cost[s] = 0;
    for (int p = 0; p < NUM_PORTS; p++) hammer_charge[p] = 0;
    cost_total = 0;
    weight_sum = 0;
    if (n >= 3) begin
      report = service_hist[(n-3)%HIST];
      price_cfg = cfg_hist[(n-2)%HIST];
      for (int sc = 0; sc < NUM_SC; sc++) begin
        pick_turn(report[sc], sc);
        for (int s = 0; s < NUM_SRC; s++) begin
          cost[s] += report_cost(report[sc], sc, s, price_cfg, 1'b0);
          if (s < NUM_PORTS) hammer_charge[s] += report_cost(report[sc], sc, s, price_cfg, 1'b1);
        end
      end
      // weighted max-min: a source whose level was in the top half below the ceiling when the
      // report was priced, and that was refused in fewer than half of its recent cycles, is
      // satisfied, and the others share their own service among themselves. The refusal count
      // seen in pricing cycle n - 2 ends with the refusals of cycle n - 4.
      cost_free = 0;
      weight_free = 0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (n >= 4) begin
          if (refused_hist[(n-4)%HIST][s]) begin
            if (backlog[s] < 15) backlog[s]++;
          end else if (backlog[s] > 0) backlog[s]--;
          // a port short of its intake limit: +8 up to 63, else -1 down to 0
          if (s < NUM_PORTS) begin
            if (short_hist[(n-4)%HIST][s]) want[s] = (want[s] + 8 > 63) ? 63 : want[s] + 8;
            else if (want[s] > 0) want[s]--;
          end
        end
        satisfied[s] = (n >= 2) && (level_hist[(n-2)%HIST][s] >= LEVEL_SATISFIED) && (backlog[s] < 8) &&
            !(report[0].rfm_valid && report[0].rfm_cycles[s] != 0) && !(report[1].rfm_valid && report[1].rfm_cycles[s] != 0);
        if (satisfied[s] && s < NUM_PORTS && want[s] >= 16) begin
          satisfied[s] = 1'b0;
          wanting_priced++;
        end
        cost_total += cost[s];
        if (active_hist[(n-3)%HIST][s]) weight_sum += weight_of(price_cfg, s);
        if (!satisfied[s]) begin
          cost_free += cost[s];
          if (active_hist[(n-3)%HIST][s]) weight_free += weight_of(price_cfg, s);
        end
      end
      // new weights, and a source active again after a long inactive period, drop a positive
      // level and keep a negative one
      weights_changed = 1'b0;
      for (int s = 0; s < NUM_SRC; s++)
        if (n >= 4 && weight_of(price_cfg, s) != weight_of(cfg_hist[(n-3)%HIST], s)) weights_changed = 1'b1;
      if (weights_changed) level_zeroings++;
      for (int s = 0; s < NUM_SRC; s++) begin
        longint base;
        base = level[s];
        if (weights_changed && base > 0) base = 0;
        else if (active_hist[(n-3)%HIST][s] && idle_run[s] >= IDLE_RETURN && base > 0) begin
          base = 0;
          credit_drops++;
        end
        if (satisfied[s]) begin
          sum = base - cost[s] * weight_sum;
          if (active_hist[(n-3)%HIST][s]) sum += weight_of(price_cfg, s) * cost_total;
        end else begin
          sum = base - cost[s] * weight_free;
          if (active_hist[(n-3)%HIST][s]) sum += weight_of(price_cfg, s) * cost_free;
        end
        if (sum > LEVEL_CEIL) sum = LEVEL_CEIL;
        if (sum < LEVEL_MIN) sum = LEVEL_MIN;
        level[s] = sum;
        if (active_hist[(n-3)%HIST][s]) idle_run[s] = 0;
        else if (idle_run[s] < IDLE_RETURN) idle_run[s]++;
      end
    end

    // hammer levels: refill in every 64th cycle, charge, then clamp
    refill = ((n % 64) == 63) ? int'(now_cfg.qos.hammer_refill) : 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      sum = longint'(hammer[p]) + refill - hammer_charge[p];
      if (sum < -longint'(now_cfg.qos.hammer_budget)) sum = -longint'(now_cfg.qos.hammer_budget);
      if (sum > longint'(now_cfg.qos.hammer_budget)) sum = now_cfg.qos.hammer_budget;
      hammer[p] = int'(sum);
    end
  endtask

  // the levels behind the registered flags, read from the design for comparison only
  always @(posedge clk) dut_level_prev <= u_dut.u_bucket.level_q;

  task automatic check_cycle();
    bit el[NUM_QUEUES][NUM_SRC];
    bit present[T_ESCALATED+1];
    int best;
    int grants;
    int gq;
    int gs;
    int tiers_present;
    bit lower_present;
    bit any_valid;
    bit all_zero;
    bit admitted_port[NUM_SC][NUM_PORTS];
    qs_line_req_t req;

    cfg_hist[n%HIST] = cfg;

    // registered outputs
    if (qa_reg_idle !== exp_idle) $fatal(1, "cycle %0d: qa_reg_idle %0d, expected %0d", n, qa_reg_idle, exp_idle);
    for (int s = 0; s < NUM_SRC; s++) begin
      if (longint'($signed(dut_level_prev[s])) != flag_level[s])
        $fatal(1, "cycle %0d: share level[%0d] %0d, model %0d", n, s, $signed(dut_level_prev[s]), flag_level[s]);
      levels_checked++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (qa_reg_in_profile[p] !== in_profile[p])
        $fatal(1, "cycle %0d: in_profile[%0d] %0d, model %0d (level %0d)", n, p, qa_reg_in_profile[p], in_profile[p], level[p]);
      if (qa_reg_throttled[p] !== throttled[p])
        $fatal(1, "cycle %0d: throttled[%0d] %0d, model %0d (hammer %0d)", n, p, qa_reg_throttled[p], throttled[p], hammer[p]);
      if (!in_profile[p]) out_of_profile_cycles[p]++;
      if (throttled[p]) throttled_cycles[p]++;
    end

    any_valid = 1'b0;
    all_zero = 1'b1;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (qa_sc_insert_valid[sc] !== exp_insert_valid[sc]) $fatal(1, "cycle %0d sc %0d: insert valid wrong", n, sc);
      if (exp_insert_valid[sc] && qa_sc_insert[sc] !== exp_insert[sc])
        $fatal(1, "cycle %0d sc %0d: insert %h, expected %h", n, sc, qa_sc_insert[sc], exp_insert[sc]);
      if (exp_insert_valid[sc]) begin
        if (exp_insert[sc].urgent) urgent_inserts++;
        queued[sc].push_back('{src: int'(exp_insert[sc].src), is_write: exp_insert[sc].is_write,
                               ready_at: n + 1, hammer: 1'b0, bank: 0});
        if (bank_time != 0 && !one_bank[exp_insert[sc].src]) queued[sc][$].bank = $urandom_range(0, NUM_BANKS - 1);
      end
      for (int p = 0; p < NUM_PORTS; p++) admitted_port[sc][p] = 1'b0;
    end

    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int t = 0; t <= T_ESCALATED; t++) present[t] = 1'b0;
      grants = 0;
      gq = 0;
      gs = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          el[q][s] = eligible_at(sc, q, s);
          if (in_valid(sc, q, s)) any_valid = 1'b1;
          if (el[q][s]) present[tier_at(sc, q, s)] = 1'b1;
          if (open_at(sc, q, s) && !el[q][s]) throttle_blocked++;
          if (in_valid(sc, q, s) && !open_at(sc, q, s) && !in_profile[s] && occ[sc][q][s] >= reserve_seen[q][s]
              && shared_used(sc, q) < shared_size(q) && total(sc, q) < depth[q] && n >= 1 && !sc_qa_hold[sc]
              && !(hold_seen && s != int'(SRC_RAS)))
            limit_refusals++;
          if (in_ready(sc, q, s)) begin
            if (!in_valid(sc, q, s)) $fatal(1, "cycle %0d sc %0d: ready without valid (q %0d src %0d)", n, sc, q, s);
            if (!el[q][s]) $fatal(1, "cycle %0d sc %0d: q %0d src %0d admitted while not eligible", n, sc, q, s);
            grants++;
            gq = q;
            gs = s;
          end
          if (in_valid(sc, q, s) && n >= 1 && occ[sc][q][s] < reserve_seen[q][s] && !open_at(sc, q, s)
              && !sc_qa_hold[sc] && !(hold_seen && s != int'(SRC_RAS)) && total(sc, q) < depth[q])
            $fatal(1, "cycle %0d sc %0d: q %0d src %0d refused within its reserve", n, sc, q, s);
        end
      end
      best = -1;
      tiers_present = 0;
      for (int t = 0; t <= T_ESCALATED; t++) begin
        if (present[t]) begin
          best = t;
          tiers_present++;
        end
      end
      if (grants > 1) $fatal(1, "cycle %0d sc %0d: %0d grants", n, sc, grants);
      if (best >= 0 && grants == 0) $fatal(1, "cycle %0d sc %0d: eligible requests but no grant", n, sc);
      if (grants == 1 && tier_at(sc, gq, gs) != best)
        $fatal(1, "cycle %0d sc %0d: granted q %0d src %0d in tier %0d, best tier %0d", n, sc, gq, gs, tier_at(sc, gq, gs), best);
      if (grants == 1 && tiers_present > 1) begin
        if (best == T_ESCALATED) decided_by_escalation++;
        else if (best >= T_SCRUB && (present[T_HIGH] + present[T_NORMAL] + present[T_LOW] + present[T_SCRUB]) > 1)
          decided_by_class++;
        else if (best >= T_SCRUB) decided_by_profile++;
        else decided_by_level++;
      end
      if (grants == 1 && shared_used(sc, gq) >= shared_size(gq) - ESC_HEADROOM) reserve_only_cycles++;

      // round robin inside the best tier
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (!el[q][s] || tier_at(sc, q, s) != best || in_ready(sc, q, s)) begin
            passed_over[sc][q*NUM_SRC+s] = 0;
          end else begin
            passed_over[sc][q*NUM_SRC+s]++;
            if (passed_over[sc][q*NUM_SRC+s] >= NUM_REQ)
              $fatal(1, "cycle %0d sc %0d: q %0d src %0d passed over %0d times in its tier", n, sc, q, s, passed_over[sc][q*NUM_SRC+s]);
          end
        end
      end

      // expected insert and occupancy
      exp_insert_valid[sc] = (grants == 1);
      if (grants == 1) begin
        req = in_req(sc, gq, gs);
        req.is_write = (gq == 1);
        req.src = SRC_W'(gs);
        req.urgent = req_escalated(sc, gq, gs);
        req.cls = (gs == int'(SRC_RAS)) ? CLS_SCRUB : cfg.qos.port[gs].cls;
        exp_insert[sc] = req;
        admitted[gs]++;
        admissions++;
        if (wait_count[sc][gq][gs] > max_admit_wait[gs]) max_admit_wait[gs] = wait_count[sc][gq][gs];
        if (gs < NUM_PORTS) admitted_port[sc][gs] = 1'b1;
      end
      if (best >= 0) busy_sc_cycles++;
    end

    // throttled ports keep their spacing
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (admitted_port[0][p] || admitted_port[1][p]) begin
        if (throttled[p] && admitted_port[0][p] && admitted_port[1][p])
          $fatal(1, "cycle %0d: throttled port %0d admitted in both subchannels", n, p);
        if (throttled[p] && cfg_hist[(n+HIST-1)%HIST].qos.throttle_interval > 1 &&
            n - last_admit[p] < longint'(cfg_hist[(n+HIST-1)%HIST].qos.throttle_interval))
          $fatal(1, "cycle %0d: throttled port %0d admitted %0d cycles after the last", n, p, n - last_admit[p]);
        last_admit[p] = n;
      end
    end

    // active sources of this cycle, from valids and the held counts at its start
    for (int s = 0; s < NUM_SRC; s++) begin
      active_hist[n%HIST][s] = 1'b0;
      refused_hist[n%HIST][s] = 1'b0;
      for (int sc = 0; sc < NUM_SC; sc++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (in_valid(sc, q, s) || occ[sc][q][s] != 0) active_hist[n%HIST][s] = 1'b1;
          if (in_valid(sc, q, s) && !in_ready(sc, q, s) && !(q == 0 && slow(sc, s))) refused_hist[n%HIST][s] = 1'b1;
          if (q == 0 && in_valid(sc, q, s) && at_limit(sc, s)) rd_limit_holds++;
        end
      end
    end
    service_hist[n%HIST] = sc_qa_service;

    // a port whose axi transfer waits while none of its lines is admitted is short of its limit
    for (int p = 0; p < NUM_PORTS; p++) begin
      short_hist[n%HIST][p] = ((axi_qa_arvalid[p] && !hp_qa_arready[p]) || (axi_qa_awvalid[p] && !hp_qa_awready[p]) ||
                               (axi_qa_wvalid[p] && !hp_qa_wready[p])) && !admitted_port[0][p] && !admitted_port[1][p] &&
                              !port_slow(p);
    end

    // admission wait and escalation seen next cycle
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (in_valid(sc, q, s) && !in_ready(sc, q, s)) begin
            if (wait_count[sc][q][s] < WAIT_MAX) wait_count[sc][q][s]++;
          end else begin
            wait_count[sc][q][s] = 0;
          end
          escalated[sc][q][s] = (wait_count[sc][q][s] >= int'(cfg.sched.esc_age));
        end
      end
    end

    // throttle gap and subchannel turn
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (admitted_port[0][p] || admitted_port[1][p]) begin
        gap[p] = (cfg.qos.throttle_interval == 0) ? 0 : int'(cfg.qos.throttle_interval) - 1;
      end else if (gap[p] != 0) begin
        gap[p]--;
      end
      if (admitted_port[0][p] && !admitted_port[1][p]) turn_sc[p] = 1;
      else if (admitted_port[1][p] && !admitted_port[0][p]) turn_sc[p] = 0;
    end

    // occupancy after this cycle's inserts and retire reports
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (exp_insert_valid[sc]) occ[sc][exp_insert[sc].is_write][exp_insert[sc].src]++;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (occ[sc][0][s] < int'(sc_qa_retire[sc].rd_count[s]) || occ[sc][1][s] < int'(sc_qa_retire[sc].wr_count[s]))
          $fatal(1, "testbench retired more than it held");
        occ[sc][0][s] -= sc_qa_retire[sc].rd_count[s];
        occ[sc][1][s] -= sc_qa_retire[sc].wr_count[s];
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (total(sc, q) > depth[q]) $fatal(1, "cycle %0d sc %0d: queue %0d overfilled", n, sc, q);
        if (total(sc, q) != 0) all_zero = 1'b0;
      end
      // reads retired in the current and the last window, and the limit seen next cycle
      for (int s = 0; s < NUM_SRC; s++) begin
        int sum;
        if (occ[sc][0][s] > max_rd_held[s]) max_rd_held[s] = occ[sc][0][s];
        sum = turnover[sc][s] + int'(sc_qa_retire[sc].rd_count[s]);
        if (sum > TURNOVER_MAX) sum = TURNOVER_MAX;
        if ((n % TURNOVER_WINDOW) == TURNOVER_WINDOW - 1) begin
          turnover_last[sc][s] = sum;
          turnover[sc][s] = 0;
        end else begin
          turnover[sc][s] = sum;
        end
        slow_level[sc][s] = TURNOVER_FLOOR +
            ((turnover[sc][s] > turnover_last[sc][s]) ? turnover[sc][s] : turnover_last[sc][s]);
        rd_limit[sc][s] = reserve_of(cfg, 0, s) + slow_level[sc][s];
      end
    end
    exp_idle = !any_valid && all_zero;

    // settings registered for next cycle
    hold_seen = cfg.hold;
    for (int q = 0; q < NUM_QUEUES; q++) for (int s = 0; s < NUM_SRC; s++) reserve_seen[q][s] = reserve_of(cfg, q, s);

    advance_buckets();

    for (int s = 0; s < NUM_SRC; s++) begin
      if (sc_qa_service[0].cas_valid && int'(sc_qa_service[0].cas_src) == s) served[s]++;
      if (sc_qa_service[1].cas_valid && int'(sc_qa_service[1].cas_src) == s) served[s]++;
    end
  endtask

  function automatic qs_line_req_t random_req();
    qs_line_req_t req;
    req = qs_line_req_t'({$urandom(), $urandom()});
    req.urgent = ($urandom_range(0, 99) < urgent_percent);
    return req;
  endfunction

  function automatic bit slow_any();
    if (bank_time != 0) return 1'b1;
    for (int s = 0; s < NUM_SRC; s++) if (slow_every[s] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // a random entry among those that may leave, or -1
  function automatic int slow_pick(int sc);
    int candidates[$];
    for (int i = 0; i < queued[sc].size(); i++) begin
      int s;
      s = queued[sc][i].src;
      if (queued[sc][i].ready_at > n) continue;
      if (slow_every[s] != 0 && n - slow_served[sc][s] < slow_every[s]) continue;
      if (bank_time != 0 && bank_free_at[sc][queued[sc][i].bank] > n) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  // service model: each cycle a subchannel may serve one queued entry, which
  // charges one burst and retires it in the same report
  task automatic drive_inputs();
    qs_retire_t [NUM_SC-1:0] retire;
    qs_service_t [NUM_SC-1:0] service;
    int pick;
    entry_t e;

    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        while (returns[sc][s].size() != 0 && returns[sc][s][0] <= n) begin
          void'(returns[sc][s].pop_front());
          outstanding[sc][s]--;
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (in_valid(sc, q, s) && !in_ready(sc, q, s)) continue;
          if (q == 0 && line_limit[s] != 0) begin
            if (outstanding[sc][s] < line_limit[s]) begin
              outstanding[sc][s]++;
              if (s == int'(SRC_RAS)) begin
                ras_qa_rd_valid[sc] <= 1'b1;
                ras_qa_rd_req[sc] <= random_req();
              end else begin
                hp_qa_rd_valid[s][sc] <= 1'b1;
                hp_qa_rd_req[s][sc] <= random_req();
              end
            end else if (s == int'(SRC_RAS)) begin
              ras_qa_rd_valid[sc] <= 1'b0;
            end else begin
              hp_qa_rd_valid[s][sc] <= 1'b0;
            end
          end else if ($urandom_range(0, 99) < request_percent[sc][q][s]) begin
            if (s == int'(SRC_RAS) && q == 0) begin
              ras_qa_rd_valid[sc] <= 1'b1;
              ras_qa_rd_req[sc] <= random_req();
            end else if (s == int'(SRC_RAS)) begin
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
            if (s == int'(SRC_RAS) && q == 0) ras_qa_rd_valid[sc] <= 1'b0;
            else if (s == int'(SRC_RAS)) ras_qa_wr_valid[sc] <= 1'b0;
            else if (q == 0) hp_qa_rd_valid[s][sc] <= 1'b0;
            else hp_qa_wr_valid[s][sc] <= 1'b0;
          end
        end
      end

      retire[sc] = '0;
      service[sc] = '0;
      if (queued[sc].size() != 0 && $urandom_range(0, 99) < serve_percent) begin
        pick = serve_oldest ? 0 : $urandom_range(0, queued[sc].size() - 1);
        if (slow_any()) pick = slow_pick(sc);
        if (pick >= 0) e = queued[sc][pick];
        if (pick >= 0 && e.ready_at <= n) begin
          if (slow_every[e.src] != 0) slow_served[sc][e.src] = n;
          if (bank_time != 0) bank_free_at[sc][e.bank] = n + bank_time;
          queued[sc].delete(pick);
          if (!e.is_write && line_limit[e.src] != 0) returns[sc][e.src].push_back(n + return_delay);
          service[sc].cas_valid = 1'b1;
          service[sc].cas_src = SRC_W'(e.src);
          if ($urandom_range(0, 99) < act_percent[e.src]) begin
            service[sc].act_valid = 1'b1;
            service[sc].act_src = SRC_W'(e.src);
            if ($urandom_range(0, 99) < new_row_percent[e.src]) begin
              service[sc].new_row_valid = 1'b1;
              service[sc].new_row_src = SRC_W'(e.src);
            end
          end
          if (rfm_every[e.src] != 0 && ++rfm_count[e.src] >= rfm_every[e.src]) begin
            rfm_count[e.src] = 0;
            service[sc].rfm_valid = 1'b1;
            service[sc].rfm_cycles[e.src] = RFM_COST_W'(rfm_cycles);
            if (rfm_share_src >= 0 && rfm_share_src != e.src) begin
              int share;
              share = rfm_cycles * rfm_share_percent / 100;
              service[sc].rfm_cycles[e.src] = RFM_COST_W'(rfm_cycles - share);
              service[sc].rfm_cycles[rfm_share_src] = RFM_COST_W'(share);
            end
          end
          if (e.is_write) retire[sc].wr_count[e.src] = 2'd1;
          else retire[sc].rd_count[e.src] = 2'd1;
        end
      end
      // a second entry may leave without a burst, as a forwarded read does
      if (queued[sc].size() != 0 && $urandom_range(0, 99) < second_retire_percent) begin
        e = queued[sc][0];
        if (e.ready_at <= n && int'(retire[sc].rd_count[e.src]) + int'(retire[sc].wr_count[e.src]) < 2) begin
          void'(queued[sc].pop_front());
          if (!e.is_write && line_limit[e.src] != 0) returns[sc][e.src].push_back(n + return_delay);
          if (e.is_write) retire[sc].wr_count[e.src] += 2'd1;
          else retire[sc].rd_count[e.src] += 2'd1;
        end
      end
      if (random_reports) begin
        if ($urandom_range(0, 9) == 0) begin
          service[sc].act_valid = 1'b1;
          service[sc].act_src = SRC_W'($urandom_range(0, 7));
        end
        if ($urandom_range(0, 9) == 0) begin
          service[sc].new_row_valid = 1'b1;
          service[sc].new_row_src = SRC_W'($urandom_range(0, 7));
        end
        if ($urandom_range(0, 19) == 0) begin
          service[sc].turn_valid = 1'b1;
          service[sc].turn_srcs = NUM_SRC'($urandom());
          service[sc].turn_cycles = TURN_COST_W'($urandom());
        end
        // a random bill goes to one source, or to sources 5 to 7, which pay nothing, and in the
        // split runs to every source, with parts and a zero mask taken from the same two draws
        if ($urandom_range(0, 99) == 0) begin
          int src_draw;
          logic [31:0] part_draw;
          src_draw = $urandom_range(0, 7);
          part_draw = $urandom();
          service[sc].rfm_valid = 1'b1;
          if (split_random) begin
            for (int s = 0; s < NUM_SRC; s++) begin
              logic [7:0] part;
              part = (s == 4) ? 8'(src_draw * 37) : part_draw[8*s+:8];
              service[sc].rfm_cycles[s] = part_draw[(3*s+src_draw)%32] ? '0 : part;
            end
          end else if (src_draw < NUM_SRC) begin
            service[sc].rfm_cycles[src_draw] = RFM_COST_W'(part_draw);
          end
        end
        if ($urandom_range(0, 99) == 0) begin
          service[sc].cas_valid = 1'b1;
          service[sc].cas_src = SRC_W'($urandom_range(5, 7));
        end
      end
      if ($urandom_range(0, 999) < hold_percent * 10) sc_qa_hold[sc] <= !sc_qa_hold[sc];
    end
    sc_qa_retire <= retire;
    sc_qa_service <= service;

    // axi channels: a wait on one channel at random
    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned draw;
      bit wait_now;
      bit [2:0] valids;
      bit [2:0] readies;
      draw = axi_draw() % 100;
      wait_now = draw < axi_wait_percent[p];
      valids = 3'(axi_draw());
      readies = valids | 3'(axi_draw());
      if (wait_now) begin
        int k;
        k = int'(axi_draw() % 3);
        valids[k] = 1'b1;
        readies[k] = 1'b0;
      end
      axi_qa_arvalid[p] <= valids[0];
      hp_qa_arready[p] <= readies[0];
      axi_qa_awvalid[p] <= valids[1];
      hp_qa_awready[p] <= readies[1];
      axi_qa_wvalid[p] <= valids[2];
      hp_qa_wready[p] <= readies[2];
    end
    if ($urandom_range(0, 999) < hold_percent * 5) cfg.hold <= !cfg.hold;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (!rst_n && cycle > 1) begin
      // nothing is admitted in reset, and the status outputs hold their reset values
      if (hp_qa_rd_ready !== '0 || hp_qa_wr_ready !== '0 || ras_qa_rd_ready !== '0 || ras_qa_wr_ready !== '0)
        $fatal(1, "ready in reset");
      if (qa_sc_insert_valid !== '0 || qa_reg_idle !== 1'b0 || qa_reg_throttled !== '0 || qa_reg_in_profile !== '1)
        $fatal(1, "status outputs not at reset values in reset");
    end else if (rst_n && !in_reset) begin
      if (reseed_driver) begin
        process::self().srandom(seed * 32'd1000 + resets + 32'd500);
        reseed_driver = 1'b0;
      end
      check_cycle();
      drive_inputs();
      n++;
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
    axi_qa_arvalid <= '0;
    hp_qa_arready <= '0;
    axi_qa_awvalid <= '0;
    hp_qa_awready <= '0;
    axi_qa_wvalid <= '0;
    hp_qa_wready <= '0;
  endtask

  task automatic default_knobs();
    for (int sc = 0; sc < NUM_SC; sc++)
      for (int q = 0; q < NUM_QUEUES; q++) for (int s = 0; s < NUM_SRC; s++) request_percent[sc][q][s] = 0;
    for (int s = 0; s < NUM_SRC; s++) begin
      act_percent[s] = 0;
      new_row_percent[s] = 100;
      rfm_every[s] = 0;
    end
    rfm_cycles = 0;
    rfm_share_src = -1;
    rfm_share_percent = 0;
    serve_percent = 100;
    random_reports = 1'b0;
    urgent_percent = 0;
    hold_percent = 0;
    second_retire_percent = 0;
    for (int s = 0; s < NUM_SRC; s++) line_limit[s] = 0;
    return_delay = 0;
    serve_oldest = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) axi_wait_percent[p] = 0;
    for (int s = 0; s < NUM_SRC; s++) begin
      slow_every[s] = 0;
      one_bank[s] = 1'b0;
    end
    bank_time = 0;
  endtask

  function automatic qs_cfg_t base_cfg();
    qs_cfg_t c;
    c = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      c.qos.port[p].weight = 4'd1;
      c.qos.port[p].cls = CLS_NORMAL;
      c.qos.port[p].rsv_rd = 5'd4;
      c.qos.port[p].rsv_wr = 5'd4;
    end
    c.qos.ras_rsv_rd = 5'd2;
    c.qos.ras_rsv_wr = 5'd2;
    c.qos.scrub_weight = 4'd1;
    c.qos.act_cost = 8'd2;
    c.qos.hammer_budget = 16'd0;
    c.qos.hammer_refill = 8'd16;
    c.qos.throttle_interval = 16'd16;
    c.sched.esc_age = 16'hffff;
    return c;
  endfunction

  function automatic qs_cfg_t random_cfg();
    qs_cfg_t c;
    int budget;
    int r;
    c = base_cfg();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      budget = depth[q] - $urandom_range(1, 8);
      for (int s = 0; s < NUM_SRC; s++) begin
        r = $urandom_range(0, 31);
        if ($urandom_range(0, 3) == 0) r = 0;
        if (r > budget) r = budget;
        budget -= r;
        if (s == int'(SRC_RAS) && q == 0) c.qos.ras_rsv_rd = 5'(r);
        else if (s == int'(SRC_RAS)) c.qos.ras_rsv_wr = 5'(r);
        else if (q == 0) c.qos.port[s].rsv_rd = 5'(r);
        else c.qos.port[s].rsv_wr = 5'(r);
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      c.qos.port[p].cls = qs_class_e'($urandom_range(0, 3));
      c.qos.port[p].weight = 4'($urandom());
    end
    c.qos.scrub_weight = 4'($urandom());
    c.qos.act_cost = 8'($urandom());
    c.qos.hammer_budget = ($urandom_range(0, 3) == 0) ? 16'd0 : 16'($urandom_range(1, 2000));
    c.qos.hammer_refill = 8'($urandom());
    c.qos.throttle_interval = 16'($urandom_range(0, 40));
    c.sched.esc_age = ($urandom_range(0, 3) == 0) ? 16'($urandom()) : 16'($urandom_range(0, 300));
    return c;
  endfunction

  // reset at a negedge, optionally in the middle of traffic
  // each reset starts both random streams afresh from the seed and the reset count, so the
  // stimulus of a test does not depend on how the design behaved in the tests before it
  int unsigned resets;
  bit reseed_driver;

  task automatic do_reset(qs_cfg_t c);
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    process::self().srandom(seed * 32'd1000 + resets);
    reseed_driver = 1'b1;
    idle_inputs();
    cfg = c;
    repeat ($urandom_range(1, 4)) @(negedge clk);
    model_reset();
    n = 0;
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic saturate_reads(int p, int percent);
    for (int sc = 0; sc < NUM_SC; sc++) request_percent[sc][0][p] = percent;
  endtask

  function automatic real fraction(int p, int weights[NUM_PORTS]);
    longint all = 0;
    for (int s = 0; s < NUM_PORTS; s++) all += served[s];
    return (all == 0) ? 0.0 : real'(served[p]) / real'(all);
  endfunction

  // delivered shares against the weights, each within 5% of its share
  task automatic check_shares(string name, int weights[NUM_PORTS]);
    int sum = 0;
    real want;
    real got;
    for (int p = 0; p < NUM_PORTS; p++) sum += weights[p];
    for (int p = 0; p < NUM_PORTS; p++) begin
      want = real'(weights[p]) / real'(sum);
      got = fraction(p, weights);
      $display("%s: port %0d served %0d, share %.4f, configured %.4f", name, p, served[p], got, want);
      if (got < want * 0.95 || got > want * 1.05) $fatal(1, "%s: port %0d share %.4f outside 5%% of %.4f", name, p, got, want);
    end
  endtask

  // random settings, traffic, reports, holds and resets in mid-traffic
  task automatic test_random(int epochs, int cycles);
    for (int epoch = 0; epoch < epochs; epoch++) begin
      default_knobs();
      for (int sc = 0; sc < NUM_SC; sc++)
        for (int q = 0; q < NUM_QUEUES; q++)
          for (int s = 0; s < NUM_SRC; s++)
            request_percent[sc][q][s] = ($urandom_range(0, 3) == 0) ? 100 : $urandom_range(0, 60);
      serve_percent = $urandom_range(40, 100);
      for (int s = 0; s < NUM_SRC; s++) act_percent[s] = $urandom_range(0, 100);
      rfm_every[0] = $urandom_range(0, 20);
      rfm_cycles = $urandom_range(0, 255);
      // the share comes from the rfm settings without a draw of its own, so the runs before the
      // split ones keep their random stream
      rfm_share_src = (!split_random || rfm_cycles % 3 == 0) ? -1 : rfm_cycles % NUM_SRC;
      rfm_share_percent = (rfm_cycles * 7) % 101;
      random_reports = 1'b1;
      urgent_percent = $urandom_range(0, 2);
      hold_percent = $urandom_range(0, 1) * 3;
      second_retire_percent = $urandom_range(0, 20);
      for (int p = 0; p < NUM_PORTS; p++) axi_wait_percent[p] = (epoch % 2 == 0) ? 0 : (p + 1) * (epoch % 5) * 5;
      do_reset(random_cfg());
      repeat ($urandom_range(cycles / 2, cycles)) @(negedge clk);
      // settings written while traffic runs
      if (epoch % 2 == 1) begin
        cfg.qos.port[$urandom_range(0, 3)].weight <= 4'($urandom());
        cfg.qos.port[$urandom_range(0, 3)].cls <= qs_class_e'($urandom_range(1, 3));
        cfg.qos.act_cost <= 8'($urandom());
        cfg.qos.hammer_budget <= 16'($urandom_range(0, 600));
        cfg.sched.esc_age <= 16'($urandom_range(0, 200));
        repeat (cycles / 2) @(negedge clk);
      end
    end
    if (decided_by_level == 0 || decided_by_profile == 0 || decided_by_class == 0 || decided_by_escalation == 0)
      $fatal(1, "random traffic missed a decision kind: level %0d profile %0d class %0d escalation %0d",
             decided_by_level, decided_by_profile, decided_by_class, decided_by_escalation);
  endtask

  // weights 4:2:1:1 with every port saturating, then changed at run time
  task automatic test_shares();
    int weights[NUM_PORTS];
    qs_cfg_t c;
    default_knobs();
    for (int p = 0; p < NUM_PORTS; p++) saturate_reads(p, 100);
    c = base_cfg();
    weights = '{4, 2, 1, 1};
    for (int p = 0; p < NUM_PORTS; p++) c.qos.port[p].weight = 4'(weights[p]);
    do_reset(c);
    repeat (20000) @(negedge clk);
    clear_measurements();
    repeat (100000) @(negedge clk);
    check_shares("shares 4:2:1:1", weights);

    weights = '{1, 1, 2, 4};
    for (int p = 0; p < NUM_PORTS; p++) cfg.qos.port[p].weight = 4'(weights[p]);
    repeat (20000) @(negedge clk);
    clear_measurements();
    repeat (100000) @(negedge clk);
    check_shares("shares after a change to 1:1:2:4", weights);
  endtask

  // a port idle for a long time returns with no credit beyond its share
  task automatic test_idle_return();
    int weights[NUM_PORTS];
    qs_cfg_t c;
    longint first_bursts;
    default_knobs();
    for (int p = 0; p < NUM_PORTS; p++) saturate_reads(p, 100);
    c = base_cfg();
    weights = '{4, 2, 1, 1};
    for (int p = 0; p < NUM_PORTS; p++) c.qos.port[p].weight = 4'(weights[p]);
    do_reset(c);
    repeat (20000) @(negedge clk);
    saturate_reads(0, 0);
    repeat (360000) @(negedge clk);
    saturate_reads(0, 100);
    clear_measurements();
    repeat (2000) @(negedge clk);
    first_bursts = served[0];
    $display("idle return: port 0 served %0d of the first 4000 bursts after its return", first_bursts);
    repeat (48000) @(negedge clk);
    check_shares("shares from the return of an idle port", weights);
  endtask

  // ports that keep a bounded number of lines outstanding, as a reorder buffer
  // does, served oldest first: the share of a port follows its share of the
  // queue, so the others must be kept from filling it
  task automatic test_closed_loop();
    int weights[NUM_PORTS];
    qs_cfg_t c;
    default_knobs();
    c = base_cfg();
    weights = '{4, 2, 1, 1};
    for (int p = 0; p < NUM_PORTS; p++) begin
      c.qos.port[p].weight = 4'(weights[p]);
      line_limit[p] = 48;
    end
    return_delay = 30;
    serve_oldest = 1'b1;
    serve_percent = 90;
    do_reset(c);
    repeat (20000) @(negedge clk);
    clear_measurements();
    repeat (60000) @(negedge clk);
    check_shares("closed-loop shares 4:2:1:1", weights);

    // port 0 goes idle, and the others share by 2:1:1
    line_limit[0] = 0;
    weights = '{0, 2, 1, 1};
    repeat (20000) @(negedge clk);
    clear_measurements();
    repeat (60000) @(negedge clk);
    check_shares("closed-loop shares 0:2:1:1", weights);

  endtask

  // classes in profile, and a high-class port that exceeds its share
  task automatic test_classes();
    qs_cfg_t c;
    default_knobs();
    c = base_cfg();
    c.qos.port[0].cls = CLS_HIGH;
    c.qos.port[0].weight = 4'd4;
    c.qos.port[1].cls = CLS_NORMAL;
    c.qos.port[2].cls = CLS_LOW;
    c.qos.port[3].cls = CLS_LOW;
    saturate_reads(0, 10);
    for (int p = 1; p < NUM_PORTS; p++) saturate_reads(p, 100);
    do_reset(c);
    repeat (20000) @(negedge clk);
    clear_measurements();
    repeat (40000) @(negedge clk);
    $display("classes: light high-class port waited at most %0d cycles at admission", max_admit_wait[0]);
    if (max_admit_wait[0] > 2) $fatal(1, "classes: in-profile high-class port waited %0d cycles", max_admit_wait[0]);

    // the high-class port now saturates and falls out of profile
    saturate_reads(0, 100);
    repeat (20000) @(negedge clk);
    clear_measurements();
    repeat (60000) @(negedge clk);
    if (out_of_profile_cycles[0] == 0) $fatal(1, "classes: saturating high-class port never left its profile");
    check_shares("shares of a saturating high-class port", '{4, 1, 1, 1});
  endtask

  // out of profile work is still admitted when nothing in profile waits
  task automatic test_work_conserving();
    qs_cfg_t c;
    default_knobs();
    c = base_cfg();
    c.qos.port[0].weight = 4'd1;
    c.qos.port[1].weight = 4'd15;
    c.qos.port[2].weight = 4'd0;
    saturate_reads(0, 100);
    saturate_reads(1, 3);
    do_reset(c);
    repeat (10000) @(negedge clk);
    clear_measurements();
    repeat (40000) @(negedge clk);
    $display("work conserving: %0d admissions in %0d busy subchannel cycles, port 0 out of profile %0d cycles",
             admissions, busy_sc_cycles, out_of_profile_cycles[0]);
    if (out_of_profile_cycles[0] < 1000) $fatal(1, "work conserving: port 0 stayed in profile");
    if (served[0] < 40000 * 2 * 8 / 10) $fatal(1, "work conserving: port 0 served only %0d bursts", served[0]);

    // a port of weight zero alone gets the whole channel
    saturate_reads(0, 0);
    saturate_reads(1, 0);
    saturate_reads(2, 100);
    repeat (2000) @(negedge clk);
    clear_measurements();
    repeat (20000) @(negedge clk);
    if (served[2] < 20000 * 2 * 95 / 100) $fatal(1, "work conserving: weight-zero port served only %0d bursts", served[2]);
  endtask

  // escalation overtakes profile and class
  task automatic test_escalation();
    qs_cfg_t c;
    int esc;
    default_knobs();
    c = base_cfg();
    esc = 64;
    c.sched.esc_age = 16'(esc);
    for (int p = 0; p < 3; p++) c.qos.port[p].cls = CLS_HIGH;
    c.qos.port[3].cls = CLS_LOW;
    c.qos.port[3].weight = 4'd0;
    for (int p = 0; p < NUM_PORTS; p++) saturate_reads(p, 100);
    second_retire_percent = 100;
    do_reset(c);
    urgent_inserts = 0;
    repeat (5000) @(negedge clk);
    clear_measurements();
    repeat (40000) @(negedge clk);
    $display("escalation: weight-zero low port waited at most %0d cycles with esc_age %0d, %0d urgent inserts",
             max_admit_wait[3], esc, urgent_inserts);
    if (max_admit_wait[3] > esc + NUM_REQ) $fatal(1, "escalation: port 3 waited %0d cycles", max_admit_wait[3]);
    if (max_admit_wait[3] < esc || urgent_inserts == 0 || admitted[3] == 0) $fatal(1, "escalation: nothing escalated");

    // the same with writes served at a third of the offered rate, so that the sources in profile
    // keep the shared write entries full and only the headroom is left to the escalated port
    default_knobs();
    c.qos.port[3].rsv_wr = 5'd0;
    for (int p = 0; p < NUM_PORTS; p++) for (int sc = 0; sc < NUM_SC; sc++) request_percent[sc][1][p] = 100;
    serve_percent = 30;
    do_reset(c);
    repeat (5000) @(negedge clk);
    clear_measurements();
    repeat (40000) @(negedge clk);
    $display("escalation: full write queue, port 3 waited at most %0d cycles with esc_age %0d, admitted %0d",
             max_admit_wait[3], esc, admitted[3]);
    if (max_admit_wait[3] > esc + NUM_REQ) $fatal(1, "escalation: port 3 waited %0d cycles at a full queue", max_admit_wait[3]);
    if (max_admit_wait[3] < esc || admitted[3] == 0) $fatal(1, "escalation: port 3 did not wait for escalation");
  endtask

  // two equal ports that ACT on every burst: one opens new rows, the other reopens its own. The
  // share buckets pay bursts only, so both get the same bursts, while both hammer buckets pay
  // every ACT
  task automatic test_new_row();
    qs_cfg_t c;
    real ratio;
    default_knobs();
    c = base_cfg();
    c.qos.act_cost = 8'd2;
    c.qos.hammer_budget = 16'd4000;
    c.qos.hammer_refill = 8'd255;
    saturate_reads(0, 100);
    saturate_reads(1, 100);
    act_percent[0] = 100;
    act_percent[1] = 100;
    new_row_percent[0] = 100;
    new_row_percent[1] = 0;
    do_reset(c);
    repeat (5000) @(negedge clk);
    clear_measurements();
    repeat (40000) @(negedge clk);
    ratio = real'(served[1]) / real'(served[0]);
    $display("new row: port 0 (new rows) served %0d, port 1 (own row reopened) %0d, ratio %0.3f against 1", served[0],
             served[1], ratio);
    if (ratio < 0.95 || ratio > 1.05) $fatal(1, "new row: burst ratio %0.3f, not 1 within 5%%", ratio);
    if (hammer[0] > hammer[1] + 64 || hammer[1] > hammer[0] + 64)
      $fatal(1, "new row: hammer levels %0d and %0d differ, both pay every ACT", hammer[0], hammer[1]);
  endtask

  // a weight write drops every credit and keeps every debt
  task automatic test_weight_write();
    qs_cfg_t c;
    longint zeroings;
    longint debt;
    default_knobs();
    c = base_cfg();
    for (int p = 0; p < 3; p++) saturate_reads(p, 100);
    for (int sc = 0; sc < NUM_SC; sc++) request_percent[sc][0][3] = 5;
    rfm_every[1] = 1;
    rfm_cycles = 100;
    do_reset(c);
    wait_level(1, -8000, 1'b0, "weight write");
    wait_level(3, LEVEL_CEIL - 1, 1'b1, "weight write");
    zeroings = level_zeroings;
    rfm_every[1] = 0;
    repeat (8) @(negedge clk);
    debt = flag_level[1];
    cfg.qos.port[2].weight = 4'd3;
    repeat (6) @(negedge clk);
    $display("weight write: levels %0d %0d %0d %0d after the write, port 1 owed %0d before", flag_level[0],
             flag_level[1], flag_level[2], flag_level[3], debt);
    if (level_zeroings != zeroings + 1) $fatal(1, "weight write: %0d credit drops for one write", level_zeroings - zeroings);
    if (flag_level[1] < debt - 1024 || flag_level[1] > debt + 1024)
      $fatal(1, "weight write: port 1 level %0d, its debt was %0d", flag_level[1], debt);
    if (flag_level[3] > 64) $fatal(1, "weight write: port 3 kept credit %0d", flag_level[3]);
  endtask

  // weighted max-min: port 0 offers less than its share, so ports 1 and 2 divide the rest by
  // weight and carry no debt for it into the return of port 3
  task automatic test_surplus();
    qs_cfg_t c;
    int weights[NUM_PORTS];
    longint window;
    real expect_share[NUM_PORTS];
    real all;
    default_knobs();
    c = base_cfg();
    weights = '{4, 2, 1, 1};
    for (int p = 0; p < NUM_PORTS; p++) c.qos.port[p].weight = 4'(weights[p]);
    saturate_reads(0, 40);
    saturate_reads(1, 100);
    saturate_reads(2, 100);
    do_reset(c);
    repeat (20000) @(negedge clk);
    clear_measurements();
    repeat (40000) @(negedge clk);
    $display("surplus: port 3 idle, served %0d %0d %0d", served[0], served[1], served[2]);
    if (real'(served[0]) < 0.95 * 0.8 * 40000.0) $fatal(1, "surplus: port 0 served %0d, below what it offered", served[0]);
    if (real'(served[1]) < 1.9 * real'(served[2]) || real'(served[1]) > 2.1 * real'(served[2]))
      $fatal(1, "surplus: ports 1 and 2 served %0d and %0d, not 2:1 within 5%%", served[1], served[2]);
    for (int p = 1; p < 3; p++)
      if (flag_level[p] < -LEVEL_CEIL - 256) $fatal(1, "surplus: port %0d carries debt %0d", p, flag_level[p]);

    // port 0 stays below its share of 1.0 burst per cycle, so max-min gives 0.8 : 0.6 : 0.3 : 0.3
    saturate_reads(3, 100);
    repeat (1100) @(negedge clk);
    expect_share = '{0.4, 0.3, 0.15, 0.15};
    for (int k = 0; k < 2; k++) begin
      window = (k == 0) ? 4000 : 40000;
      clear_measurements();
      repeat (window) @(negedge clk);
      all = real'(served[0] + served[1] + served[2] + served[3]);
      $display("surplus: %0d cycles from %0d after the return, served %0d %0d %0d %0d", window, 1100 + k * 4000,
               served[0], served[1], served[2], served[3]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (real'(served[p]) < 0.95 * expect_share[p] * all || real'(served[p]) > 1.05 * expect_share[p] * all)
          $fatal(1, "surplus: port %0d served %0d of %0.0f, not %0.3f within 5%%", p, served[p], all, expect_share[p]);
      end
    end
  endtask

  // Port 0 of weight 4 reads one bank per subchannel, so each of its reads leaves only every nine
  // cycles, and its AXI transfers always wait. It receives what its banks give, holds no more reads
  // than its read limit, and the other three divide the rest 2:1:1 among themselves.
  task automatic test_slow_source();
    qs_cfg_t c;
    int weights[NUM_PORTS];
    real expect_share[NUM_PORTS];
    longint others;
    longint holds;
    int held_bound;
    default_knobs();
    c = base_cfg();
    weights = '{4, 2, 1, 1};
    expect_share = '{0.0, 0.5, 0.25, 0.25};
    for (int p = 0; p < NUM_PORTS; p++) begin
      c.qos.port[p].weight = 4'(weights[p]);
      saturate_reads(p, 100);
    end
    slow_every[0] = 9;
    axi_wait_percent[0] = 100;
    do_reset(c);
    repeat (20000) @(negedge clk);
    clear_measurements();
    holds = rd_limit_holds;
    repeat (60000) @(negedge clk);
    others = served[1] + served[2] + served[3];
    $display("slow source: served %0d %0d %0d %0d, port 0 held at most %0d reads, level %0d, held at its limit in %0d cycles",
             served[0], served[1], served[2], served[3], max_rd_held[0], flag_level[0], rd_limit_holds - holds);
    if (real'(served[0]) < 0.9 * 60000.0 * 2.0 / 9.0) $fatal(1, "slow source: port 0 served only %0d bursts", served[0]);
    for (int p = 1; p < NUM_PORTS; p++) begin
      real got;
      got = real'(served[p]) / real'(others);
      if (got < 0.95 * expect_share[p] || got > 1.05 * expect_share[p])
        $fatal(1, "slow source: port %0d served %0d of %0d, share %0.4f against %0.4f", p, served[p], others, got,
               expect_share[p]);
    end
    held_bound = 4 + TURNOVER_FLOOR + (TURNOVER_WINDOW + slow_every[0] - 1) / slow_every[0] + 1;
    if (max_rd_held[0] > held_bound) $fatal(1, "slow source: port 0 held %0d reads, bound %0d", max_rd_held[0], held_bound);
    if (rd_limit_holds == holds) $fatal(1, "slow source: port 0 never reached its read limit");
  endtask

  // Every read takes its bank for 18 cycles, and ports keep at most 64 reads per subchannel
  // outstanding, as a reorder buffer does. Ports 1 to 3 read random banks, first with port 0 idle,
  // then with port 0 reading bank 0 alone with its AXI transfers waiting. They must again divide
  // their bursts 2:1:1, and each must keep at least 90% of its bursts.
  task automatic test_one_bank(int one_bank_lines);
    qs_cfg_t c;
    int weights[NUM_PORTS];
    real expect_share[NUM_PORTS];
    longint base[NUM_PORTS];
    longint others;
    default_knobs();
    c = base_cfg();
    weights = '{4, 2, 1, 1};
    expect_share = '{0.0, 0.5, 0.25, 0.25};
    for (int p = 0; p < NUM_PORTS; p++) c.qos.port[p].weight = 4'(weights[p]);
    for (int p = 1; p < NUM_PORTS; p++) line_limit[p] = 64;
    c.sched.esc_age = 16'd256;
    return_delay = 20;
    bank_time = 18;
    one_bank[0] = 1'b1;
    do_reset(c);
    repeat (10000) @(negedge clk);
    clear_measurements();
    repeat (30000) @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) base[p] = served[p];
    $display("one bank: port 0 idle, served %0d %0d %0d %0d in 30000 cycles", served[0], served[1], served[2], served[3]);

    axi_wait_percent[0] = 100;
    line_limit[0] = one_bank_lines;
    repeat (10000) @(negedge clk);
    clear_measurements();
    repeat (30000) @(negedge clk);
    others = served[1] + served[2] + served[3];
    $display("one bank: port 0 on bank 0 with %0d lines outstanding, served %0d %0d %0d %0d, port 0 held at most %0d reads",
             one_bank_lines, served[0], served[1], served[2], served[3], max_rd_held[0]);
    if (served[0] == 0) $fatal(1, "one bank: port 0 served nothing");
    for (int p = 1; p < NUM_PORTS; p++) begin
      real got;
      got = real'(served[p]) / real'(others);
      if (got < 0.95 * expect_share[p] || got > 1.05 * expect_share[p])
        $fatal(1, "one bank: port %0d served %0d of %0d, share %0.4f against %0.4f", p, served[p], others, got,
               expect_share[p]);
      if (real'(served[p]) < 0.9 * real'(base[p]))
        $fatal(1, "one bank: port %0d kept %0d of %0d bursts", p, served[p], base[p]);
    end
  endtask

  task automatic wait_level(int s, longint bound, bit above, string name);
    for (int k = 0; k < 40000; k++) begin
      if (above ? (flag_level[s] > bound) : (flag_level[s] < bound)) return;
      @(negedge clk);
    end
    $fatal(1, "%s: level of source %0d stayed at %0d, bound %0d", name, s, flag_level[s], bound);
  endtask

  // a port that idles keeps its debt and drops its credit when it returns
  task automatic test_return_credit();
    qs_cfg_t c;
    longint debt;
    default_knobs();
    c = base_cfg();
    c.qos.port[0].weight = 4'd4;
    for (int p = 1; p < NUM_PORTS; p++) saturate_reads(p, 100);
    for (int sc = 0; sc < NUM_SC; sc++) request_percent[sc][0][0] = 5;
    do_reset(c);
    wait_level(0, LEVEL_CEIL - 1, 1'b1, "return");
    for (int sc = 0; sc < NUM_SC; sc++) request_percent[sc][0][0] = 0;
    repeat (300) @(negedge clk);
    if (flag_level[0] < LEVEL_CEIL - 64) $fatal(1, "return: port 0 lost its credit while idle (level %0d)", flag_level[0]);
    for (int sc = 0; sc < NUM_SC; sc++) request_percent[sc][0][0] = 100;
    repeat (8) @(negedge clk);
    $display("return: port 0 level %0d after a short idle gap", flag_level[0]);
    if (flag_level[0] < LEVEL_CEIL - 256) $fatal(1, "return: port 0 lost its credit after a short gap (level %0d)", flag_level[0]);
    for (int sc = 0; sc < NUM_SC; sc++) request_percent[sc][0][0] = 0;
    repeat (1400) @(negedge clk);
    if (flag_level[0] < LEVEL_CEIL - 64) $fatal(1, "return: port 0 lost its credit while idle (level %0d)", flag_level[0]);
    saturate_reads(0, 100);
    repeat (8) @(negedge clk);
    $display("return: port 0 level %0d after its return", flag_level[0]);
    if (flag_level[0] > 256) $fatal(1, "return: port 0 kept credit %0d", flag_level[0]);

    // debt survives an idle period
    saturate_reads(0, 0);
    rfm_every[1] = 1;
    rfm_cycles = 100;
    wait_level(1, -8000, 1'b0, "return");
    rfm_every[1] = 0;
    saturate_reads(1, 0);
    repeat (1400) @(negedge clk);
    debt = flag_level[1];
    if (debt > -4000) $fatal(1, "return: port 1 built no debt (level %0d)", debt);
    saturate_reads(1, 100);
    repeat (8) @(negedge clk);
    $display("return: port 1 level %0d after its return, %0d before", flag_level[1], debt);
    if (flag_level[1] < debt - 1024 || flag_level[1] > debt + 1024)
      $fatal(1, "return: port 1 level %0d, its debt was %0d", flag_level[1], debt);
  endtask

  // An rfm split between a busy port and a light one. Port 0 pays three quarters of every rfm and
  // port 3, which asks for little, the rest, so port 3 is priced with the others in every cycle
  // that bills it a part and its hammer bucket pays its parts. Port 2 makes as many ACTs as
  // port 3 and is billed nothing.
  task automatic test_rfm_split();
    qs_cfg_t c;
    int charged;
    default_knobs();
    c = base_cfg();
    c.qos.act_cost = 8'd1;
    c.qos.hammer_budget = 16'd20000;
    c.qos.hammer_refill = 8'd4;
    saturate_reads(0, 100);
    saturate_reads(1, 100);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      request_percent[sc][0][2] = 5;
      request_percent[sc][0][3] = 5;
    end
    act_percent[2] = 100;
    act_percent[3] = 100;
    rfm_every[0] = 16;
    rfm_cycles = 120;
    rfm_share_src = 3;
    rfm_share_percent = 25;
    do_reset(c);
    repeat (3000) @(negedge clk);
    clear_measurements();
    repeat (20000) @(negedge clk);
    charged = hammer[2] - hammer[3];
    $display("rfm split: served %0d %0d %0d %0d, hammer levels %0d %0d %0d %0d", served[0], served[1], served[2],
             served[3], hammer[0], hammer[1], hammer[2], hammer[3]);
    if (charged < 1000) $fatal(1, "rfm split: port 3 hammer level %0d not below port 2 level %0d", hammer[3], hammer[2]);
    if (hammer[1] < hammer[0] + 1000) $fatal(1, "rfm split: port 0 hammer level %0d not below port 1 level %0d", hammer[0], hammer[1]);
  endtask

  // a hammering port is throttled and recovers, and the others keep going
  task automatic test_hammer();
    qs_cfg_t c;
    longint rises;
    longint falls;
    default_knobs();
    c = base_cfg();
    c.qos.hammer_budget = 16'd300;
    c.qos.hammer_refill = 8'd16;
    c.qos.throttle_interval = 16'd32;
    c.qos.act_cost = 8'd2;
    for (int p = 0; p < NUM_PORTS; p++) saturate_reads(p, 100);
    act_percent[0] = 100;
    rfm_every[0] = 8;
    rfm_cycles = 200;
    for (int p = 1; p < NUM_PORTS; p++) act_percent[p] = 5;
    do_reset(c);
    rises = throttle_rises;
    repeat (5000) @(negedge clk);
    clear_measurements();
    repeat (20000) @(negedge clk);
    if (throttle_rises == rises || !qa_reg_throttled[0]) $fatal(1, "hammer: port 0 was not throttled");
    if (qa_reg_throttled[3:1] != '0) $fatal(1, "hammer: a quiet port was throttled");
    $display("hammer: port 0 admitted %0d lines in 20000 cycles, throttled for %0d, others %0d %0d %0d",
             admitted[0], throttled_cycles[0], admitted[1], admitted[2], admitted[3]);
    if (admitted[0] > 20000 * 2 / 4) $fatal(1, "hammer: hammering port admitted %0d lines, above its share", admitted[0]);
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (real'(served[p]) < 0.9 * real'(20000 * 2) / 4.0) $fatal(1, "hammer: port %0d served only %0d bursts", p, served[p]);
    end

    // the hammering stops and the bucket refills past a quarter
    act_percent[0] = 0;
    rfm_every[0] = 0;
    falls = throttle_falls;
    repeat (2000) @(negedge clk);
    if (throttle_falls == falls || qa_reg_throttled[0]) $fatal(1, "hammer: port 0 did not recover");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    axi_state = 32'h2545_f491 ^ (seed * 32'h9e37_79b9);
    if (axi_state == 0) axi_state = 1;
    depth[0] = RQ_DEPTH;
    depth[1] = WQ_DEPTH;
    cycle = 0;
    n = 0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    cfg = '0;
    decided_by_class = 0;
    decided_by_profile = 0;
    decided_by_level = 0;
    decided_by_escalation = 0;
    throttle_blocked = 0;
    throttle_rises = 0;
    throttle_falls = 0;
    urgent_inserts = 0;
    reserve_only_cycles = 0;
    limit_refusals = 0;
    rd_limit_holds = 0;
    level_zeroings = 0;
    credit_drops = 0;
    levels_checked = 0;
    split_random = 1'b0;
    default_knobs();
    idle_inputs();
    model_reset();
    clear_measurements();
    repeat (3) @(negedge clk);

    test_random(10, 20000);
    test_shares();
    test_idle_return();
    test_closed_loop();
    test_classes();
    test_work_conserving();
    test_escalation();
    test_hammer();
    test_new_row();
    test_weight_write();
    test_surplus();
    test_slow_source();
    test_one_bank(64);
    test_one_bank(20);
    test_return_credit();
    split_random = 1'b1;
    test_random(4, 20000);
    split_random = 1'b0;
    test_rfm_split();

    // drain to idle
    default_knobs();
    repeat (400) @(negedge clk);
    if (!qa_reg_idle) $fatal(1, "qa_reg_idle low after draining");

    $display("decisions: class %0d, profile %0d, level %0d, escalation %0d; throttle blocks %0d, rises %0d, falls %0d; reserve-only grants %0d; quarter-limit refusals %0d",
             decided_by_class, decided_by_profile, decided_by_level, decided_by_escalation, throttle_blocked,
             throttle_rises, throttle_falls, reserve_only_cycles, limit_refusals);
    $display("share levels checked %0d, weight writes priced %0d, credit dropped on return %0d", levels_checked,
             level_zeroings, credit_drops);
    $display("reads held at their read limit %0d", rd_limit_holds);
    if (throttle_blocked == 0 || reserve_only_cycles == 0 || limit_refusals == 0) $fatal(1, "stimulus too weak");
    if (level_zeroings == 0 || credit_drops == 0) $fatal(1, "stimulus too weak for the level rules");
    $display("sources priced as wanting that were otherwise satisfied %0d", wanting_priced);
    if (wanting_priced == 0) $fatal(1, "no wanting port was ever priced apart from the satisfied ones");
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
