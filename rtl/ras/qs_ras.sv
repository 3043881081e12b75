module qs_ras
  import qs_pkg::*;
  import qs_ras_pkg::*;
#(
    parameter int unsigned SCRUB_ROW_W = ROW_W,
    parameter int unsigned RECORD_DEVS = NUM_DEV
) (
    input logic clk,
    input logic rst_n,
    input qs_cfg_t cfg,

    // error events from the subchannels
    input qs_ecc_event_t [NUM_SC-1:0] sc_ras_event,

    // device marks
    output qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] ras_sc_mark,
    input  logic                                 reg_ras_mark_wr,
    input  logic                                 reg_ras_mark_sc,
    input  logic     [RANK_W-1:0]                reg_ras_mark_rank,
    input  qs_mark_t                             reg_ras_mark,

    // error log and counters
    output qs_err_log_t ras_reg_first,
    output qs_err_log_t ras_reg_last,
    input logic reg_ras_log_clear,
    output logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0][DEV_CNT_W-1:0] ras_reg_dev_cnt,
    output logic [DEV_CNT_W-1:0] ras_reg_wb_dropped,
    output logic [NUM_IRQ-1:0] ras_reg_irq,
    output logic [SWEEP_W-1:0] ras_reg_scrub_sweeps,
    output logic ras_reg_scrub_behind,

    // scrub reads and write-backs to admission
    output logic         [NUM_SC-1:0] ras_qa_rd_valid,
    input  logic         [NUM_SC-1:0] ras_qa_rd_ready,
    output qs_line_req_t [NUM_SC-1:0] ras_qa_rd_req,
    output logic         [NUM_SC-1:0] ras_qa_wr_valid,
    input  logic         [NUM_SC-1:0] ras_qa_wr_ready,
    output qs_line_req_t [NUM_SC-1:0] ras_qa_wr_req
);

  qs_err_log_t [NUM_SC-1:0] event_log;
  logic [NUM_SC-1:0] event_corrected;
  logic [NUM_SC-1:0] event_uncorrected;
  logic [NUM_SC-1:0] event_poison;
  qs_err_log_t first_q;
  qs_err_log_t last_q;
  qs_err_log_t first_base;
  qs_err_log_t first_next;
  qs_err_log_t last_next;
  logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0][DEV_CNT_W-1:0] dev_cnt_q;
  logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0][DEV_CNT_W:0] dev_cnt_sum;
  logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0] dev_cnt_en;
  qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] marks;
  qs_dram_addr_t [NUM_SC-1:0] wb_req_addr;
  logic [NUM_IRQ-1:0] irq_q;
  logic [NUM_IRQ-1:0] irq_next;
  ras_err_t [NUM_SC-1:0] err_d;
  ras_err_t [NUM_SC-1:0] err_s1_q;
  logic [NUM_SC-1:0] wb_req_valid;
  logic [NUM_SC-1:0] wb_drop;
  logic [DEV_CNT_W-1:0] wb_dropped_q;
  logic [DEV_CNT_W:0] wb_dropped_sum;
  logic irq_mark;
  logic irq_mark_log;

  logic unused_cfg;

  // only the ras settings, the density and the rank count are read here
  assign unused_cfg = ^cfg;

  // event records
  always_comb begin
    for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
      event_log[sc].valid = sc_ras_event[sc].valid;
      event_log[sc].kind = sc_ras_event[sc].kind;
      event_log[sc].sc = sc[0];
      event_log[sc].src = sc_ras_event[sc].src;
      event_log[sc].addr = sc_ras_event[sc].addr;
      event_log[sc].dev = '0;
      for (int unsigned d = 0; d < NUM_DEV; d++) begin
        if (sc_ras_event[sc].dev_syms[NUM_DEV-1-d] != '0)
          event_log[sc].dev = DEV_W'(NUM_DEV - 1 - d);
      end
      event_corrected[sc] = sc_ras_event[sc].valid && (sc_ras_event[sc].kind == EV_CORRECTED);
      event_uncorrected[sc] = sc_ras_event[sc].valid
          && (sc_ras_event[sc].kind inside {EV_UNCORR, EV_DETECTED});
      event_poison[sc] = sc_ras_event[sc].valid && (sc_ras_event[sc].kind == EV_POISON);
    end
  end

  // corrected symbols per subchannel, rank and device, saturating
  always_comb begin
    for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        for (int unsigned d = 0; d < NUM_DEV; d++) begin
          dev_cnt_sum[sc][r][d] = {1'b0, dev_cnt_q[sc][r][d]}
              + (DEV_CNT_W + 1)'(sc_ras_event[sc].dev_syms[d]);
          dev_cnt_en[sc][r][d] = event_corrected[sc] && (sc_ras_event[sc].addr.rank == RANK_W'(r))
              && (sc_ras_event[sc].dev_syms[d] != '0);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_cnt_q <= '0;
    end else begin
      for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
        for (int unsigned r = 0; r < NUM_RANKS; r++) begin
          for (int unsigned d = 0; d < NUM_DEV; d++) begin
            if (dev_cnt_en[sc][r][d]) begin
              dev_cnt_q[sc][r][d] <= dev_cnt_sum[sc][r][d][DEV_CNT_W] ? '1
                  : dev_cnt_sum[sc][r][d][DEV_CNT_W-1:0];
            end
          end
        end
      end
    end
  end

  // first and last error, subchannel 0 counts as the earlier of two in one cycle
  always_comb begin
    first_base = reg_ras_log_clear ? '0 : first_q;
    first_next = first_base;
    last_next  = reg_ras_log_clear ? '0 : last_q;
    if (!first_base.valid) begin
      if (event_log[0].valid) first_next = event_log[0];
      else if (event_log[1].valid) first_next = event_log[1];
    end
    if (event_log[1].valid) last_next = event_log[1];
    else if (event_log[0].valid) last_next = event_log[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      last_q  <= '0;
    end else begin
      first_q <= first_next;
      last_q  <= last_next;
    end
  end

  // interrupt cause pulses
  always_comb begin
    irq_next = '0;
    irq_next[IRQ_CORR] = |event_corrected;
    irq_next[IRQ_UNCORR] = |event_uncorrected;
    irq_next[IRQ_POISON] = |event_poison;
    irq_next[IRQ_MARK] = irq_mark;
    irq_next[IRQ_MARK_LOG] = irq_mark_log;
    irq_next[IRQ_WB_DROP] = |wb_drop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_q <= '0;
    else irq_q <= irq_next;
  end

  assign ras_sc_mark = marks;
  assign ras_reg_first = first_q;
  assign ras_reg_last = last_q;
  assign ras_reg_dev_cnt = dev_cnt_q;
  assign ras_reg_irq = irq_q;

  // corrected errors for marking and write-back, one cycle after the event
  always_comb begin
    for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
      err_d[sc].corrected = event_corrected[sc];
      err_d[sc].writeback = event_corrected[sc] && (sc_ras_event[sc].dst inside {DST_ROB, DST_SCRUB});
      err_d[sc].beyond_mark = sc_ras_event[sc].beyond_mark;
      err_d[sc].rank = sc_ras_event[sc].addr.rank;
      err_d[sc].line = '{
          bg: sc_ras_event[sc].addr.bg,
          ba: sc_ras_event[sc].addr.ba,
          row: sc_ras_event[sc].addr.row,
          col: sc_ras_event[sc].addr.col
      };
      for (int unsigned d = 0; d < NUM_DEV; d++) begin
        err_d[sc].devs[d] = (sc_ras_event[sc].dev_syms[d] != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_s1_q <= '0;
    end else begin
      for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
        err_s1_q[sc].corrected <= err_d[sc].corrected;
        err_s1_q[sc].writeback <= err_d[sc].writeback;
        if (sc_ras_event[sc].valid) begin
          err_s1_q[sc].beyond_mark <= err_d[sc].beyond_mark;
          err_s1_q[sc].rank <= err_d[sc].rank;
          err_s1_q[sc].line <= err_d[sc].line;
          err_s1_q[sc].devs <= err_d[sc].devs;
        end
      end
    end
  end

  // automatic marking
  qs_ras_mark #(
      .RECORD_DEVS(RECORD_DEVS)
  ) u_mark (
      .clk              (clk),
      .rst_n            (rst_n),
      .auto_mark        (cfg.ras.auto_mark),
      .mark_threshold   (cfg.ras.mark_threshold),
      .mark_rows        (cfg.ras.mark_rows),
      .decay_interval   (cfg.ras.decay_interval),
      .err_s1           (err_s1_q),
      .reg_ras_mark_wr  (reg_ras_mark_wr),
      .reg_ras_mark_sc  (reg_ras_mark_sc),
      .reg_ras_mark_rank(reg_ras_mark_rank),
      .reg_ras_mark     (reg_ras_mark),
      .mark             (marks),
      .irq_mark         (irq_mark),
      .irq_mark_log     (irq_mark_log)
  );

  // write-back requests, none for a line whose errors all lie in the marked device
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_wb
    assign wb_req_addr[sc] = '{
            rank: err_s1_q[sc].rank,
            bg: err_s1_q[sc].line.bg,
            ba: err_s1_q[sc].line.ba,
            row: err_s1_q[sc].line.row,
            col: err_s1_q[sc].line.col
        };
    assign wb_req_valid[sc] = cfg.ras.writeback_en && err_s1_q[sc].writeback
        && (!marks[sc][err_s1_q[sc].rank].valid || err_s1_q[sc].beyond_mark);

    qs_ras_wb u_wb (
        .clk            (clk),
        .rst_n          (rst_n),
        .wb_req_valid   (wb_req_valid[sc]),
        .wb_req_addr    (wb_req_addr[sc]),
        .ras_qa_wr_valid(ras_qa_wr_valid[sc]),
        .ras_qa_wr_ready(ras_qa_wr_ready[sc]),
        .ras_qa_wr_req  (ras_qa_wr_req[sc]),
        .wb_drop        (wb_drop[sc])
    );
  end

  // dropped write-backs, saturating
  assign wb_dropped_sum = {1'b0, wb_dropped_q} + (DEV_CNT_W + 1)'(wb_drop[0])
      + (DEV_CNT_W + 1)'(wb_drop[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_dropped_q <= '0;
    else if (wb_drop != '0)
      wb_dropped_q <= wb_dropped_sum[DEV_CNT_W] ? '1 : wb_dropped_sum[DEV_CNT_W-1:0];
  end

  assign ras_reg_wb_dropped = wb_dropped_q;

  // patrol scrub
  qs_ras_scrub #(
      .SCRUB_ROW_W(SCRUB_ROW_W)
  ) u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .scrub_en       (cfg.ras.scrub_en && !cfg.hold),
      .scrub_interval (cfg.ras.scrub_interval),
      .density        (cfg.density),
      .rank2          (cfg.rank2),
      .ras_qa_rd_valid(ras_qa_rd_valid),
      .ras_qa_rd_ready(ras_qa_rd_ready),
      .ras_qa_rd_req  (ras_qa_rd_req),
      .sweeps         (ras_reg_scrub_sweeps),
      .behind         (ras_reg_scrub_behind)
  );

endmodule
