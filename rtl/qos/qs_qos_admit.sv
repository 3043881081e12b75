module qs_qos_admit
  import qs_pkg::*;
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

    // retirements, service and admission hold from the subchannels
    input qs_retire_t  [NUM_SC-1:0] sc_qa_retire,
    input qs_service_t [NUM_SC-1:0] sc_qa_service,
    input logic        [NUM_SC-1:0] sc_qa_hold,

    // no request waiting or queued
    output logic qa_reg_idle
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
  logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] queue_depth;
  logic [NUM_QUEUES-1:0][NUM_SRC-1:0][RSV_W-1:0] reserve;
  logic [NUM_QUEUES-1:0][SUM_W-1:0] reserve_sum;
  logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] shared_cap_d;
  logic [NUM_QUEUES-1:0][Q_CNT_W-1:0] shared_cap_q;
  logic [NUM_SC-1:0] sc_quiet;
  logic [NUM_SC-1:0] sc_empty_d;

  // billing and the request's own class, source and urgency are not used in
  // this version of admission
  logic unused_inputs;

  assign unused_inputs = ^{sc_qa_service, hp_qa_rd_req, hp_qa_wr_req, ras_qa_rd_req,
      ras_qa_wr_req, cfg};

  assign queue_depth[Q_RD] = Q_CNT_W'(RQ_DEPTH);
  assign queue_depth[Q_WR] = Q_CNT_W'(WQ_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // reserved and shared entries
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      reserve[Q_RD][p] = cfg.qos.port[p].rsv_rd;
      reserve[Q_WR][p] = cfg.qos.port[p].rsv_wr;
    end
    reserve[Q_RD][SRC_RAS] = cfg.qos.ras_rsv_rd;
    reserve[Q_WR][SRC_RAS] = cfg.qos.ras_rsv_wr;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      reserve_sum[q] = '0;
      for (int unsigned s = 0; s < NUM_SRC; s++) reserve_sum[q] = reserve_sum[q] + SUM_W'(reserve[q][s]);
      if (reserve_sum[q] >= SUM_W'(queue_depth[q])) shared_cap_d[q] = '0;
      else shared_cap_d[q] = queue_depth[q] - Q_CNT_W'(reserve_sum[q]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shared_cap_q <= '0;
    else shared_cap_q <= shared_cap_d;
  end

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] valid;
    qs_line_req_t [NUM_QUEUES-1:0][NUM_SRC-1:0] req;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] allowed;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] eligible;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0] grant;
    logic [NUM_REQ-1:0] arb_grant;
    logic [REQ_IDX_W-1:0] unused_grant_idx;
    logic grant_valid;
    logic [NUM_QUEUES-1:0][NUM_SRC-1:0][1:0] retire;
    qs_line_req_t insert_d;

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

    // requesters
    always_comb begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        valid[Q_RD][p] = hp_qa_rd_valid[p][sc];
        valid[Q_WR][p] = hp_qa_wr_valid[p][sc];
        req[Q_RD][p] = hp_qa_rd_req[p][sc];
        req[Q_WR][p] = hp_qa_wr_req[p][sc];
        allowed[Q_RD][p] = !cfg.hold;
        allowed[Q_WR][p] = !cfg.hold;
      end
      valid[Q_RD][SRC_RAS] = ras_qa_rd_valid[sc];
      valid[Q_WR][SRC_RAS] = ras_qa_wr_valid[sc];
      req[Q_RD][SRC_RAS] = ras_qa_rd_req[sc];
      req[Q_WR][SRC_RAS] = ras_qa_wr_req[sc];
      allowed[Q_RD][SRC_RAS] = 1'b1;
      allowed[Q_WR][SRC_RAS] = 1'b1;
    end

    // eligibility from registered occupancy
    // retirements of this cycle only free entries, so leaving them out is safe.
    // the total check keeps the queue from overfilling while the reserves are
    // being reprogrammed
    always_comb begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          eligible[q][s] = active_q && !sc_qa_hold[sc] && allowed[q][s] && valid[q][s]
              && (total_q[q] < queue_depth[q])
              && ((occ_q[q][s] < Q_CNT_W'(reserve[q][s])) || (shared_q[q] < shared_cap_q[q]));
        end
      end
    end

    qs_rr_arb #(
        .N(NUM_REQ)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (NUM_REQ'(eligible)),
        .advance    (1'b1),
        .grant      (arb_grant),
        .grant_idx  (unused_grant_idx),
        .grant_valid(grant_valid)
    );

    assign grant = req_vector_t'(arb_grant);

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ready
      assign hp_qa_rd_ready[p][sc] = grant[Q_RD][p];
      assign hp_qa_wr_ready[p][sc] = grant[Q_WR][p];
    end
    assign ras_qa_rd_ready[sc] = grant[Q_RD][SRC_RAS];
    assign ras_qa_wr_ready[sc] = grant[Q_WR][SRC_RAS];

    // insert
    always_comb begin
      insert_d = '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          if (grant[q][s]) begin
            insert_d = req[q][s];
            insert_d.is_write = (q == Q_WR);
            insert_d.src = SRC_W'(s);
            insert_d.urgent = 1'b0;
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
          if (occ_base[q][s] > Q_CNT_W'(reserve[q][s])) begin
            shared_base[q] = shared_base[q] + SUM_W'(occ_base[q][s] - Q_CNT_W'(reserve[q][s]));
          end
          if (grant[q][s] && (occ_base[q][s] >= Q_CNT_W'(reserve[q][s]))) insert_shared[q] = 1'b1;
          retire_sum[q] = retire_sum[q] + SUM_W'(retire[q][s]);
        end
        shared_d[q] = Q_CNT_W'(shared_base[q]) + Q_CNT_W'(insert_shared[q]);
        total_d[q] = total_q[q] - Q_CNT_W'(retire_sum[q]) + Q_CNT_W'(grant[q] != '0);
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

    assign sc_quiet[sc] = (valid == '0);
    assign sc_empty_d[sc] = (occ_d == '0);
  end

  // idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) qa_reg_idle <= 1'b0;
    else qa_reg_idle <= (sc_quiet == '1) && (sc_empty_d == '1);
  end

endmodule
