`timescale 1ns / 1ps

module tb_gate_reset;
  import qs_pkg::*;

  localparam int unsigned ID_W = 8;
  localparam int unsigned CMD_W = $bits(qs_dfi_cmd_t);
  localparam int unsigned SLOTS = NUM_SC * NUM_SLOTS;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RUN_CYCLES = 400;
  localparam int unsigned INIT_DELAY = 4;
  localparam real HALF_PERIOD = 1.389;

  logic clk;
  logic rst_n;

  logic [NUM_PORTS-1:0] s_axi_awready;
  logic [NUM_PORTS-1:0] s_axi_wready;
  logic [NUM_PORTS-1:0] s_axi_bvalid;
  logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_bid;
  logic [NUM_PORTS-1:0][1:0] s_axi_bresp;
  logic [NUM_PORTS-1:0] s_axi_arready;
  logic [NUM_PORTS-1:0] s_axi_rvalid;
  logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_rid;
  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata;
  logic [NUM_PORTS-1:0][1:0] s_axi_rresp;
  logic [NUM_PORTS-1:0] s_axi_rlast;
  logic [NUM_PORTS-1:0] s_axi_ruser;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [SLOTS*CMD_W-1:0] dfi_cmd;
  logic [SLOTS*PHASE_DATA_W-1:0] dfi_wrdata;
  logic [SLOTS-1:0] dfi_wrdata_en;
  logic [NUM_SC-1:0] dfi_reset_n;
  logic [NUM_SC-1:0] dfi_init_start;
  logic [NUM_SC-1:0] dfi_init_complete;
  logic [NUM_SC-1:0][INIT_DELAY-1:0] init_start_q;
  logic [SLOTS-1:0] slot_valid;

  integer cycle;
  integer errors;
  integer sc;
  integer slot;

  qs_ddrc u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axi_awvalid    ('0),
      .s_axi_awready    (s_axi_awready),
      .s_axi_awid       ('0),
      .s_axi_awaddr     ('0),
      .s_axi_awlen      ('0),
      .s_axi_awsize     ('0),
      .s_axi_awburst    ('0),
      .s_axi_awlock     ('0),
      .s_axi_awcache    ('0),
      .s_axi_awprot     ('0),
      .s_axi_awqos      ('0),
      .s_axi_wvalid     ('0),
      .s_axi_wready     (s_axi_wready),
      .s_axi_wdata      ('0),
      .s_axi_wstrb      ('0),
      .s_axi_wlast      ('0),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     ('1),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_arvalid    ('0),
      .s_axi_arready    (s_axi_arready),
      .s_axi_arid       ('0),
      .s_axi_araddr     ('0),
      .s_axi_arlen      ('0),
      .s_axi_arsize     ('0),
      .s_axi_arburst    ('0),
      .s_axi_arlock     ('0),
      .s_axi_arcache    ('0),
      .s_axi_arprot     ('0),
      .s_axi_arqos      ('0),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     ('1),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_ruser      (s_axi_ruser),
      .psel             (1'b0),
      .penable          (1'b0),
      .pwrite           (1'b0),
      .paddr            ('0),
      .pwdata           ('0),
      .pstrb            ('0),
      .pprot            ('0),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .dfi_cmd          (dfi_cmd),
      .dfi_wrdata       (dfi_wrdata),
      .dfi_wrdata_en    (dfi_wrdata_en),
      .dfi_rddata       ('0),
      .dfi_rddata_valid ('0),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // phy answers init_start a few cycles later
  always @(posedge clk) begin
    for (sc = 0; sc < NUM_SC; sc = sc + 1) begin
      init_start_q[sc] <= {init_start_q[sc][INIT_DELAY-2:0], dfi_init_start[sc]};
    end
  end

  assign dfi_init_complete = {init_start_q[1][INIT_DELAY-1], init_start_q[0][INIT_DELAY-1]};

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
