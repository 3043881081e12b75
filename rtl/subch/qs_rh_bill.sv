module qs_rh_bill
  import qs_pkg::*;
#(
    parameter int unsigned ACT_CNT_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic              act_valid,
    input logic [BANK_W-1:0] act_bank,
    input logic [ SRC_W-1:0] act_src,

    input logic                  rfm_valid,
    input logic [    RANK_W-1:0] rfm_rank,
    input logic [ NUM_BANKS-1:0] rfm_banks,
    input logic [ NUM_BANKS-1:0] rfm_trigger,
    input logic [RFM_COST_W-1:0] rfm_cycles,

    output qs_service_t rh_qa_service
);

  localparam int unsigned RANK_BANKS = NUM_BG * NUM_BA;
  localparam int unsigned INDEX_SUM_W = ACT_CNT_W + BG_W;
  localparam int unsigned SUM_W = INDEX_SUM_W + BA_W;

  typedef logic [NUM_SRC-1:0][ACT_CNT_W-1:0] src_counts_t;

  typedef struct packed {
    logic                  valid;
    logic [RANK_W-1:0]     rank;
    logic [RANK_BANKS-1:0] banks;
    logic [RANK_BANKS-1:0] trigger;
    logic [RFM_COST_W-1:0] cycles;
  } snap_t;

  typedef struct packed {
    logic                                            valid;
    logic [RFM_COST_W-1:0]                           cycles;
    logic [NUM_BA-1:0][NUM_SRC-1:0][INDEX_SUM_W-1:0] partial;
  } part_t;

  src_counts_t [NUM_BANKS-1:0] count_q;
  snap_t s1_q;
  part_t s2_q;

  // stage 0: masks of the acknowledged rank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= rfm_valid && run;
      if (rfm_valid) begin
        s1_q.rank    <= rfm_rank;
        s1_q.banks   <= rfm_banks[rfm_rank*RANK_BANKS+:RANK_BANKS];
        s1_q.trigger <= rfm_trigger[rfm_rank*RANK_BANKS+:RANK_BANKS];
        s1_q.cycles  <= rfm_cycles;
      end
    end
  end

  // act counts per bank and source
  // the covered counts are cleared one cycle after the acknowledge, once stage 1 has read them,
  // so an act of that cycle already counts towards the next rfm
  logic src_known;
  logic [SRC_W-1:0] src_pick;

  assign src_known = act_src < SRC_W'(NUM_SRC);
  assign src_pick  = src_known ? act_src : '0;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic act_hit;
    logic clear_hit;
    logic [ACT_CNT_W-1:0] picked;
    logic [ACT_CNT_W-1:0] raised;

    assign act_hit = act_valid && src_known && (act_bank == BANK_W'(unsigned'(b)));
    assign clear_hit = s1_q.valid && (s1_q.rank == RANK_W'(b / RANK_BANKS)) &&
                       s1_q.banks[b % RANK_BANKS];
    assign picked = count_q[b][src_pick];
    assign raised = (picked == '1) ? picked : picked + 1'b1;

    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      logic src_hit;

      assign src_hit = act_hit && (src_pick == SRC_W'(unsigned'(s)));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[b][s] <= '0;
        end else if (!run) begin
          count_q[b][s] <= '0;
        end else if (clear_hit) begin
          count_q[b][s] <= ACT_CNT_W'(src_hit);
        end else if (src_hit) begin
          count_q[b][s] <= raised;
        end
      end
    end
  end

  // stage 1: triggering banks summed per bank index
  logic [NUM_BA-1:0][NUM_SRC-1:0][INDEX_SUM_W-1:0] index_sum;

  always_comb begin
    for (int unsigned i = 0; i < NUM_BA; i++) begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        index_sum[i][s] = '0;
        for (int unsigned g = 0; g < NUM_BG; g++) begin
          if (s1_q.trigger[g*NUM_BA+i]) begin
            index_sum[i][s] = index_sum[i][s] +
                INDEX_SUM_W'(count_q[{s1_q.rank, BG_W'(g), BA_W'(i)}][s]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_q <= '0;
    end else begin
      s2_q.valid <= s1_q.valid && run;
      if (s1_q.valid) begin
        s2_q.cycles  <= s1_q.cycles;
        s2_q.partial <= index_sum;
      end
    end
  end

  // stage 2: most acts wins, ties go to the lower source, no acts bills nobody
  logic [NUM_SRC-1:0][SUM_W-1:0] total;
  logic [SRC_W-1:0] best_src;
  logic [SUM_W-1:0] best_sum;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      total[s] = '0;
      for (int unsigned i = 0; i < NUM_BA; i++) total[s] = total[s] + SUM_W'(s2_q.partial[i][s]);
    end

    best_src = '0;
    best_sum = total[0];
    for (int unsigned s = 1; s < NUM_SRC; s++) begin
      if (total[s] > best_sum) begin
        best_src = SRC_W'(s);
        best_sum = total[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_qa_service <= '0;
    end else begin
      rh_qa_service <= '0;
      if (s2_q.valid && best_sum != '0 && run) begin
        rh_qa_service.rfm_valid  <= 1'b1;
        rh_qa_service.rfm_src    <= best_src;
        rh_qa_service.rfm_cycles <= s2_q.cycles;
      end
    end
  end

endmodule
