module qs_ras_wb
  import qs_pkg::*;
  import qs_ras_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          wb_req_valid,
    input qs_dram_addr_t wb_req_addr,

    output logic         ras_qa_wr_valid,
    input  logic         ras_qa_wr_ready,
    output qs_line_req_t ras_qa_wr_req,

    output logic wb_drop
);

  // a collapsing queue, entry 0 is the head
  logic [WB_DEPTH-1:0] valid_q;
  qs_dram_addr_t [WB_DEPTH-1:0] addr_q;
  logic [WB_DEPTH-1:0] valid_shift;
  qs_dram_addr_t [WB_DEPTH-1:0] addr_shift;
  logic [WB_DEPTH-1:0] valid_next;
  logic [WB_DEPTH-1:0] match;
  logic pop;
  logic merged;
  logic push;

  // a request for a line already waiting is absorbed, and an entry leaving
  // in this cycle still counts as waiting
  always_comb begin
    for (int unsigned i = 0; i < WB_DEPTH; i++) begin
      match[i] = valid_q[i] && (addr_q[i] == wb_req_addr);
    end
  end

  assign pop = valid_q[0] && ras_qa_wr_ready;
  assign merged = |match;
  assign push = wb_req_valid && !merged && !valid_q[WB_DEPTH-1];
  assign wb_drop = wb_req_valid && !merged && valid_q[WB_DEPTH-1];

  always_comb begin
    valid_shift = pop ? (valid_q >> 1) : valid_q;
    for (int unsigned i = 0; i < WB_DEPTH; i++) begin
      if (pop && i < WB_DEPTH - 1) addr_shift[i] = addr_q[i+1];
      else addr_shift[i] = addr_q[i];
    end
    valid_next = valid_shift;
    if (push) valid_next = {valid_shift[WB_DEPTH-2:0], 1'b1};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else if (pop || push) valid_q <= valid_next;
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < WB_DEPTH; i++) begin
      if (push && valid_next[i] && !valid_shift[i]) addr_q[i] <= wb_req_addr;
      else if (pop) addr_q[i] <= addr_shift[i];
    end
  end

  // a zero-strobe write, which the command queue serves as a read-modify-write
  always_comb begin
    ras_qa_wr_req = '0;
    ras_qa_wr_req.is_write = 1'b1;
    ras_qa_wr_req.full = 1'b0;
    ras_qa_wr_req.cls = CLS_SCRUB;
    ras_qa_wr_req.src = SRC_RAS;
    ras_qa_wr_req.addr = addr_q[0];
  end

  assign ras_qa_wr_valid = valid_q[0];

endmodule
