module qs_init_power_chk
  import qs_pkg::*;
(
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic start,
    input logic dfi_reset_n,
    input logic dfi_init_start,
    input qs_maint_req_t ip_sch_maint,
    input logic sch_ip_maint_ack,
    input logic ip_run,
    input logic ip_init_done,
    input logic ip_qa_hold,
    input logic ip_sr_active,
    input logic mr_rsp_done
);

  // dfi init handshake
  a_init_start_out_of_reset: assert property (@(posedge clk) disable iff (!rst_n)
      dfi_init_start |-> dfi_reset_n)
    else $error("dfi_init_start while dfi_reset_n is low");
  a_no_command_in_reset: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sch_maint.valid |-> dfi_reset_n && !dfi_init_start)
    else $error("maintenance request before the dfi init handshake ended");

  // maintenance handshake
  // a stop withdraws the request, so an ack may still arrive in the next cycle
  a_ack_with_request: assert property (@(posedge clk) disable iff (!rst_n)
      sch_ip_maint_ack |-> ip_sch_maint.valid || !$past(start))
    else $error("ack without a request");
  a_hold_until_ack: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sch_maint.valid && !sch_ip_maint_ack && start |=> !start || $stable(ip_sch_maint))
    else $error("request changed before its ack");
  a_drop_after_ack: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sch_maint.valid && sch_ip_maint_ack |=> !ip_sch_maint.valid)
    else $error("request held after its ack");

  // run state
  a_run_is_done: assert property (@(posedge clk) disable iff (!rst_n) ip_run == ip_init_done)
    else $error("ip_run and ip_init_done differ");
  a_run_needs_start: assert property (@(posedge clk) disable iff (!rst_n) ip_run |-> $past(start))
    else $error("ip_run while stopped");
  a_no_power_states: assert property (@(posedge clk) disable iff (!rst_n)
      !ip_qa_hold && !ip_sr_active)
    else $error("power-down or self-refresh output set");
  a_rsp_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      mr_rsp_done |=> !mr_rsp_done)
    else $error("mailbox response longer than one cycle");

endmodule
