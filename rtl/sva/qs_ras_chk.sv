module qs_ras_chk
  import qs_pkg::*;
(
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] ras_sc_mark,
    input qs_err_log_t ras_reg_first,
    input logic reg_ras_log_clear,
    input logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0][DEV_CNT_W-1:0] ras_reg_dev_cnt,
    input logic [NUM_IRQ-1:0] ras_reg_irq,
    input logic [NUM_SC-1:0] ras_qa_rd_valid,
    input logic [NUM_SC-1:0] ras_qa_wr_valid
);

  localparam logic [NUM_IRQ-1:0] IRQ_LOGGED =
      NUM_IRQ'((1 << IRQ_CORR) | (1 << IRQ_UNCORR) | (1 << IRQ_POISON));

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
      {ras_sc_mark, ras_reg_first.valid, ras_reg_irq, ras_qa_rd_valid, ras_qa_wr_valid}
  ));

  // scrub and write-back requests are not generated
  a_no_requests :
  assert property (ras_qa_rd_valid == '0 && ras_qa_wr_valid == '0);

  // only the logging causes are raised here
  a_irq_causes :
  assert property ((ras_reg_irq & ~IRQ_LOGGED) == '0);

  // the first error stays until software clears it
  a_first_holds :
  assert property (ras_reg_first.valid && !reg_ras_log_clear |=> $stable(ras_reg_first));

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      a_mark_device :
      assert property (ras_sc_mark[sc][r].valid |-> ras_sc_mark[sc][r].dev < DEV_W'(NUM_DEV));
      for (genvar d = 0; d < NUM_DEV; d++) begin : g_dev
        a_count_rises :
        assert property (ras_reg_dev_cnt[sc][r][d] >= $past(ras_reg_dev_cnt[sc][r][d]));
      end
    end
  end

endmodule
