module qs_rh_bill
  import qs_pkg::*;
#(
    parameter int unsigned ACT_CNT_W = 8,
    parameter int unsigned BUILT_BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic              act_valid,
    input logic [BANK_W-1:0] act_bank,
    input logic [ SRC_W-1:0] act_src,

    input logic                  ack_valid,
    input logic                  ack_rfm,
    input logic [    RANK_W-1:0] ack_rank,
    input logic [ NUM_BANKS-1:0] ack_banks,
    input logic [ NUM_BANKS-1:0] ack_trigger,
    input logic [RFM_COST_W-1:0] rfm_cycles,

    output qs_service_t rh_qa_service
);

  localparam int unsigned RANK_BANKS = NUM_BG * NUM_BA;
  localparam int unsigned INDEX_SUM_W = ACT_CNT_W + BG_W;
  localparam int unsigned SUM_W = INDEX_SUM_W + BA_W;

  typedef logic [NUM_SRC-1:0][ACT_CNT_W-1:0] src_counts_t;
  typedef logic [NUM_RANKS-1:0][RANK_BANKS-1:0] rank_banks_t;

  typedef struct packed {
    logic                  valid;
    logic                  rfm;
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
  rank_banks_t ack_banks_rank;
  rank_banks_t ack_trigger_rank;
  snap_t s1_q;
  part_t s2_q;
  logic [SRC_W-1:0] last_src_q;

  // stage 0: masks of the acknowledged rank
  assign ack_banks_rank   = rank_banks_t'(ack_banks);
  assign ack_trigger_rank = rank_banks_t'(ack_trigger);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= ack_valid && run;
      if (ack_valid) begin
        s1_q.rfm     <= ack_rfm;
        s1_q.rank    <= ack_rank;
        s1_q.banks   <= ack_banks_rank[ack_rank];
        s1_q.trigger <= ack_trigger_rank[ack_rank];
        s1_q.cycles  <= rfm_cycles;
      end
    end
  end

  // act counts per bank and source
  // a refresh or rfm halves the counts it covers one cycle after its acknowledge, once stage 1
  // has read them, so an act of that cycle counts after the halving. An act that would
  // saturate its count halves the bank's five counts first, which keeps their order.
  logic src_known;
  logic [SRC_W-1:0] src_pick;

  assign src_known = act_src < SRC_W'(NUM_SRC);
  assign src_pick  = src_known ? act_src : '0;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // banks from BUILT_BANKS on keep no counts and add nothing to a bill, which only a reduced
    // layout build uses
    if (b < BUILT_BANKS) begin : g_count
      logic act_hit;
      logic halve_hit;
      logic shrink;
      logic [ACT_CNT_W-1:0] picked;
      logic [ACT_CNT_W-1:0] raised;

      assign act_hit = act_valid && src_known && (act_bank == BANK_W'(unsigned'(b)));
      assign halve_hit = s1_q.valid && (s1_q.rank == RANK_W'(b / RANK_BANKS)) &&
                         s1_q.banks[b % RANK_BANKS];
      assign picked = count_q[b][src_pick];
      assign shrink = halve_hit || (act_hit && picked == '1);
      assign raised = (shrink ? picked >> 1 : picked) + 1'b1;

      for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
        logic src_hit;

        assign src_hit = act_hit && (src_pick == SRC_W'(unsigned'(s)));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q[b][s] <= '0;
          end else if (!run) begin
            count_q[b][s] <= '0;
          end else if (src_hit) begin
            count_q[b][s] <= raised;
          end else if (shrink) begin
            count_q[b][s] <= count_q[b][s] >> 1;
          end
        end
      end
    end else begin : g_no_count
      assign count_q[b] = '0;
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
      s2_q.valid <= s1_q.valid && s1_q.rfm && run;
      if (s1_q.valid && s1_q.rfm) begin
        s2_q.cycles  <= s1_q.cycles;
        s2_q.partial <= index_sum;
      end
    end
  end

  // stage 2: most acts wins, a tie goes to the first source after the last one billed
  logic [NUM_SRC-1:0][SUM_W-1:0] total;
  logic [SUM_W-1:0] best_sum;
  logic [NUM_SRC-1:0] tied;
  logic [SRC_W-1:0] best_src;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      total[s] = '0;
      for (int unsigned i = 0; i < NUM_BA; i++) total[s] = total[s] + SUM_W'(s2_q.partial[i][s]);
    end

    best_sum = total[0];
    for (int unsigned s = 1; s < NUM_SRC; s++) begin
      if (total[s] > best_sum) best_sum = total[s];
    end

    for (int unsigned s = 0; s < NUM_SRC; s++) tied[s] = (total[s] == best_sum);

    best_src = last_src_q;
    for (int unsigned step = NUM_SRC; step > 0; step--) begin
      logic [SRC_W:0] pos;
      pos = {1'b0, last_src_q} + (SRC_W + 1)'(step);
      if (pos >= (SRC_W + 1)'(NUM_SRC)) pos = pos - (SRC_W + 1)'(NUM_SRC);
      if (tied[SRC_W'(pos)]) best_src = SRC_W'(pos);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_qa_service <= '0;
      last_src_q    <= SRC_W'(NUM_SRC - 1);
    end else if (!run) begin
      rh_qa_service <= '0;
      last_src_q    <= SRC_W'(NUM_SRC - 1);
    end else begin
      rh_qa_service <= '0;
      if (s2_q.valid && best_sum != '0) begin
        rh_qa_service.rfm_valid  <= 1'b1;
        rh_qa_service.rfm_src    <= best_src;
        rh_qa_service.rfm_cycles <= s2_q.cycles;
        last_src_q               <= best_src;
      end
    end
  end

endmodule
