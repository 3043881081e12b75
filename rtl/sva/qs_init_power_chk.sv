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
    input qs_pwr_state_e [NUM_RANKS-1:0] ip_rank_pwr,
    input logic [NUM_RANKS-1:0] ip_rh_rank_asleep,
    input logic [NUM_BANKS-1:0] ip_sch_act_block,
    input logic ip_sr_entry_pulse,
    input logic ip_sr_exit_pulse,
    input logic mr_rsp_done,
    input logic [NUM_RANKS-1:0] rh_ip_sre_block,
    input logic maint_withdraw
);

  // dfi init handshake
  a_init_start_out_of_reset: assert property (@(posedge clk) disable iff (!rst_n)
      dfi_init_start |-> dfi_reset_n)
    else $error("dfi_init_start while dfi_reset_n is low");
  a_no_command_in_reset: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sch_maint.valid |-> dfi_reset_n && !dfi_init_start)
    else $error("maintenance request before the dfi init handshake ended");

  // maintenance handshake
  // a stop or an SRE withdrawal drops the request, so an ack may still arrive in the next cycle
  a_ack_with_request: assert property (@(posedge clk) disable iff (!rst_n)
      sch_ip_maint_ack |-> ip_sch_maint.valid || !$past(start) || $past(maint_withdraw))
    else $error("ack without a request");
  a_hold_until_ack: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sch_maint.valid && !sch_ip_maint_ack && start |=>
      !start || $stable(ip_sch_maint) || $past(maint_withdraw))
    else $error("request changed before its ack");

  // self-refresh entry waits out a refresh credit at the limit
  a_withdraw_only_sre: assert property (@(posedge clk) disable iff (!rst_n)
      maint_withdraw |-> ip_sch_maint.valid && ip_sch_maint.cmd == CMD_SRE &&
      rh_ip_sre_block[ip_sch_maint.rank])
    else $error("maintenance request withdrawn that is not a blocked SRE");
  a_withdraw_drops: assert property (@(posedge clk) disable iff (!rst_n)
      maint_withdraw && start |=> !ip_sch_maint.valid)
    else $error("withdrawn SRE still requested");
  logic [NUM_RANKS-1:0] sre_block_prev_q;
  always_ff @(posedge clk) sre_block_prev_q <= rh_ip_sre_block;
  a_no_sre_load_blocked: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sch_maint.valid && ip_sch_maint.cmd == CMD_SRE && !$past(ip_sch_maint.valid) |->
      !sre_block_prev_q[ip_sch_maint.rank])
    else $error("SRE requested while its rank's refresh credit blocks entry");
  a_drop_after_ack: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sch_maint.valid && sch_ip_maint_ack |=> !ip_sch_maint.valid)
    else $error("request held after its ack");

  // run state
  a_run_is_done: assert property (@(posedge clk) disable iff (!rst_n) ip_run == ip_init_done)
    else $error("ip_run and ip_init_done differ");
  a_run_needs_start: assert property (@(posedge clk) disable iff (!rst_n) ip_run |-> $past(start))
    else $error("ip_run while stopped");

  // power states
  a_hold_needs_run: assert property (@(posedge clk) disable iff (!rst_n)
      ip_qa_hold |-> $past(ip_run))
    else $error("admission hold outside run");
  a_sr_active_is_any_asleep: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sr_active == (ip_rh_rank_asleep != '0))
    else $error("sr_active disagrees with the ranks in self-refresh");
  a_entry_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sr_entry_pulse |=> !ip_sr_entry_pulse)
    else $error("self-refresh entry pulse longer than one cycle");
  a_exit_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      ip_sr_exit_pulse |=> !ip_sr_exit_pulse)
    else $error("self-refresh exit pulse longer than one cycle");

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    a_asleep_is_sr: assert property (@(posedge clk) disable iff (!rst_n)
        ip_rh_rank_asleep[r] == (ip_rank_pwr[r] == PWR_SELF_REFRESH))
      else $error("refresh hold disagrees with rank %0d power state", r);
    a_sr_blocks_act: assert property (@(posedge clk) disable iff (!rst_n)
        ip_rh_rank_asleep[r] |->
        ip_sch_act_block[r*NUM_BG*NUM_BA+:NUM_BG*NUM_BA] == '1)
      else $error("acts to rank %0d not blocked in self-refresh", r);
    a_pd_only_pdx: assert property (@(posedge clk) disable iff (!rst_n)
        ip_sch_maint.valid && (ip_sch_maint.rank == RANK_W'(r)) &&
        (ip_rank_pwr[r] == PWR_DOWN) |-> ip_sch_maint.cmd == CMD_PDX)
      else $error("command other than PDX for powered-down rank %0d", r);
    a_sr_only_srx: assert property (@(posedge clk) disable iff (!rst_n)
        ip_sch_maint.valid && (ip_sch_maint.rank == RANK_W'(r)) &&
        (ip_rank_pwr[r] == PWR_SELF_REFRESH) |-> ip_sch_maint.cmd == CMD_SRX)
      else $error("command other than SRX for rank %0d in self-refresh", r);
    a_stop_wakes: assert property (@(posedge clk) disable iff (!rst_n)
        !ip_run |=> ip_rank_pwr[r] == PWR_ACTIVE)
      else $error("rank %0d in a power state while stopped", r);
  end
  a_rsp_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      mr_rsp_done |=> !mr_rsp_done)
    else $error("mailbox response longer than one cycle");

endmodule
