module qs_ras_chk
  import qs_pkg::*;
(
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input qs_cfg_t cfg,
    input qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] ras_sc_mark,
    input logic reg_ras_mark_wr,
    input logic reg_ras_mark_sc,
    input logic [RANK_W-1:0] reg_ras_mark_rank,
    input qs_err_log_t ras_reg_first,
    input logic reg_ras_log_clear,
    input logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0][DEV_CNT_W-1:0] ras_reg_dev_cnt,
    input logic [DEV_CNT_W-1:0] ras_reg_wb_dropped,
    input logic [NUM_IRQ-1:0] ras_reg_irq,
    input logic ras_reg_scrub_behind,
    input logic [NUM_SC-1:0] ras_qa_rd_valid,
    input logic [NUM_SC-1:0] ras_qa_rd_ready,
    input qs_line_req_t [NUM_SC-1:0] ras_qa_rd_req,
    input logic [NUM_SC-1:0] ras_qa_wr_valid,
    input logic [NUM_SC-1:0] ras_qa_wr_ready,
    input qs_line_req_t [NUM_SC-1:0] ras_qa_wr_req
);

  localparam logic [NUM_IRQ-1:0] IRQ_RAS = NUM_IRQ'((1 << IRQ_CORR) | (1 << IRQ_UNCORR)
      | (1 << IRQ_MARK) | (1 << IRQ_MARK_LOG) | (1 << IRQ_WB_DROP) | (1 << IRQ_POISON));

  logic [4:0] row_bits;

  assign row_bits = qs_row_bits(cfg.density);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
      {
        ras_sc_mark,
        ras_reg_first.valid,
        ras_reg_irq,
        ras_reg_wb_dropped,
        ras_reg_scrub_behind,
        ras_qa_rd_valid,
        ras_qa_wr_valid
      }
  ));

  // only the ras causes are raised here
  a_irq_causes :
  assert property ((ras_reg_irq & ~IRQ_RAS) == '0);

  // the first error stays until software clears it
  a_first_holds :
  assert property (ras_reg_first.valid && !reg_ras_log_clear |=> $stable(ras_reg_first));

  // dropped write-backs only count up
  a_dropped_rises :
  assert property (ras_reg_wb_dropped >= $past(ras_reg_wb_dropped));
  a_dropped_cause :
  assert property (ras_reg_wb_dropped != $past(ras_reg_wb_dropped) |-> ras_reg_irq[IRQ_WB_DROP]);

  // both subchannels scrub the same line at once
  a_scrub_lockstep :
  assert property (ras_qa_rd_valid == '1 |-> ras_qa_rd_req[0].addr == ras_qa_rd_req[1].addr);

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    // requests held until taken, and a waiting scrub read may only gain urgency
    a_rd_held :
    assert property (ras_qa_rd_valid[sc] && !ras_qa_rd_ready[sc] |=> ras_qa_rd_valid[sc] && $stable(
        ras_qa_rd_req[sc].addr
    ) && ras_qa_rd_req[sc].urgent >= $past(
        ras_qa_rd_req[sc].urgent
    ));
    a_wr_held :
    assert property (ras_qa_wr_valid[sc] && !ras_qa_wr_ready[sc] |=> ras_qa_wr_valid[sc] && $stable(
        ras_qa_wr_req[sc]
    ));

    // request kinds
    a_rd_kind :
    assert property (ras_qa_rd_valid[sc] |-> !ras_qa_rd_req[sc].is_write
        && ras_qa_rd_req[sc].src == SRC_RAS && ras_qa_rd_req[sc].cls == CLS_SCRUB);
    a_wr_kind :
    assert property (ras_qa_wr_valid[sc] |-> ras_qa_wr_req[sc].is_write && !ras_qa_wr_req[sc].full
        && ras_qa_wr_req[sc].src == SRC_RAS && ras_qa_wr_req[sc].cls == CLS_SCRUB);

    // scrub addresses inside the configured capacity
    a_rd_in_range :
    assert property (ras_qa_rd_valid[sc] && cfg.ras.scrub_en && $stable(
        cfg
    ) |-> (cfg.rank2 || ras_qa_rd_req[sc].addr.rank == '0) &&
        (cfg.density != DENS_8GB || ras_qa_rd_req[sc].addr.ba[1] == 1'b0) &&
        (ras_qa_rd_req[sc].addr.row >> row_bits) == '0);

    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      a_mark_device :
      assert property (ras_sc_mark[sc][r].valid |-> ras_sc_mark[sc][r].dev < DEV_W'(NUM_DEV));

      // a mark changes only by a software write or an automatic mark of an
      // unmarked rank, and only software moves or clears one
      a_mark_changes :
      assert property (ras_sc_mark[sc][r] != $past(
          ras_sc_mark[sc][r]
      ) |-> $past(
          reg_ras_mark_wr && reg_ras_mark_sc == 1'(unsigned'(sc))
              && reg_ras_mark_rank == RANK_W'(unsigned'(r))
      ) || (!$past(
          ras_sc_mark[sc][r].valid
      ) && ras_reg_irq[IRQ_MARK]));

      for (genvar d = 0; d < NUM_DEV; d++) begin : g_dev
        a_count_rises :
        assert property (ras_reg_dev_cnt[sc][r][d] >= $past(ras_reg_dev_cnt[sc][r][d]));
      end
    end
  end

endmodule
