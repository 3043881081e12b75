module qs_ecc_chk
  import qs_pkg::*;
(
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic wr_tag_valid,
    input logic wr_tag_from_host,
    input logic wbuf_rd_valid,
    input logic phy_wr_valid,
    input logic rd_credit_ok,
    input logic rd_issue,
    input logic merge_done_valid,
    input logic fwd_valid,
    input logic fwd_ready,
    input logic rr_data_valid,
    input logic rr_status_valid,
    input logic event_valid,
    input logic idle,

    // read-side internals
    input logic [   CBUF_IDX_W:0] credits,
    input logic [ CBUF_DEPTH-1:0] cbuf_free,
    input logic                   cbuf_alloc,
    input logic                   slot_fifo_ready,
    input logic                   fwd_push,
    input logic                   fwd_fifo_ready,
    input logic                   fire,
    input logic                   line_enter,
    input logic                   arrive,
    input logic                   any_mark,
    input logic                   long_path,
    input logic                   erase_e1,
    input logic                   erase_e2,
    input logic                   erase_apply,
    input logic                   merge_wr_en,
    input logic [MERGE_IDX_W-1:0] merge_wr_slot,
    input logic                   merge_rd_en,
    input logic [MERGE_IDX_W-1:0] merge_rd_slot
);

  localparam logic [CBUF_IDX_W:0] CREDITS_ALL = (CBUF_IDX_W + 1)'(CBUF_DEPTH);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // control outputs are known
  a_known :
  assert property (!$isunknown(
      {
        phy_wr_valid,
        rd_credit_ok,
        merge_done_valid,
        fwd_ready,
        rr_data_valid,
        rr_status_valid,
        event_valid,
        idle,
        wbuf_rd_valid
      }
  ));

  // read credits
  a_credit_range :
  assert property (credits <= CREDITS_ALL);
  a_rd_issue_on_credit :
  assert property (rd_issue |-> $past(rd_credit_ok));
  a_rd_issue_reserved :
  assert property (rd_issue |-> credits != '0);
  a_cbuf_slot_free :
  assert property (cbuf_alloc |-> cbuf_free != '0);
  a_slot_fifo_room :
  assert property (cbuf_alloc |-> slot_fifo_ready);
  a_idle_credits :
  assert property (idle |-> credits == CREDITS_ALL);

  // forwards
  a_fwd_on_ready :
  assert property (fwd_valid |-> fwd_ready);
  a_fwd_fifo_room :
  assert property (fwd_push |-> fwd_fifo_ready);

  // decoded lines leave in cycles free of dram data
  a_fire_free_cycle :
  assert property (fire |-> !line_enter);

  // erasure stage: every line passes it while a mark is set, a line leaves it or
  // bypasses it but never both in one cycle, and nothing is lost inside it
  a_mark_long :
  assert property (any_mark |-> long_path);
  a_bypass_empty :
  assert property (arrive && !long_path |-> !erase_e1 && !erase_e2);
  a_erase_in_order :
  assert property (arrive && long_path |=> erase_e1);
  a_erase_through :
  assert property (erase_e1 |=> erase_e2);
  a_erase_leave :
  assert property (erase_e2 |-> line_enter);
  a_bypass_now :
  assert property (arrive && !long_path |-> line_enter);
  a_apply_marked :
  assert property (erase_apply |-> $past(any_mark, 2));

  // write pipeline: fetch one cycle and burst four cycles after the tag
  a_wbuf_fetch :
  assert property (wbuf_rd_valid |-> $past(wr_tag_valid && wr_tag_from_host));
  a_wr_burst_time :
  assert property (wr_tag_valid |-> ##4 phy_wr_valid);
  a_wr_burst_tag :
  assert property (phy_wr_valid |-> $past(wr_tag_valid, 4));

  // a merge fill and a merge read never meet on one slot
  a_merge_hazard :
  assert property (!(merge_wr_en && merge_rd_en && merge_wr_slot == merge_rd_slot));

endmodule
