module qs_refresh_rh_chk
  import qs_pkg::*;
(
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic ip_rh_run,
    input logic rank2,
    input logic [3:0] postpone_max,
    input logic [3:0] pullin_max,
    input logic signed [5:0] credit0,
    input logic signed [5:0] credit1,
    input logic maint_valid,
    input logic maint_urgent,
    input qs_cmd_e maint_cmd,
    input logic [RANK_W-1:0] maint_rank,
    input logic sch_rh_maint_ack,
    input logic [NUM_BANKS-1:0] rh_sch_act_block,
    input logic rh_refsb_pulse,
    input logic rh_rfm_pulse
);

  // the postpone limit holds only if the scheduler serves an urgent REFab within tREFI
  a_credit0_high: assert property (@(posedge clk) disable iff (!rst_n || !ip_rh_run)
      credit0 <= $signed({2'b00, postpone_max}))
    else $error("rank 0 refresh postponed past the limit");
  a_credit1_high: assert property (@(posedge clk) disable iff (!rst_n || !ip_rh_run)
      !rank2 || credit1 <= $signed({2'b00, postpone_max}))
    else $error("rank 1 refresh postponed past the limit");
  a_credit0_low: assert property (@(posedge clk) disable iff (!rst_n || !ip_rh_run)
      credit0 >= -$signed({2'b00, pullin_max}))
    else $error("rank 0 refresh pulled in past the limit");
  a_credit1_low: assert property (@(posedge clk) disable iff (!rst_n || !ip_rh_run)
      !rank2 || credit1 >= -$signed({2'b00, pullin_max}))
    else $error("rank 1 refresh pulled in past the limit");

  // request
  a_refab_only: assert property (@(posedge clk) disable iff (!rst_n)
      maint_valid |-> maint_cmd == CMD_REFAB)
    else $error("maintenance request other than REFab");
  a_rank_present: assert property (@(posedge clk) disable iff (!rst_n)
      maint_valid |-> maint_rank == '0 || rank2)
    else $error("REFab to an absent rank");
  // a stop withdraws the request, so an ack may still arrive in the next cycle
  a_ack_with_request: assert property (@(posedge clk) disable iff (!rst_n)
      sch_rh_maint_ack |-> maint_valid || !$past(ip_rh_run))
    else $error("ack without a request");
  a_hold_until_ack: assert property (@(posedge clk) disable iff (!rst_n)
      maint_valid && !sch_rh_maint_ack && ip_rh_run
      |=> !ip_rh_run || (maint_valid && $stable(maint_rank) && (maint_urgent || !$past(maint_urgent))))
    else $error("request changed or lost urgency before its ack");
  a_drop_after_ack: assert property (@(posedge clk) disable iff (!rst_n)
      maint_valid && sch_rh_maint_ack |=> !maint_valid)
    else $error("request held after its ack");

  // not implemented yet
  a_quiet_outputs: assert property (@(posedge clk) disable iff (!rst_n)
      rh_sch_act_block == '0 && !rh_refsb_pulse && !rh_rfm_pulse)
    else $error("act block, REFsb or RFM output set");

endmodule
