module qs_ras_dev
  import qs_pkg::*;
  import qs_ras_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic decay_tick,
    input logic err_valid,
    input ras_line_t err_line,

    input logic [MARK_CNT_W-1:0] threshold,
    input logic [ROW_CNT_W-1:0] rows_needed,
    output logic over
);

  logic [MARK_CNT_W-1:0] count_q;
  logic [ROW_CNT_W-1:0] rows_q;
  logic [LINE_SLOTS-1:0] line_valid_q;
  logic [LINE_PTR_W-1:0] line_ptr_q;
  ras_line_t [LINE_SLOTS-1:0] line_q;
  ras_row_t [ROW_SLOTS-1:0] row_q;

  logic forget;
  logic [MARK_CNT_W-1:0] count_base;
  logic [ROW_CNT_W-1:0] rows_base;
  logic [LINE_SLOTS-1:0] line_valid_base;
  logic [LINE_PTR_W-1:0] line_ptr_base;
  logic [LINE_SLOTS-1:0] line_match;
  logic [ROW_SLOTS-1:0] row_match;
  logic line_hit;
  logic row_hit;
  logic counted;
  logic new_row;
  logic store_row;
  logic state_en;
  ras_row_t err_row;

  assign err_row = '{bg: err_line.bg, ba: err_line.ba, row: err_line.row};

  // decay first, so an error in a decay cycle counts against the lowered state
  assign forget = decay_tick && (count_q[MARK_CNT_W-1:1] == '0);
  assign count_base = count_q - MARK_CNT_W'(decay_tick && (count_q != '0));
  assign rows_base = forget ? '0 : rows_q;
  assign line_valid_base = forget ? '0 : line_valid_q;
  assign line_ptr_base = forget ? '0 : line_ptr_q;

  // record lookups
  always_comb begin
    for (int unsigned i = 0; i < LINE_SLOTS; i++) begin
      line_match[i] = line_valid_base[i] && (line_q[i] == err_line);
    end
    for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
      row_match[i] = (ROW_CNT_W'(i) < rows_base) && (row_q[i] == err_row);
    end
  end

  assign line_hit  = |line_match;
  assign row_hit   = |row_match;
  assign counted   = err_valid && !line_hit;
  assign new_row   = counted && !row_hit && (rows_base < ROW_CNT_W'(ROW_SLOTS + 1));
  assign store_row = new_row && (rows_base < ROW_CNT_W'(ROW_SLOTS));
  assign state_en  = clear || decay_tick || counted;

  // counts and record state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      rows_q <= '0;
      line_valid_q <= '0;
      line_ptr_q <= '0;
    end else if (state_en) begin
      if (clear) begin
        count_q <= '0;
        rows_q <= '0;
        line_valid_q <= '0;
        line_ptr_q <= '0;
      end else begin
        count_q <= count_base + MARK_CNT_W'(counted && (count_base != '1));
        rows_q <= rows_base + ROW_CNT_W'(new_row);
        line_valid_q <= line_valid_base | (LINE_SLOTS'(counted) << line_ptr_base);
        line_ptr_q <= line_ptr_base + LINE_PTR_W'(counted);
      end
    end
  end

  // record contents, qualified by the valid bits and the row count
  always_ff @(posedge clk) begin
    if (counted && !clear) line_q[line_ptr_base] <= err_line;
    if (store_row && !clear) row_q[rows_base[ROW_SLOT_W-1:0]] <= err_row;
  end

  assign over = (count_q >= threshold) && (rows_q >= rows_needed);

endmodule
