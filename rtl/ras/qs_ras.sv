module qs_ras
  import qs_pkg::*;
(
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
  qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] mark_q;
  logic [NUM_IRQ-1:0] irq_q;
  logic [NUM_IRQ-1:0] irq_next;

  // scrub, write-back and automatic marking are not built, so their settings and
  // readies are unused
  /* verilator lint_off UNUSEDSIGNAL */
  qs_cfg_t unused_cfg;
  logic [2*NUM_SC-1:0] unused_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cfg   = cfg;
  assign unused_ready = {ras_qa_rd_ready, ras_qa_wr_ready};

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
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_q <= '0;
    else irq_q <= irq_next;
  end

  // software marks, a device number past the last device leaves the rank unmarked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else if (reg_ras_mark_wr) begin
      mark_q[reg_ras_mark_sc][reg_ras_mark_rank].valid <= reg_ras_mark.valid
          && (reg_ras_mark.dev < DEV_W'(NUM_DEV));
      mark_q[reg_ras_mark_sc][reg_ras_mark_rank].dev <= reg_ras_mark.dev;
    end
  end

  assign ras_sc_mark = mark_q;
  assign ras_reg_first = first_q;
  assign ras_reg_last = last_q;
  assign ras_reg_dev_cnt = dev_cnt_q;
  assign ras_reg_irq = irq_q;

  // scrub reads, write-backs and the dropped count are not generated yet
  assign ras_reg_wb_dropped = '0;
  assign ras_qa_rd_valid = '0;
  assign ras_qa_rd_req = '0;
  assign ras_qa_wr_valid = '0;
  assign ras_qa_wr_req = '0;

endmodule
