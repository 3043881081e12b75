`timescale 1ns / 1ps

module tb_gate_reset;
  import qs_pkg::*;

  localparam int unsigned RUN_CYCLES = 400;

  `include "tb_gate_ddrc.svh"

  logic [SLOTS-1:0] slot_valid;

  // inputs held idle
  assign s_axi_awvalid = '0;
  assign s_axi_awid = '0;
  assign s_axi_awaddr = '0;
  assign s_axi_awsize = '0;
  assign s_axi_awburst = '0;
  assign s_axi_wvalid = '0;
  assign s_axi_wdata = '0;
  assign s_axi_wstrb = '0;
  assign s_axi_wlast = '0;
  assign s_axi_arvalid = '0;
  assign s_axi_arid = '0;
  assign s_axi_araddr = '0;
  assign s_axi_arsize = '0;
  assign s_axi_arburst = '0;
  assign psel = 1'b0;
  assign penable = 1'b0;
  assign pwrite = 1'b0;
  assign paddr = '0;
  assign pwdata = '0;
  assign pstrb = '0;
  assign dfi_rddata = '0;
  assign dfi_rddata_valid = '0;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign slot_valid[s] = dfi_cmd[s*CMD_W+CMD_W-1];
  end

  task automatic check_known(input string name, input logic [63:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        if (errors < 20) begin
          $display("FAIL gate reset: cycle %0d rst_n %b %0s[%0d] is %b", cycle, rst_n, name, i,
                   value[i]);
        end
        errors = errors + 1;
      end
    end
  endtask

  // control outputs sampled in the middle of every cycle
  always @(negedge clk) begin
    if (cycle >= 2) begin
      check_known("s_axi_awready", 64'(s_axi_awready), NUM_PORTS);
      check_known("s_axi_wready", 64'(s_axi_wready), NUM_PORTS);
      check_known("s_axi_bvalid", 64'(s_axi_bvalid), NUM_PORTS);
      check_known("s_axi_arready", 64'(s_axi_arready), NUM_PORTS);
      check_known("s_axi_rvalid", 64'(s_axi_rvalid), NUM_PORTS);
      check_known("pready", 64'(pready), 1);
      check_known("pslverr", 64'(pslverr), 1);
      check_known("irq", 64'(irq), 1);
      check_known("dfi_cmd.valid", 64'(slot_valid), SLOTS);
      check_known("dfi_wrdata_en", 64'(dfi_wrdata_en), SLOTS);
      check_known("dfi_reset_n", 64'(dfi_reset_n), NUM_SC);
      check_known("dfi_init_start", 64'(dfi_init_start), NUM_SC);
    end

    // in reset every ready, valid and enable is low, and so are irq and dfi_reset_n
    if (cycle >= 2 && !rst_n) begin
      if ({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, pready, irq,
           slot_valid, dfi_wrdata_en, dfi_reset_n} !== '0) begin
        if (errors < 20) begin
          $display("FAIL gate reset: cycle %0d in reset, an output is not low", cycle);
        end
        errors = errors + 1;
      end
    end
    cycle = cycle + 1;
  end

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    if (errors != 0) begin
      $display("FAIL gate reset: %0d unknown control output samples in %0d cycles", errors, cycle);
      $finish(1);
    end
    $display("PASS gate reset: every control output known for %0d cycles, %0d in reset", cycle - 2,
             RESET_CYCLES);
    $finish(0);
  end

endmodule
