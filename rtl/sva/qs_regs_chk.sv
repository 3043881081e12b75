module qs_regs_chk
  import qs_pkg::*;
(
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,
    input logic start,
    input logic ctrl_start,
    input logic running_q,
    input logic init_done_any,
    input logic status_quiescent,
    input logic cfg_err_q,
    input logic check_busy_q,
    input logic quiescent_write,
    input logic quiescent_access_ok,
    input logic mr_busy_q,
    input logic mr_req_valid,
    input logic reg_ras_mark_wr,
    input logic reg_ras_log_clear
);

  // apb protocol from the master
  a_enable_with_select: assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
    else $error("PENABLE without PSEL");
  a_access_after_setup: assert property (@(posedge clk) disable iff (!rst_n)
      $rose(penable) |-> $past(psel && !penable))
    else $error("access phase without a setup phase");

  // slave response
  a_ready: assert property (@(posedge clk) disable iff (!rst_n) pready)
    else $error("PREADY low");
  a_error_in_access: assert property (@(posedge clk) disable iff (!rst_n)
      pslverr |-> psel && penable)
    else $error("PSLVERR outside an access phase");

  // start and status
  a_start_is_running: assert property (@(posedge clk) disable iff (!rst_n) start == running_q)
    else $error("cfg.start differs from RUNNING");
  a_running_needs_start: assert property (@(posedge clk) disable iff (!rst_n)
      running_q |-> $past(ctrl_start))
    else $error("RUNNING without CTRL.START");
  a_running_or_error: assert property (@(posedge clk) disable iff (!rst_n)
      !(running_q && cfg_err_q))
    else $error("RUNNING and CFG_ERR together");
  a_run_after_check: assert property (@(posedge clk) disable iff (!rst_n)
      $rose(running_q) |-> $past(check_busy_q))
    else $error("RUNNING set without the start-time checks");

  // a stop only where no request can have DRAM commands in progress
  a_stop_allowed: assert property (@(posedge clk) disable iff (!rst_n)
      $fell(ctrl_start) |-> $past(!running_q || !init_done_any || status_quiescent, 2))
    else $error("CTRL.START cleared while requests may be in progress");

  // quiescent-only protection
  a_quiescent_write: assert property (@(posedge clk) disable iff (!rst_n)
      quiescent_write |-> $past(quiescent_access_ok))
    else $error("quiescent-only register written while running");

  // pulses
  a_mr_req_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      mr_req_valid |=> !mr_req_valid)
    else $error("mailbox request longer than one cycle");
  a_mr_req_idle: assert property (@(posedge clk) disable iff (!rst_n)
      mr_req_valid |-> !$past(mr_busy_q))
    else $error("mailbox request while busy");
  a_mark_after_write: assert property (@(posedge clk) disable iff (!rst_n)
      reg_ras_mark_wr |-> $past(psel && penable && pwrite))
    else $error("mark write without an apb write");
  a_clear_after_write: assert property (@(posedge clk) disable iff (!rst_n)
      reg_ras_log_clear |-> $past(psel && penable && pwrite))
    else $error("log clear without an apb write");

endmodule
