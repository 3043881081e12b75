module qs_qos_admit
  import qs_pkg::*;
  import qs_qos_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input qs_cfg_t cfg,

    // host-port line requests
    input  logic         [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_valid,
    output logic         [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_ready,
    input  qs_line_req_t [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_req,
    input  logic         [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_valid,
    output logic         [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_ready,
    input  qs_line_req_t [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_req,

    // ras manager requests (patrol scrub reads, write-backs)
    input  logic         [NUM_SC-1:0] ras_qa_rd_valid,
    output logic         [NUM_SC-1:0] ras_qa_rd_ready,
    input  qs_line_req_t [NUM_SC-1:0] ras_qa_rd_req,
    input  logic         [NUM_SC-1:0] ras_qa_wr_valid,
    output logic         [NUM_SC-1:0] ras_qa_wr_ready,
    input  qs_line_req_t [NUM_SC-1:0] ras_qa_wr_req,

    // queue inserts, one per cycle per subchannel
    output logic         [NUM_SC-1:0] qa_sc_insert_valid,
    output qs_line_req_t [NUM_SC-1:0] qa_sc_insert,

    // axi transfers that wait at the host ports
    input logic [NUM_PORTS-1:0] axi_qa_arvalid,
    input logic [NUM_PORTS-1:0] hp_qa_arready,
    input logic [NUM_PORTS-1:0] axi_qa_awvalid,
    input logic [NUM_PORTS-1:0] hp_qa_awready,
    input logic [NUM_PORTS-1:0] axi_qa_wvalid,
    input logic [NUM_PORTS-1:0] hp_qa_wready,

    // retirements, service and admission hold from the subchannels
    input qs_retire_t  [NUM_SC-1:0] sc_qa_retire,
    input qs_service_t [NUM_SC-1:0] sc_qa_service,
    input logic        [NUM_SC-1:0] sc_qa_hold,

    // status for the register block
    output logic                 qa_reg_idle,
    output logic [NUM_PORTS-1:0] qa_reg_throttled,
    output logic [NUM_PORTS-1:0] qa_reg_in_profile
);

  // requesters of one subchannel are numbered queue * NUM_SRC + source, so
  // host reads are 0 to 3, the scrub read 4, host writes 5 to 8 and the
  // write-back 9
  localparam int unsigned NUM_QUEUES = 2;
  localparam int unsigned Q_RD = 0;
  localparam int unsigned Q_WR = 1;
  localparam int unsigned NUM_REQ = NUM_QUEUES * NUM_SRC;
  localparam int unsigned REQ_IDX_W = $clog2(NUM_REQ);
  localparam int unsigned RSV_W = 5;
  localparam int unsigned SUM_W = Q_CNT_W + 2;

  typedef logic [NUM_SRC-1:0][Q_CNT_W-1:0] src_count_t;
  typedef logic [NUM_QUEUES-1:0][NUM_SRC-1:0] req_vector_t;

  logic active_q;
  logic hold_q;
  logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] queue_depth;
  logic [NUM_QUEUES-1:0][NUM_SRC-1:0][RSV_W-1:0] reserve;
  logic [NUM_QUEUES-1:0][NUM_SRC-1:0][RSV_W-1:0] reserve_q;
  logic [NUM_QUEUES-1:0][SUM_W-1:0] reserve_sum;
  logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] shared_cap_d;
  logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] shared_cap_q;
  logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] plain_cap_q;
  logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] out_cap_q;
  logic [NUM_SC-1:0] sc_quiet;
  logic [NUM_SC-1:0] sc_empty_d;

  // per-source state shared by both subchannels
  logic [NUM_SC-1:0][NUM_SRC-1:0] src_valid;
  logic [NUM_SC-1:0][NUM_SRC-1:0] src_held;
  logic [NUM_SRC-1:0] src_active_q;
  logic [NUM_SC-1:0][NUM_SRC-1:0] src_refused;
  logic [NUM_SRC-1:0] src_refused_q;
  logic [NUM_PORTS-1:0] port_short_q;
  logic [NUM_SRC-1:0][TIER_W-1:0] bucket_tier_q;
  logic [NUM_SRC-1:0] bucket_in_profile_q;
  logic [NUM_PORTS-1:0] bucket_throttled_q;
  logic [NUM_SC-1:0][NUM_PORTS-1:0] port_wants;
  logic [NUM_SC-1:0][NUM_PORTS-1:0] port_admitted;
  logic [NUM_PORTS-1:0][GAP_W-1:0] gap_q;
  logic [NUM_PORTS-1:0] turn_sc_q;
  logic [TURNOVER_W-1:0] window_q;
  logic window_end;
  logic [NUM_SC-1:0][NUM_PORTS-1:0] port_rd_slow;
  logic [NUM_PORTS-1:0] port_slow;

  // admission reads the qos fields, hold and esc_age of the bundle
  qs_cfg_t unused_cfg;

  assign unused_cfg = cfg;

  assign queue_depth[Q_RD] = Q_CNT_W'(RQ_DEPTH);
  assign queue_depth[Q_WR] = Q_CNT_W'(WQ_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // turnover window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_q <= '0;
    else window_q <= window_q + 1'b1;
  end

  assign window_end = (window_q == '1);

  // reserved and shared entries, registered from the configuration
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      reserve[Q_RD][p] = cfg.qos.port[p].rsv_rd;
      reserve[Q_WR][p] = cfg.qos.port[p].rsv_wr;
    end
    reserve[Q_RD][SRC_RAS] = cfg.qos.ras_rsv_rd;
    reserve[Q_WR][SRC_RAS] = cfg.qos.ras_rsv_wr;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      reserve_sum[q] = '0;
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        reserve_sum[q] = reserve_sum[q] + SUM_W'(reserve[q][s]);
      end
      if (reserve_sum[q] >= SUM_W'(queue_depth[q])) shared_cap_d[q] = '0;
      else shared_cap_d[q] = queue_depth[q] - Q_CNT_W'(reserve_sum[q]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      reserve_q <= '0;
      shared_cap_q <= '0;
      plain_cap_q <= '0;
      out_cap_q <= '0;
    end else begin
      hold_q <= cfg.hold;
      reserve_q <= reserve;
      shared_cap_q <= shared_cap_d;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        out_cap_q[q] <= shared_cap_d[q] >> 2;
        plain_cap_q[q] <= (shared_cap_d[q] > Q_CNT_W'(ESC_HEADROOM)) ?
            shared_cap_d[q] - Q_CNT_W'(ESC_HEADROOM) : '0;
      end
    end
  end

  // buckets, tiers and throttling
  logic      [  NUM_SRC-1:0][WEIGHT_W-1:0] cfg_weight;
  qs_class_e [NUM_PORTS-1:0]               cfg_class;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cfg_weight[p] = cfg.qos.port[p].weight;
      cfg_class[p]  = cfg.qos.port[p].cls;
    end
    cfg_weight[SRC_RAS] = cfg.qos.scrub_weight;
  end

  qs_qos_bucket u_bucket (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_weight         (cfg_weight),
      .cfg_class          (cfg_class),
      .cfg_act_cost       (cfg.qos.act_cost),
      .cfg_hammer_budget  (cfg.qos.hammer_budget),
      .cfg_hammer_refill  (cfg.qos.hammer_refill),
      .sc_qa_service      (sc_qa_service),
      .src_active_q       (src_active_q),
      .src_refused_q      (src_refused_q),
      .port_short_q       (port_short_q),
      .bucket_tier_q      (bucket_tier_q),
      .bucket_in_profile_q(bucket_in_profile_q),
      .bucket_throttled_q (bucket_throttled_q)
  );

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] valid;
    qs_line_req_t [NUM_QUEUES-1:0][NUM_SRC-1:0] req;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] allowed;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] open;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] eligible;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] escalated;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0][TIER_W-1:0] tier;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] candidate;
    logic [NUM_TIERS-1:0] tier_present;
    logic [NUM_TIERS-1:0] tier_best;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] grant;
    logic [NUM_REQ-1:0] arb_grant;
    logic [REQ_IDX_W-1:0] unused_grant_idx;
    logic grant_valid;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0][1:0] retire;
    qs_line_req_t insert_d;

    logic [NUM_QUEUES-1:0][NUM_SRC-1:0][WAIT_W-1:0] wait_q;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0][WAIT_W-1:0] wait_d;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] escalated_q;

    src_count_t [NUM_QUEUES-1:0] occ_q;
    src_count_t [NUM_QUEUES-1:0] occ_base;
    src_count_t [NUM_QUEUES-1:0] occ_d;
    logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] total_q;
    logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] total_d;
    logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] shared_q;
    logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] shared_d;
    logic [NUM_QUEUES-1:0][SUM_W-1:0] shared_base;
    logic [NUM_QUEUES-1:0][SUM_W-1:0] retire_sum;
    logic [NUM_QUEUES-1:0] insert_shared;
    logic bus_idle_q;
    logic [NUM_QUEUES-1:0] profile_over;

    logic [NUM_SRC-1:0][Q_CNT_W:0] turnover_sum;
    logic [NUM_SRC-1:0][Q_CNT_W-1:0] turnover_d;
    logic [NUM_SRC-1:0][Q_CNT_W-1:0] turnover_q;
    logic [NUM_SRC-1:0][Q_CNT_W-1:0] turnover_last_d;
    logic [NUM_SRC-1:0][Q_CNT_W-1:0] turnover_last_q;
    logic [NUM_SRC-1:0][Q_CNT_W:0] rd_slow_level_d;
    logic [NUM_SRC-1:0][Q_CNT_W:0] rd_slow_level_q;
    logic [NUM_SRC-1:0][Q_CNT_W:0] rd_limit_d;
    logic [NUM_SRC-1:0][Q_CNT_W:0] rd_limit_q;
    logic [NUM_SRC-1:0] rd_slow;
    logic [NUM_SRC-1:0] rd_at_limit;

    // requesters
    always_comb begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        valid[Q_RD][p] = hp_qa_rd_valid[p][sc];
        valid[Q_WR][p] = hp_qa_wr_valid[p][sc];
        req[Q_RD][p] = hp_qa_rd_req[p][sc];
        req[Q_WR][p] = hp_qa_wr_req[p][sc];
        allowed[Q_RD][p] = !hold_q;
        allowed[Q_WR][p] = !hold_q;
      end
      valid[Q_RD][SRC_RAS] = ras_qa_rd_valid[sc];
      valid[Q_WR][SRC_RAS] = ras_qa_wr_valid[sc];
      req[Q_RD][SRC_RAS] = ras_qa_rd_req[sc];
      req[Q_WR][SRC_RAS] = ras_qa_wr_req[sc];
      allowed[Q_RD][SRC_RAS] = 1'b1;
      allowed[Q_WR][SRC_RAS] = 1'b1;
    end

    // data bus idle in the previous cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bus_idle_q <= 1'b0;
      else bus_idle_q <= !sc_qa_service[sc].cas_valid;
    end

    // escalated at admission or by the requester
    always_comb begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          escalated[q][s] = escalated_q[q][s] || req[q][s].urgent;
        end
      end
    end

    // slow sources and sources at their read limit
    always_comb begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        rd_slow[s] = ({1'b0, occ_q[Q_RD][s]} >= rd_slow_level_q[s]);
        rd_at_limit[s] = ({1'b0, occ_q[Q_RD][s]} >= rd_limit_q[s]);
      end
    end

    // sources in profile holding shared entries, other than slow readers
    always_comb begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        profile_over[q] = 1'b0;
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          if (bucket_in_profile_q[s] && (occ_q[q][s] > Q_CNT_W'(reserve_q[q][s]))
              && !((q == Q_RD) && rd_slow[s]))
            profile_over[q] = 1'b1;
        end
      end
    end

    // room from registered occupancy
    // retirements of this cycle only free entries, so leaving them out is safe.
    // the total check keeps the queue from overfilling while the reserves are
    // being reprogrammed. while a source in profile holds shared entries, a
    // source out of profile takes one only below a quarter of them or after a
    // cycle without a burst, unless its request is escalated. the short queue
    // lets a port limited by its own outstanding lines reach its share, and the
    // idle cases keep the data bus fed when the sources in profile cannot use it.
    // the last ESC_HEADROOM shared entries are left to escalated requests, which
    // are also exempt from the quarter, so a full queue cannot hold an escalated
    // request past ESC_AGE. the read limit holds escalated reads as well, because
    // reads that wait on one bank escalate while they wait for it, and the
    // source's own entries still retire
    always_comb begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          open[q][s] = active_q && !sc_qa_hold[sc] && allowed[q][s] && valid[q][s]
              && (total_q[q] < queue_depth[q]) && !((q == Q_RD) && rd_at_limit[s])
              && ((occ_q[q][s] < Q_CNT_W'(reserve_q[q][s]))
                  || (escalated[q][s] && (shared_q[q] < shared_cap_q[q]))
                  || ((shared_q[q] < plain_cap_q[q])
                      && (bucket_in_profile_q[s] || !profile_over[q] || (shared_q[q] < out_cap_q[q])
                          || bus_idle_q)));
        end
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_wants[sc][p] = open[Q_RD][p] || open[Q_WR][p];
      end
    end

    // a throttled port is admitted once its gap has run out, in one subchannel
    // only; the subchannel not served last goes first when both want it
    always_comb begin
      eligible = open;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (bucket_throttled_q[p] && ((gap_q[p] != '0) ||
            ((turn_sc_q[p] != 1'(unsigned'(sc))) && port_wants[1-sc][p]))) begin
          eligible[Q_RD][p] = 1'b0;
          eligible[Q_WR][p] = 1'b0;
        end
      end
    end

    // tiers: escalated first, then the source's bucket tier
    always_comb begin
      tier_present = '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          tier[q][s] = escalated[q][s] ? TIER_ESCALATED : bucket_tier_q[s];
          if (eligible[q][s]) tier_present[tier[q][s]] = 1'b1;
        end
      end
      tier_best = '0;
      for (int unsigned t = 0; t < NUM_TIERS; t++) begin
        if (tier_present[t]) tier_best = NUM_TIERS'(1'b1) << t;
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          candidate[q][s] = eligible[q][s] && tier_best[tier[q][s]];
        end
      end
    end

    qs_rr_arb #(
        .N(NUM_REQ)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (NUM_REQ'(candidate)),
        .advance    (1'b1),
        .grant      (arb_grant),
        .grant_idx  (unused_grant_idx),
        .grant_valid(grant_valid)
    );

    assign grant = req_vector_t'(arb_grant);

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ready
      assign hp_qa_rd_ready[p][sc] = grant[Q_RD][p];
      assign hp_qa_wr_ready[p][sc] = grant[Q_WR][p];
      assign port_admitted[sc][p]  = grant[Q_RD][p] || grant[Q_WR][p];
    end
    assign ras_qa_rd_ready[sc] = grant[Q_RD][SRC_RAS];
    assign ras_qa_wr_ready[sc] = grant[Q_WR][SRC_RAS];

    // admission wait, counted while a request is refused
    always_comb begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          if (valid[q][s] && !grant[q][s])
            wait_d[q][s] = wait_q[q][s] + WAIT_W'(wait_q[q][s] != '1);
          else wait_d[q][s] = '0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
        escalated_q <= '0;
      end else begin
        wait_q <= wait_d;
        for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
          for (int unsigned s = 0; s < NUM_SRC; s++) begin
            escalated_q[q][s] <= (wait_d[q][s] >= cfg.sched.esc_age);
          end
        end
      end
    end

    // insert
    always_comb begin
      insert_d = '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          if (grant[q][s]) begin
            insert_d = req[q][s];
            insert_d.is_write = (q == Q_WR);
            insert_d.src = SRC_W'(s);
            insert_d.urgent = escalated[q][s];
            if (SRC_W'(s) == SRC_RAS) insert_d.cls = CLS_SCRUB;
            else insert_d.cls = cfg.qos.port[PORT_W'(s)].cls;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qa_sc_insert_valid[sc] <= 1'b0;
        qa_sc_insert[sc] <= '0;
      end else begin
        qa_sc_insert_valid[sc] <= grant_valid;
        if (grant_valid) qa_sc_insert[sc] <= insert_d;
      end
    end

    // occupancy update
    // shared use is summed before this cycle's insert, and the insert then adds
    // one when its requester is at or above its reserve
    always_comb begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        retire[Q_RD][s] = sc_qa_retire[sc].rd_count[s];
        retire[Q_WR][s] = sc_qa_retire[sc].wr_count[s];
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        shared_base[q] = '0;
        retire_sum[q] = '0;
        insert_shared[q] = 1'b0;
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          occ_base[q][s] = occ_q[q][s] - Q_CNT_W'(retire[q][s]);
          occ_d[q][s] = occ_base[q][s] + Q_CNT_W'(grant[q][s]);
          if (occ_base[q][s] > Q_CNT_W'(reserve_q[q][s])) begin
            shared_base[q] = shared_base[q] + SUM_W'(occ_base[q][s] - Q_CNT_W'(reserve_q[q][s]));
          end
          if (grant[q][s] && (occ_base[q][s] >= Q_CNT_W'(reserve_q[q][s]))) insert_shared[q] = 1'b1;
          retire_sum[q] = retire_sum[q] + SUM_W'(retire[q][s]);
        end
        shared_d[q] = Q_CNT_W'(shared_base[q]) + Q_CNT_W'(insert_shared[q]);
        total_d[q]  = total_q[q] - Q_CNT_W'(retire_sum[q]) + Q_CNT_W'(grant[q] != '0);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occ_q <= '0;
        total_q <= '0;
        shared_q <= '0;
      end else begin
        occ_q <= occ_d;
        total_q <= total_d;
        shared_q <= shared_d;
      end
    end

    // read turnover and read limit
    // a source is slow once it holds TURNOVER_FLOOR reads more than it retired in
    // the current or the last window, and it may hold its reserve on top of that.
    // reads beyond the limit would wait longer than a window, which only happens
    // when they queue on a few banks, and they would keep other sources from the
    // banks they could use
    always_comb begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        turnover_sum[s] = {1'b0, turnover_q[s]} + (Q_CNT_W + 1)'(retire[Q_RD][s]);
        if (turnover_sum[s][Q_CNT_W]) turnover_sum[s] = (Q_CNT_W + 1)'({Q_CNT_W{1'b1}});
        if (window_end) begin
          turnover_d[s] = '0;
          turnover_last_d[s] = turnover_sum[s][Q_CNT_W-1:0];
        end else begin
          turnover_d[s] = turnover_sum[s][Q_CNT_W-1:0];
          turnover_last_d[s] = turnover_last_q[s];
        end
        rd_slow_level_d[s] = (Q_CNT_W + 1)'(TURNOVER_FLOOR) + ((turnover_d[s] > turnover_last_d[s]) ?
            (Q_CNT_W + 1)'(turnover_d[s]) : (Q_CNT_W + 1)'(turnover_last_d[s]));
        rd_limit_d[s] = (Q_CNT_W + 1)'(reserve[Q_RD][s]) + rd_slow_level_d[s];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turnover_q <= '0;
        turnover_last_q <= '0;
        rd_slow_level_q <= '1;
        rd_limit_q <= '1;
      end else begin
        turnover_q <= turnover_d;
        turnover_last_q <= turnover_last_d;
        rd_slow_level_q <= rd_slow_level_d;
        rd_limit_q <= rd_limit_d;
      end
    end

    // source activity for the buckets
    always_comb begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        src_valid[sc][s] = valid[Q_RD][s] || valid[Q_WR][s];
        src_held[sc][s] = (occ_q[Q_RD][s] != '0) || (occ_q[Q_WR][s] != '0);
        src_refused[sc][s] = (valid[Q_RD][s] && !grant[Q_RD][s] && !rd_slow[s]) ||
            (valid[Q_WR][s] && !grant[Q_WR][s]);
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) port_rd_slow[sc][p] = rd_slow[p];
    end

    assign sc_quiet[sc]   = (valid == '0);
    assign sc_empty_d[sc] = (occ_d == '0);
  end

  // throttle gap and subchannel turn per port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
      turn_sc_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_admitted[0][p] || port_admitted[1][p]) begin
          gap_q[p] <= (cfg.qos.throttle_interval == '0) ? '0 : cfg.qos.throttle_interval - 1'b1;
        end else if (gap_q[p] != '0) begin
          gap_q[p] <= gap_q[p] - 1'b1;
        end
        if (port_admitted[0][p] && !port_admitted[1][p]) turn_sc_q[p] <= 1'b1;
        else if (port_admitted[1][p] && !port_admitted[0][p]) turn_sc_q[p] <= 1'b0;
      end
    end
  end

  // activity, status and idle
  // a port is short in a cycle in which one of its axi transfers waits and none of its lines is
  // admitted, so it takes less than its intake limit. a port that is a slow reader in either
  // subchannel is not short, and its reads are not refused there, because its own banks slow it
  // and not the others. its axi transfers mostly wait for its reorder buffer
  logic [NUM_PORTS-1:0] axi_wait;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_slow[p] = port_rd_slow[0][p] || port_rd_slow[1][p];
    end
  end

  assign axi_wait = (axi_qa_arvalid & ~hp_qa_arready) | (axi_qa_awvalid & ~hp_qa_awready) |
                    (axi_qa_wvalid & ~hp_qa_wready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_active_q <= '0;
      src_refused_q <= '0;
      port_short_q <= '0;
      qa_reg_idle <= 1'b0;
    end else begin
      port_short_q <= axi_wait & ~(port_admitted[0] | port_admitted[1]) & ~port_slow;
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        src_active_q[s] <= src_valid[0][s] || src_valid[1][s] || src_held[0][s] || src_held[1][s];
        src_refused_q[s] <= src_refused[0][s] || src_refused[1][s];
      end
      qa_reg_idle <= (sc_quiet == '1) && (sc_empty_d == '1);
    end
  end

  assign qa_reg_throttled  = bucket_throttled_q;
  assign qa_reg_in_profile = bucket_in_profile_q[NUM_PORTS-1:0];

endmodule
