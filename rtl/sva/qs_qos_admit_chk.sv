module qs_qos_admit_chk
  import qs_pkg::*;
(
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_valid,
    input logic [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_ready,
    input qs_line_req_t [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_rd_req,
    input logic [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_valid,
    input logic [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_ready,
    input qs_line_req_t [NUM_PORTS-1:0][NUM_SC-1:0] hp_qa_wr_req,
    input logic [NUM_SC-1:0] ras_qa_rd_valid,
    input logic [NUM_SC-1:0] ras_qa_rd_ready,
    input logic [NUM_SC-1:0] ras_qa_wr_valid,
    input logic [NUM_SC-1:0] ras_qa_wr_ready,
    input logic [NUM_SC-1:0] qa_sc_insert_valid,
    input qs_line_req_t [NUM_SC-1:0] qa_sc_insert,
    input qs_retire_t [NUM_SC-1:0] sc_qa_retire,
    input qs_cfg_t cfg,
    input logic [NUM_PORTS-1:0] qa_reg_throttled
);

  localparam int unsigned WAIT_W = $bits(cfg.sched.esc_age);
  localparam int unsigned GAP_W = $bits(cfg.qos.throttle_interval);

  localparam int unsigned CNT_W = Q_CNT_W + 2;

  logic [NUM_SC-1:0][CNT_W-1:0] rd_held_q;
  logic [NUM_SC-1:0][CNT_W-1:0] wr_held_q;
  logic [NUM_SC-1:0][CNT_W-1:0] rd_retired;
  logic [NUM_SC-1:0][CNT_W-1:0] wr_retired;
  logic [NUM_SC-1:0][CNT_W-1:0] rd_held_d;
  logic [NUM_SC-1:0][CNT_W-1:0] wr_held_d;
  logic [NUM_SC-1:0][2*NUM_SRC-1:0] grants;
  logic [NUM_SC-1:0][2*NUM_SRC-1:0] valids;

  // queue contents seen from the insert and retire ports
  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      rd_retired[sc] = '0;
      wr_retired[sc] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        rd_retired[sc] = rd_retired[sc] + CNT_W'(sc_qa_retire[sc].rd_count[s]);
        wr_retired[sc] = wr_retired[sc] + CNT_W'(sc_qa_retire[sc].wr_count[s]);
      end
      rd_held_d[sc] = rd_held_q[sc] - rd_retired[sc]
          + CNT_W'(qa_sc_insert_valid[sc] && !qa_sc_insert[sc].is_write);
      wr_held_d[sc] = wr_held_q[sc] - wr_retired[sc]
          + CNT_W'(qa_sc_insert_valid[sc] && qa_sc_insert[sc].is_write);
      for (int p = 0; p < NUM_PORTS; p++) begin
        grants[sc][p] = hp_qa_rd_ready[p][sc];
        grants[sc][NUM_SRC+p] = hp_qa_wr_ready[p][sc];
        valids[sc][p] = hp_qa_rd_valid[p][sc];
        valids[sc][NUM_SRC+p] = hp_qa_wr_valid[p][sc];
      end
      grants[sc][NUM_PORTS] = ras_qa_rd_ready[sc];
      grants[sc][NUM_SRC+NUM_PORTS] = ras_qa_wr_ready[sc];
      valids[sc][NUM_PORTS] = ras_qa_rd_valid[sc];
      valids[sc][NUM_SRC+NUM_PORTS] = ras_qa_wr_valid[sc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_held_q <= '0;
      wr_held_q <= '0;
    end else begin
      rd_held_q <= rd_held_d;
      wr_held_q <= wr_held_d;
    end
  end

  // admission wait per requester, and the interval since each port's last
  // admission in either subchannel
  logic [NUM_SC-1:0][2*NUM_SRC-1:0][WAIT_W-1:0] waited_q;
  logic [NUM_SC-1:0][2*NUM_SRC-1:0] old_q;
  logic [NUM_PORTS-1:0][NUM_SC-1:0] port_grant;
  logic [NUM_PORTS-1:0][GAP_W-1:0] since_q;
  logic [NUM_PORTS-1:0][GAP_W-1:0] interval_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int sc = 0; sc < NUM_SC; sc++) port_grant[p][sc] = hp_qa_rd_ready[p][sc] || hp_qa_wr_ready[p][sc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
      old_q <= '0;
      since_q <= '1;
      interval_q <= '0;
    end else begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        for (int r = 0; r < 2 * NUM_SRC; r++) begin
          if (valids[sc][r] && !grants[sc][r]) begin
            if (waited_q[sc][r] != '1) waited_q[sc][r] <= waited_q[sc][r] + 1'b1;
            old_q[sc][r] <= (waited_q[sc][r] + WAIT_W'(waited_q[sc][r] != '1)) >= cfg.sched.esc_age;
          end else begin
            waited_q[sc][r] <= '0;
            old_q[sc][r] <= (cfg.sched.esc_age == '0);
          end
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_grant[p] != '0) begin
          since_q[p] <= GAP_W'(1);
          interval_q[p] <= cfg.qos.throttle_interval;
        end else if (since_q[p] != '1) begin
          since_q[p] <= since_q[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_throttle
    a_throttled_once: assert property (@(posedge clk) disable iff (!rst_n)
        qa_reg_throttled[p] |-> $onehot0(port_grant[p]))
      else $error("throttled port admitted in both subchannels");
    a_throttled_gap: assert property (@(posedge clk) disable iff (!rst_n)
        qa_reg_throttled[p] && (port_grant[p] != '0) |-> since_q[p] >= interval_q[p])
      else $error("throttled port admitted before its interval ran out");
  end

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    for (genvar r = 0; r < 2 * NUM_SRC; r++) begin : g_req
      a_old_urgent: assert property (@(posedge clk) disable iff (!rst_n)
          grants[sc][r] && old_q[sc][r] |=> qa_sc_insert[sc].urgent)
        else $error("request older than esc_age inserted without urgent");
    end
    a_one_grant: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants[sc]))
      else $error("more than one admission into a subchannel");
    a_grant_valid: assert property (@(posedge clk) disable iff (!rst_n) (grants[sc] & ~valids[sc]) == '0)
      else $error("ready without valid");
    a_insert_follows: assert property (@(posedge clk) disable iff (!rst_n) (grants[sc] != '0) |=> qa_sc_insert_valid[sc])
      else $error("admission without insert");
    a_rd_retire: assert property (@(posedge clk) disable iff (!rst_n) rd_retired[sc] <= rd_held_q[sc])
      else $error("more reads retired than held");
    a_wr_retire: assert property (@(posedge clk) disable iff (!rst_n) wr_retired[sc] <= wr_held_q[sc])
      else $error("more writes retired than held");
    a_rd_fit: assert property (@(posedge clk) disable iff (!rst_n) rd_held_d[sc] <= CNT_W'(RQ_DEPTH))
      else $error("read queue overfilled");
    a_wr_fit: assert property (@(posedge clk) disable iff (!rst_n) wr_held_d[sc] <= CNT_W'(WQ_DEPTH))
      else $error("write queue overfilled");
  end

  // read limit per source: its reserve, 8 and the larger of its read retirements in the current
  // and the last window of 256 cycles
  localparam int unsigned LIMIT_W = Q_CNT_W + 1;

  logic [7:0] window_q;
  logic [NUM_SC-1:0][NUM_SRC-1:0][LIMIT_W-1:0] reads_q;
  logic [NUM_SC-1:0][NUM_SRC-1:0][LIMIT_W-1:0] retired_now_q;
  logic [NUM_SC-1:0][NUM_SRC-1:0][LIMIT_W-1:0] retired_last_q;
  logic [NUM_SC-1:0][NUM_SRC-1:0][LIMIT_W-1:0] limit_q;
  logic [NUM_SC-1:0][NUM_SRC-1:0][LIMIT_W-1:0] now_d;
  logic [NUM_SC-1:0][NUM_SRC-1:0][LIMIT_W-1:0] last_d;
  logic [NUM_SRC-1:0][4:0] rd_reserve;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) rd_reserve[p] = cfg.qos.port[p].rsv_rd;
    rd_reserve[NUM_PORTS] = cfg.qos.ras_rsv_rd;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        now_d[sc][s] = retired_now_q[sc][s] + LIMIT_W'(sc_qa_retire[sc].rd_count[s]);
        if (now_d[sc][s] > LIMIT_W'(127)) now_d[sc][s] = LIMIT_W'(127);
        last_d[sc][s] = retired_last_q[sc][s];
        if (window_q == 8'd255) begin
          last_d[sc][s] = now_d[sc][s];
          now_d[sc][s] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      reads_q <= '0;
      retired_now_q <= '0;
      retired_last_q <= '0;
      limit_q <= '1;
    end else begin
      window_q <= window_q + 1'b1;
      for (int sc = 0; sc < NUM_SC; sc++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          reads_q[sc][s] <= reads_q[sc][s] - LIMIT_W'(sc_qa_retire[sc].rd_count[s]) + LIMIT_W'(grants[sc][s]);
          retired_now_q[sc][s] <= now_d[sc][s];
          retired_last_q[sc][s] <= last_d[sc][s];
          limit_q[sc][s] <= LIMIT_W'(rd_reserve[s]) + LIMIT_W'(8) +
              ((now_d[sc][s] > last_d[sc][s]) ? now_d[sc][s] : last_d[sc][s]);
        end
      end
    end
  end

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_limit
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      a_rd_limit: assert property (@(posedge clk) disable iff (!rst_n)
          grants[sc][s] |-> reads_q[sc][s] < limit_q[sc][s])
        else $error("read admitted at its source's read limit");
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
      a_rd_stable: assert property (@(posedge clk) disable iff (!rst_n)
          hp_qa_rd_valid[p][sc] && !hp_qa_rd_ready[p][sc] |=> hp_qa_rd_valid[p][sc] && $stable(hp_qa_rd_req[p][sc]))
        else $error("read request withdrawn or changed");
      a_wr_stable: assert property (@(posedge clk) disable iff (!rst_n)
          hp_qa_wr_valid[p][sc] && !hp_qa_wr_ready[p][sc] |=> hp_qa_wr_valid[p][sc] && $stable(hp_qa_wr_req[p][sc]))
        else $error("write request withdrawn or changed");
    end
  end

endmodule
