`timescale 1ns / 1ps

module tb_gate_smoke;
  import qs_pkg::*;

  localparam int unsigned BURST_W = NUM_SLOTS * PHASE_DATA_W;
  localparam int unsigned BANK_W = RANK_W + BG_W + BA_W;
  localparam int unsigned KEY_W = BANK_W + ROW_W + COL_W;
  localparam int unsigned LINES = 64;
  localparam int unsigned PENDING = 16;
  localparam int unsigned RING = 1024;
  localparam int unsigned TIMEOUT_CYCLES = 30000;
  localparam logic APB_READ = 1'b0;
  localparam logic APB_WRITE = 1'b1;

  `include "tb_gate_ddrc.svh"

  qs_timing_cfg_t timing;
  logic [APB_DATA_W-1:0] apb_read_data;

  // full lines, incrementing bursts
  assign s_axi_awsize = {NUM_PORTS{3'd6}};
  assign s_axi_awburst = {NUM_PORTS{2'd1}};
  assign s_axi_wstrb = '1;
  assign s_axi_wlast = '1;
  assign s_axi_arsize = {NUM_PORTS{3'd6}};
  assign s_axi_arburst = {NUM_PORTS{2'd1}};
  assign pstrb = 4'hf;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      $display("FAIL gate smoke: timeout after %0d cycles", cycle);
      $finish(1);
    end
  end

  // dram model per subchannel
  // Every DUT output is sampled and every input driven at the falling edge, because the
  // netlist has no delays and its flops would race a testbench that acts on the rising edge.
  for (genvar s = 0; s < NUM_SC; s++) begin : g_dram
    logic [ROW_W-1:0] open_row[1<<BANK_W];
    logic [KEY_W-1:0] line_key[LINES];
    logic [BURST_W-1:0] line_data[LINES];
    integer line_count;
    integer hit_count;
    logic [KEY_W-1:0] wr_key[PENDING];
    longint wr_start[PENDING];
    integer wr_head;
    integer wr_tail;
    integer wr_phase;
    logic [BURST_W-1:0] wr_burst;
    logic [PHASE_DATA_W-1:0] ring_data[RING];
    logic ring_valid[RING];

    function automatic integer find(input logic [KEY_W-1:0] key);
      find = -1;
      for (int i = 0; i < line_count; i++) begin
        if (line_key[i] == key) find = i;
      end
    endfunction

    initial begin
      line_count = 0;
      hit_count = 0;
      wr_head = 0;
      wr_tail = 0;
      wr_phase = 0;
      for (int i = 0; i < RING; i++) ring_valid[i] = 1'b0;
    end

    always @(negedge clk) begin
      qs_dfi_cmd_t cmd;
      logic [BANK_W-1:0] bank;
      logic [KEY_W-1:0] key;
      logic [BURST_W-1:0] data;
      longint ck;
      integer index;

      if (rst_n) begin
        // commands of this cycle
        for (int k = 0; k < NUM_SLOTS; k++) begin
          cmd  = dfi_cmd[(s*NUM_SLOTS+k)*CMD_W+:CMD_W];
          bank = {cmd.rank, cmd.bg, cmd.ba};
          key  = {bank, open_row[bank], cmd.col};
          ck   = 8 * longint'(cycle) + k;
          if (cmd.valid === 1'b1 && cmd.cmd == CMD_ACT) open_row[bank] = cmd.row;
          if (cmd.valid === 1'b1 && (cmd.cmd == CMD_RD || cmd.cmd == CMD_MRR)) begin
            index = find(key);
            data  = (index >= 0 && cmd.cmd == CMD_RD) ? line_data[index] : '0;
            if (index >= 0 && cmd.cmd == CMD_RD) hit_count = hit_count + 1;
            for (int i = 0; i < NUM_SLOTS; i++) begin
              if (ring_valid[(ck+timing.cl+timing.phy_rdlat+i)%RING]) begin
                $display("FAIL gate smoke: sc %0d cycle %0d read data phases overlap", s, cycle);
                errors = errors + 1;
              end
              ring_data[(ck+timing.cl+timing.phy_rdlat+i)%RING] = data[i*PHASE_DATA_W+:PHASE_DATA_W];
              ring_valid[(ck+timing.cl+timing.phy_rdlat+i)%RING] = 1'b1;
            end
          end
          if (cmd.valid === 1'b1 && cmd.cmd == CMD_WR) begin
            wr_key[wr_tail%PENDING] = key;
            wr_start[wr_tail%PENDING] = ck + timing.cwl + timing.phy_wrlat;
            wr_tail = wr_tail + 1;
          end
        end

        // write data of this cycle, eight phases per burst in command order
        for (int k = 0; k < NUM_SLOTS; k++) begin
          ck = 8 * longint'(cycle) + k;
          if (dfi_wrdata_en[s*NUM_SLOTS+k] === 1'b1) begin
            if (wr_head == wr_tail) begin
              $display("FAIL gate smoke: sc %0d cycle %0d write data without a WR", s, cycle);
              errors = errors + 1;
            end else begin
              if (ck != wr_start[wr_head%PENDING] + wr_phase) begin
                $display("FAIL gate smoke: sc %0d write phase %0d at CK %0d, expected %0d", s,
                         wr_phase, ck, wr_start[wr_head%PENDING] + wr_phase);
                errors = errors + 1;
              end
              wr_burst[wr_phase*PHASE_DATA_W+:PHASE_DATA_W] =
                  dfi_wrdata[(s*NUM_SLOTS+k)*PHASE_DATA_W+:PHASE_DATA_W];
              wr_phase = wr_phase + 1;
              if (wr_phase == NUM_SLOTS) begin
                index = find(wr_key[wr_head%PENDING]);
                if (index < 0) begin
                  index = line_count;
                  line_count = line_count + 1;
                end
                line_key[index]  = wr_key[wr_head%PENDING];
                line_data[index] = wr_burst;
                wr_phase = 0;
                wr_head = wr_head + 1;
              end
            end
          end
        end
      end

      // read data of this cycle
      for (int k = 0; k < NUM_SLOTS; k++) begin
        ck = 8 * longint'(cycle) + k;
        dfi_rddata[(s*NUM_SLOTS+k)*PHASE_DATA_W+:PHASE_DATA_W] <= ring_data[ck%RING];
        dfi_rddata_valid[s*NUM_SLOTS+k] <= rst_n && ring_valid[ck%RING];
        ring_valid[ck%RING] = 1'b0;
      end
    end
  end

  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    if (write) pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #0.1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #0.1;
    end
    if (!write) apb_read_data = prdata;
    if (write && pslverr !== 1'b0) begin
      $display("FAIL gate smoke: apb write 0x%03h answered PSLVERR %b", addr, pslverr);
      errors = errors + 1;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // register values of the default testbench configuration, performance timing set
  task automatic program_config();
    logic [31:0] regs[11];
    apb(APB_WRITE, 12'h020, {22'd0, PAGE_OPEN, REF_1X_AB, ECC_CORRECT, DENS_16GB, 1'b0, 1'b1});
    apb(APB_WRITE, 12'h024, {16'd0, timing.phy_rdlat, 2'd0, timing.phy_wrlat});
    apb(APB_WRITE, 12'h030, {2'd0, 6'd4, 2'd0, 6'd1, 2'd0, 6'd13, 2'd0, 6'd0});
    apb(APB_WRITE, 12'h034, {2'd0, 6'd6, 5'd0, 3'd0, 2'd0, 6'd0, 2'd0, 6'd14});
    for (int i = 0; i < 5; i++) apb(APB_WRITE, 12'h038 + 12'(4 * i), 32'd0);
    regs[0]  = {timing.rp, timing.rcd, timing.cwl, timing.cl};
    regs[1]  = {timing.faw, timing.wr, timing.rtp, timing.ras};
    regs[2]  = {timing.ccd_s, timing.rrd_l, timing.rrd_s, timing.rc};
    regs[3]  = {timing.wtr_l, timing.wtr_s, timing.ccd_l_wr, timing.ccd_l};
    regs[4]  = {timing.mrr, timing.mrd, timing.rtrs, timing.rtw};
    regs[5]  = {4'd0, timing.rfc2, 4'd0, timing.rfc1};
    regs[6]  = {8'd0, timing.refsbrd, 4'd0, timing.rfcsb};
    regs[7]  = {timing.refi2, timing.refi1};
    regs[8]  = {4'd0, timing.rfmsb, 4'd0, timing.rfmab};
    regs[9]  = {timing.pd, timing.xp, 4'd0, timing.xs};
    regs[10] = {8'd0, timing.zqlat, timing.zqcal};
    for (int i = 0; i < 11; i++) apb(APB_WRITE, 12'h060 + 12'(4 * i), regs[i]);
    apb(APB_WRITE, 12'h090, {24'd0, 4'd4, 4'd4});
    apb(APB_WRITE, 12'h0A0, {6'd0, 10'h060, 6'd0, 10'h020});
    apb(APB_WRITE, 12'h0A4, {22'd0, 10'h020});
    apb(APB_WRITE, 12'h0A8, {16'h0400, 16'h0300});
    apb(APB_WRITE, 12'h0B0, 32'h10081030);
    apb(APB_WRITE, 12'h0B4, 32'h01000008);
    for (int p = 0; p < NUM_PORTS; p++) apb(APB_WRITE, 12'h0C0 + 12'(4 * p), 32'h00040421);
    apb(APB_WRITE, 12'h100, 32'h00030400);
    apb(APB_WRITE, 12'h0F0, {11'd0, 5'd3, 16'd16});
    apb(APB_WRITE, 12'h0F4, {16'd0, 16'd16});
    apb(APB_WRITE, 12'h300, 32'h0000);
    apb(APB_WRITE, 12'h304, 32'h0802);
    apb(APB_WRITE, 12'h308, 32'h2004);
  endtask

  function automatic logic [AXI_DATA_W-1:0] pattern(input int port);
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      pattern[i*32+:32] = 32'h9e3779b9 * (port * 16 + i + 1);
    end
  endfunction

  task automatic write_line(input int port, input logic [AXI_ADDR_W-1:0] addr);
    logic aw_done;
    logic w_done;
    @(negedge clk);
    s_axi_awvalid[port] = 1'b1;
    s_axi_awid[port] = ID_W'(port + 1);
    s_axi_awaddr[port] = addr;
    s_axi_wvalid[port] = 1'b1;
    s_axi_wdata[port] = pattern(port);
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!(aw_done && w_done)) begin
      #0.1;
      if (s_axi_awvalid[port] && s_axi_awready[port] === 1'b1) aw_done = 1'b1;
      if (s_axi_wvalid[port] && s_axi_wready[port] === 1'b1) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) s_axi_awvalid[port] = 1'b0;
      if (w_done) s_axi_wvalid[port] = 1'b0;
    end
    #0.1;
    while (s_axi_bvalid[port] !== 1'b1) begin
      @(negedge clk);
      #0.1;
    end
    if (s_axi_bresp[port] !== 2'b00 || s_axi_bid[port] !== ID_W'(port + 1)) begin
      $display("FAIL gate smoke: port %0d B resp %b id %0d", port, s_axi_bresp[port],
               s_axi_bid[port]);
      errors = errors + 1;
    end
    @(negedge clk);
  endtask

  task automatic read_line(input int port, input logic [AXI_ADDR_W-1:0] addr);
    @(negedge clk);
    s_axi_arvalid[port] = 1'b1;
    s_axi_arid[port] = ID_W'(port + 1);
    s_axi_araddr[port] = addr;
    #0.1;
    while (s_axi_arready[port] !== 1'b1) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    s_axi_arvalid[port] = 1'b0;
    #0.1;
    while (s_axi_rvalid[port] !== 1'b1) begin
      @(negedge clk);
      #0.1;
    end
    if (s_axi_rdata[port] !== pattern(port) || s_axi_rresp[port] !== 2'b00 ||
        s_axi_rlast[port] !== 1'b1 || s_axi_ruser[port] !== 1'b0 ||
        s_axi_rid[port] !== ID_W'(port + 1)) begin
      $display("FAIL gate smoke: port %0d R data %s resp %b last %b poison %b id %0d", port,
               s_axi_rdata[port] === pattern(port) ? "match" : "mismatch", s_axi_rresp[port],
               s_axi_rlast[port], s_axi_ruser[port], s_axi_rid[port]);
      errors = errors + 1;
    end
    @(negedge clk);
  endtask

  initial begin
    logic [31:0] status;
    integer init_cycle;
    timing = '0;
    timing.cl = 48;
    timing.cwl = 46;
    timing.rcd = 47;
    timing.rp = 47;
    timing.ras = 93;
    timing.rc = 140;
    timing.rrd_s = 8;
    timing.rrd_l = 15;
    timing.faw = 32;
    timing.ccd_s = 8;
    timing.ccd_l = 15;
    timing.ccd_l_wr = 58;
    timing.wtr_s = 8;
    timing.wtr_l = 29;
    timing.rtp = 22;
    timing.wr = 87;
    timing.rfc1 = 850;
    timing.rfc2 = 461;
    timing.rfcsb = 375;
    timing.refi1 = 11232;
    timing.refi2 = 5616;
    timing.rtw = 14;
    timing.rtrs = 2;
    timing.mrd = 34;
    timing.mrr = 34;
    timing.refsbrd = 87;
    timing.rfmab = 850;
    timing.rfmsb = 375;
    timing.xs = 870;
    timing.xp = 22;
    timing.pd = 22;
    timing.zqcal = 2880;
    timing.zqlat = 87;
    timing.phy_wrlat = 8;
    timing.phy_rdlat = 16;

    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    s_axi_awvalid = '0;
    s_axi_awid = '0;
    s_axi_awaddr = '0;
    s_axi_wvalid = '0;
    s_axi_wdata = '0;
    s_axi_arvalid = '0;
    s_axi_arid = '0;
    s_axi_araddr = '0;
    init_start_q = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // bring-up
    program_config();
    apb(APB_WRITE, 12'h004, 32'h1);
    init_cycle = cycle;
    status = '0;
    while (status[3] !== 1'b1) begin
      repeat (16) @(negedge clk);
      apb(APB_READ, 12'h008, '0);
      status = apb_read_data;
      if (status[1] !== 1'b0) begin
        $display("FAIL gate smoke: start refused, STATUS 0x%08h", status);
        $finish(1);
      end
    end
    $display("gate smoke: INIT_DONE %0d cycles after START", cycle - init_cycle);

    // A read that finds its full-line write still queued is answered from the write buffer, so
    // the reads wait until every line has reached the dram model.
    for (int p = 0; p < NUM_PORTS; p++) write_line(p, AXI_ADDR_W'((p * 9 + 1) * 64));
    while (g_dram[0].line_count + g_dram[1].line_count < NUM_PORTS) @(negedge clk);
    $display("gate smoke: %0d lines written to dram by cycle %0d", NUM_PORTS, cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_line(p, AXI_ADDR_W'((p * 9 + 1) * 64));
      $display("gate smoke: port %0d read back at cycle %0d", p, cycle);
    end
    if (g_dram[0].hit_count + g_dram[1].hit_count != NUM_PORTS) begin
      $display("FAIL gate smoke: %0d reads reached a written line in dram, expected %0d",
               g_dram[0].hit_count + g_dram[1].hit_count, NUM_PORTS);
      errors = errors + 1;
    end

    // $finish lets the simulator run on to the end of the time step, so the verdicts are exclusive
    if (errors != 0)
      $display("FAIL gate smoke: %0d errors in %0d cycles", errors, cycle);
    else
      $display("PASS gate smoke: init, then a write and a read-back from dram on each of %0d ports in %0d cycles",
               NUM_PORTS, cycle);
    $finish;
  end

endmodule
