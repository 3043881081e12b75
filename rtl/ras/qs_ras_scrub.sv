module qs_ras_scrub
  import qs_pkg::*;
  import qs_ras_pkg::*;
#(
    parameter int unsigned SCRUB_ROW_W = ROW_W
) (
    input logic clk,
    input logic rst_n,
    input logic scrub_en,
    input logic [SCRUB_TIMER_W-1:0] scrub_interval,
    input qs_density_e density,
    input logic rank2,

    output logic         [NUM_SC-1:0] ras_qa_rd_valid,
    input  logic         [NUM_SC-1:0] ras_qa_rd_ready,
    output qs_line_req_t [NUM_SC-1:0] ras_qa_rd_req,

    output logic [SWEEP_W-1:0] sweeps,
    output logic behind
);

  logic enable;
  logic [SCRUB_TIMER_W-1:0] timer_q;
  logic [SCRUB_TIMER_W-1:0] period_last;
  logic due;
  logic pending_q;
  logic behind_q;
  logic behind_next;
  logic [NUM_SC-1:0] valid_q;
  logic [NUM_SC-1:0] urgent_q;
  logic [NUM_SC-1:0] sc_free;
  logic all_free;
  logic line_done;
  logic issue;
  logic last_q;
  logic [SWEEP_W-1:0] sweeps_q;
  qs_dram_addr_t pos_q;
  qs_dram_addr_t pos_next;
  qs_dram_addr_t addr_q;
  qs_dram_addr_t pos_legal;
  logic pos_last;

  // sweep limits from the configuration
  logic [4:0] row_bits;
  logic [ROW_W-1:0] row_mask;
  logic [BA_W-1:0] ba_mask;
  logic [RANK_W-1:0] rank_max;

  assign enable = scrub_en;

  always_comb begin
    row_bits = qs_row_bits(density);
    if (row_bits > 5'(SCRUB_ROW_W)) row_bits = 5'(SCRUB_ROW_W);
    row_mask = ROW_W'((32'd1 << row_bits) - 32'd1);
    ba_mask  = BA_W'((32'd1 << qs_ba_bits(density)) - 32'd1);
    rank_max = rank2;
  end

  // read period
  assign period_last = (scrub_interval == '0) ? '0 : scrub_interval - 1'b1;
  assign due = enable && (timer_q >= period_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timer_q <= '0;
    else if (!enable || due) timer_q <= '0;
    else timer_q <= timer_q + 1'b1;
  end

  // one line at a time, offered to both subchannels
  always_comb begin
    for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
      sc_free[sc] = !valid_q[sc] || ras_qa_rd_ready[sc];
    end
  end

  assign all_free = &sc_free;
  assign line_done = (valid_q != '0) && all_free;
  assign issue = enable && all_free && (due || pending_q);

  // behind from a read falling due with the previous one still waiting, until
  // a read is issued on time again
  always_comb begin
    behind_next = behind_q;
    if (!enable) behind_next = 1'b0;
    else if (due && !all_free) behind_next = 1'b1;
    else if (due && !pending_q) behind_next = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      behind_q  <= 1'b0;
    end else begin
      pending_q <= enable && !issue && (due || pending_q);
      behind_q  <= behind_next;
    end
  end

  // stale fields from an earlier configuration are masked off
  always_comb begin
    pos_legal = pos_q;
    pos_legal.rank = pos_q.rank & rank_max;
    pos_legal.ba = pos_q.ba & ba_mask;
    pos_legal.row = pos_q.row & row_mask;
  end

  // column, bank group, bank, row, rank, from fastest to slowest
  always_comb begin
    logic carry;
    pos_next = pos_legal;
    pos_next.col = pos_legal.col + 1'b1;
    carry = (pos_legal.col == '1);
    if (carry) begin
      pos_next.bg = pos_legal.bg + 1'b1;
      carry = (pos_legal.bg == '1);
    end
    if (carry) begin
      pos_next.ba = (pos_legal.ba == ba_mask) ? '0 : pos_legal.ba + 1'b1;
      carry = (pos_legal.ba == ba_mask);
    end
    if (carry) begin
      pos_next.row = (pos_legal.row == row_mask) ? '0 : pos_legal.row + 1'b1;
      carry = (pos_legal.row == row_mask);
    end
    if (carry) begin
      pos_next.rank = (pos_legal.rank == rank_max) ? '0 : pos_legal.rank + 1'b1;
      carry = (pos_legal.rank == rank_max);
    end
    pos_last = carry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q  <= '0;
      last_q <= 1'b0;
    end else if (!enable) begin
      pos_q <= '0;
    end else if (issue) begin
      pos_q  <= pos_next;
      last_q <= pos_last;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) addr_q <= pos_legal;
  end

  // requests, whose urgent bit may rise while they wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      urgent_q <= '0;
    end else begin
      for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
        if (issue) begin
          valid_q[sc]  <= 1'b1;
          urgent_q[sc] <= behind_next;
        end else if (valid_q[sc] && ras_qa_rd_ready[sc]) begin
          valid_q[sc]  <= 1'b0;
          urgent_q[sc] <= 1'b0;
        end else if (valid_q[sc] && behind_next) begin
          urgent_q[sc] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
      ras_qa_rd_req[sc] = '0;
      ras_qa_rd_req[sc].urgent = urgent_q[sc];
      ras_qa_rd_req[sc].cls = CLS_SCRUB;
      ras_qa_rd_req[sc].src = SRC_RAS;
      ras_qa_rd_req[sc].addr = addr_q;
    end
  end

  assign ras_qa_rd_valid = valid_q;

  // completed sweeps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweeps_q <= '0;
    else if (line_done && last_q) sweeps_q <= sweeps_q + 1'b1;
  end

  assign sweeps = sweeps_q;
  assign behind = behind_q;

endmodule
