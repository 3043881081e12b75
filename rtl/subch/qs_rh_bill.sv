module qs_rh_bill
  import qs_pkg::*;
#(
    parameter int unsigned ACT_CNT_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic              act_valid,
    input logic [RANK_W-1:0] act_rank,
    input logic [  BA_W-1:0] act_ba,
    input logic [ SRC_W-1:0] act_src,

    input logic                  rfm_valid,
    input logic                  rfm_all_bank,
    input logic [    RANK_W-1:0] rfm_rank,
    input logic [      BA_W-1:0] rfm_ba,
    input logic [RFM_COST_W-1:0] rfm_cycles,

    output qs_service_t rh_qa_service
);

  // acts of every bank group summed per bank index, because an rfm always covers a whole index
  localparam int unsigned SUM_W = ACT_CNT_W + BA_W;

  typedef logic [NUM_SRC-1:0][ACT_CNT_W-1:0] src_counts_t;

  src_counts_t [NUM_RANKS-1:0][NUM_BA-1:0] count_q;
  src_counts_t [NUM_RANKS-1:0][NUM_BA-1:0] count_d;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] covered;

  logic sum_valid_q;
  logic [RFM_COST_W-1:0] sum_cycles_q;
  logic [NUM_SRC-1:0][SUM_W-1:0] sum_q;
  logic [NUM_SRC-1:0][SUM_W-1:0] sum_d;

  // counts with the act of this cycle, which precedes an rfm acknowledged with it
  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned i = 0; i < NUM_BA; i++) begin
        covered[r][i] = rfm_valid && (rfm_rank == RANK_W'(r)) && (rfm_all_bank || rfm_ba == BA_W'(i));
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          count_d[r][i][s] = count_q[r][i][s];
          if (act_valid && act_rank == RANK_W'(r) && act_ba == BA_W'(i) && act_src == SRC_W'(s) &&
              count_q[r][i][s] != '1)
            count_d[r][i][s] = count_q[r][i][s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!run) begin
      count_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        for (int unsigned i = 0; i < NUM_BA; i++) begin
          if (covered[r][i]) count_q[r][i] <= '0;
          else count_q[r][i] <= count_d[r][i];
        end
      end
    end
  end

  // sum over the covered indexes
  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      sum_d[s] = '0;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        for (int unsigned i = 0; i < NUM_BA; i++) begin
          if (covered[r][i]) sum_d[s] = sum_d[s] + SUM_W'(count_d[r][i][s]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q  <= 1'b0;
      sum_cycles_q <= '0;
      sum_q        <= '0;
    end else begin
      sum_valid_q <= rfm_valid && run;
      if (rfm_valid) begin
        sum_cycles_q <= rfm_cycles;
        sum_q        <= sum_d;
      end
    end
  end

  // most acts wins, ties go to the lower source, no acts bills nobody
  logic [SRC_W-1:0] best_src;
  logic [SUM_W-1:0] best_sum;

  always_comb begin
    best_src = '0;
    best_sum = sum_q[0];
    for (int unsigned s = 1; s < NUM_SRC; s++) begin
      if (sum_q[s] > best_sum) begin
        best_src = SRC_W'(s);
        best_sum = sum_q[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_qa_service <= '0;
    end else begin
      rh_qa_service <= '0;
      if (sum_valid_q && best_sum != '0 && run) begin
        rh_qa_service.rfm_valid  <= 1'b1;
        rh_qa_service.rfm_src    <= best_src;
        rh_qa_service.rfm_cycles <= sum_cycles_q;
      end
    end
  end

endmodule
