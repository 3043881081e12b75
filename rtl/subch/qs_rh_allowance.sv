module qs_rh_allowance
  import qs_pkg::*;
#(
    parameter int unsigned ACT_CNT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [9:0] raa_ref_dec,
    input logic [NUM_SRC-1:0][3:0] weight,

    output logic [NUM_SRC-1:0][ACT_CNT_W-1:0] allowance_q
);

  localparam int unsigned DEC_W = 10;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned DIVIDEND_W = DEC_W + WEIGHT_W;
  localparam int unsigned DIVISOR_W = WEIGHT_W + SRC_W;
  localparam int unsigned STEP_W = 4;

  // one shared restoring divider forms floor(raa_ref_dec * weight / weight sum) for each source
  // in turn, a bit a cycle, and starts over after the last source, because the settings can
  // change at run time
  logic [SRC_W-1:0] src_q;
  logic [STEP_W-1:0] step_q;
  logic busy_q;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [DIVISOR_W-1:0] remainder_q;

  logic [DIVISOR_W-1:0] weight_sum;
  logic [DIVIDEND_W-1:0] dividend;
  logic [DIVISOR_W:0] doubled;
  logic [DIVISOR_W+1:0] less;
  logic last_step;

  assign weight_sum = ((DIVISOR_W'(weight[0]) + DIVISOR_W'(weight[1])) +
                       (DIVISOR_W'(weight[2]) + DIVISOR_W'(weight[3]))) + DIVISOR_W'(weight[4]);
  assign dividend = DIVIDEND_W'(raa_ref_dec) * DIVIDEND_W'(weight[src_q]);
  assign doubled = {remainder_q, dividend_q[DIVIDEND_W-1]};
  assign less = {1'b0, doubled} - {2'b0, divisor_q};
  assign last_step = (step_q == STEP_W'(DIVIDEND_W - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_q       <= '0;
      step_q      <= '0;
      busy_q      <= 1'b0;
      dividend_q  <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      allowance_q <= '0;
    end else if (!busy_q) begin
      busy_q      <= 1'b1;
      step_q      <= '0;
      dividend_q  <= dividend;
      divisor_q   <= weight_sum;
      remainder_q <= '0;
    end else begin
      // the quotient bits replace the dividend bits as they shift out
      dividend_q  <= {dividend_q[DIVIDEND_W-2:0], !less[DIVISOR_W+1]};
      remainder_q <= less[DIVISOR_W+1] ? DIVISOR_W'(doubled) : DIVISOR_W'(less);
      step_q      <= step_q + 1'b1;
      if (last_step) begin
        busy_q <= 1'b0;
        src_q  <= (src_q == SRC_W'(NUM_SRC - 1)) ? '0 : src_q + 1'b1;
        if (divisor_q == '0) begin
          allowance_q[src_q] <= '0;
        end else if ({dividend_q[DIVIDEND_W-2:0], !less[DIVISOR_W+1]} > DIVIDEND_W'({ACT_CNT_W{1'b1}})) begin
          allowance_q[src_q] <= '1;
        end else begin
          allowance_q[src_q] <= ACT_CNT_W'({dividend_q[DIVIDEND_W-2:0], !less[DIVISOR_W+1]});
        end
      end
    end
  end

endmodule
