`timescale 1ns / 1ps

module tb_gate_init_power;
  import qs_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RUN_CYCLES = 400;
  localparam int unsigned INIT_DELAY = 4;
  localparam real HALF_PERIOD = 1.389;

  logic clk;
  logic rst_n;
  qs_cfg_t cfg;

  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_init_complete;
  qs_maint_req_t ip_sch_maint;
  logic ip_run;
  logic ip_qa_hold;
  logic [NUM_RANKS-1:0] ip_rh_rank_asleep;
  logic [NUM_BANKS-1:0] ip_sch_act_block;
  qs_mr_rsp_t sc_reg_mr_rsp;
  logic ip_init_done;
  logic ip_sr_active;
  qs_pwr_state_e [NUM_RANKS-1:0] ip_rank_pwr;
  logic ip_sr_entry_pulse;
  logic ip_sr_exit_pulse;
  logic [INIT_DELAY-1:0] init_start_q;
  logic maint_ack;

  integer cycle;
  integer errors;

  qs_init_power u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .ip_sch_maint     (ip_sch_maint),
      .sch_ip_maint_ack (maint_ack),
      .ip_run           (ip_run),
      .ip_qa_hold       (ip_qa_hold),
      .cq_empty         (1'b1),
      .cq_rank_busy     ('0),
      .te_all_idle      (1'b1),
      .rh_ip_rank_want  ('0),
      .rh_ip_sre_block  ('0),
      .ip_rh_rank_asleep(ip_rh_rank_asleep),
      .ip_sch_act_block (ip_sch_act_block),
      .reg_sc_mr_req    ('0),
      .sc_reg_mr_rsp    (sc_reg_mr_rsp),
      .phy_ip_mrr_valid (1'b0),
      .phy_ip_mrr_data  ('0),
      .ip_init_done     (ip_init_done),
      .ip_sr_active     (ip_sr_active),
      .ip_rank_pwr      (ip_rank_pwr),
      .ip_sr_entry_pulse(ip_sr_entry_pulse),
      .ip_sr_exit_pulse (ip_sr_exit_pulse)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // the phy answers init_start a few cycles later, and the scheduler takes every
  // maintenance command at once
  always @(posedge clk) init_start_q <= {init_start_q[INIT_DELAY-2:0], dfi_init_start};
  assign dfi_init_complete = init_start_q[INIT_DELAY-1];
  assign maint_ack = ip_sch_maint.valid;

  task automatic check_known(input string name, input logic [127:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        if (errors < 20) begin
          $display("FAIL gate init_power: cycle %0d rst_n %b %0s[%0d] is %b", cycle, rst_n, name,
                   i, value[i]);
        end
        errors = errors + 1;
      end
    end
  endtask

  // every output sampled in the middle of every cycle
  always @(negedge clk) begin
    if (cycle >= 2) begin
      check_known("dfi_reset_n", 128'(dfi_reset_n), 1);
      check_known("dfi_init_start", 128'(dfi_init_start), 1);
      check_known("ip_sch_maint", 128'(ip_sch_maint), $bits(ip_sch_maint));
      check_known("ip_run", 128'(ip_run), 1);
      check_known("ip_qa_hold", 128'(ip_qa_hold), 1);
      check_known("ip_rh_rank_asleep", 128'(ip_rh_rank_asleep), NUM_RANKS);
      check_known("ip_sch_act_block", 128'(ip_sch_act_block), NUM_BANKS);
      check_known("sc_reg_mr_rsp", 128'(sc_reg_mr_rsp), $bits(sc_reg_mr_rsp));
      check_known("ip_init_done", 128'(ip_init_done), 1);
      check_known("ip_sr_active", 128'(ip_sr_active), 1);
      check_known("ip_rank_pwr", 128'(ip_rank_pwr), $bits(ip_rank_pwr));
      check_known("ip_sr_entry_pulse", 128'(ip_sr_entry_pulse), 1);
      check_known("ip_sr_exit_pulse", 128'(ip_sr_exit_pulse), 1);
    end

    // in reset dfi_reset_n is low and no maintenance command is offered
    if (cycle >= 2 && !rst_n && (dfi_reset_n !== 1'b0 || ip_sch_maint.valid !== 1'b0)) begin
      if (errors < 20) begin
        $display("FAIL gate init_power: cycle %0d in reset, dfi_reset_n %b maint valid %b", cycle,
                 dfi_reset_n, ip_sch_maint.valid);
      end
      errors = errors + 1;
    end
    cycle = cycle + 1;
  end

  // a zero configuration with start set
  initial begin
    cycle  = 0;
    errors = 0;
    init_start_q = '0;
    cfg = '0;
    cfg.start = 1'b1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    if (errors != 0) begin
      $display("FAIL gate init_power: %0d unknown or wrong output samples in %0d cycles", errors,
               cycle);
    end else begin
      $display("PASS gate init_power: every output known for %0d cycles, %0d of them in reset",
               cycle - 2, RESET_CYCLES);
    end
    $finish(0);
  end

endmodule
