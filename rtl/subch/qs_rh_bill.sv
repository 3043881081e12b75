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

    input logic [                9:0] raa_ref_dec,
    input logic [NUM_SRC-1:0][   3:0] weight,

    output qs_service_t rh_qa_service
);

  localparam int unsigned RANK_BANKS = NUM_BG * NUM_BA;
  localparam int unsigned INDEX_SUM_W = ACT_CNT_W + BG_W;
  localparam int unsigned SUM_W = INDEX_SUM_W + BA_W;
  localparam int unsigned TOTAL_W = SUM_W + SRC_W;
  localparam int unsigned PRODUCT_W = RFM_COST_W + SUM_W;
  localparam int unsigned REM_W = TOTAL_W + 1;
  localparam int unsigned DIV_STEPS = 2;
  localparam int unsigned DIV_STAGES = RFM_COST_W / DIV_STEPS;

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

  typedef struct packed {
    logic                          valid;
    logic [RFM_COST_W-1:0]         cycles;
    logic [NUM_SRC-1:0][SUM_W-1:0] total;
  } total_t;

  // the quotient bits take the place of the low dividend bits as these shift out
  typedef struct packed {
    logic                               valid;
    logic [RFM_COST_W-1:0]              cycles;
    logic [SRC_W-1:0]                   best;
    logic [TOTAL_W-1:0]                 divisor;
    logic [NUM_SRC-1:0][REM_W-1:0]      remainder;
    logic [NUM_SRC-1:0][RFM_COST_W-1:0] low;
  } divide_t;

  typedef struct packed {
    logic                               valid;
    logic [RFM_COST_W-1:0]              cycles;
    logic [SRC_W-1:0]                   best;
    logic [NUM_SRC-1:0][RFM_COST_W-1:0] part;
    logic [RFM_COST_W-1:0]              part_sum;
  } part_sum_t;

  src_counts_t [NUM_BANKS-1:0] count_q;
  rank_banks_t ack_banks_rank;
  rank_banks_t ack_trigger_rank;
  snap_t s1_q;
  part_t s2_q;
  total_t s3_q;
  divide_t s4_q;
  divide_t div_q[DIV_STAGES];
  part_sum_t add_q;
  logic [SRC_W-1:0] last_src_q;
  logic [NUM_SRC-1:0][ACT_CNT_W-1:0] allowance;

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

  // refresh allowance per source
  qs_rh_allowance #(
      .ACT_CNT_W(ACT_CNT_W)
  ) u_allowance (
      .clk        (clk),
      .rst_n      (rst_n),
      .raa_ref_dec(raa_ref_dec),
      .weight     (weight),
      .allowance_q(allowance)
  );

  // act counts per bank and source
  // a refresh or rfm ages the counts it covers one cycle after its acknowledge, once stage 1
  // has read them, so an act of that cycle counts after the aging. A refresh takes each
  // source's allowance off its count and an rfm halves the counts. An act that would saturate
  // its count halves the bank's five counts first, which keeps their order.
  logic src_known;
  logic [SRC_W-1:0] src_pick;

  assign src_known = act_src < SRC_W'(NUM_SRC);
  assign src_pick  = src_known ? act_src : '0;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // banks from BUILT_BANKS on keep no counts and add nothing to a bill, which only a reduced
    // layout build uses
    if (b < BUILT_BANKS) begin : g_count
      logic act_hit;
      logic cover_hit;
      logic ref_hit;
      logic rfm_hit;
      logic shrink;
      src_counts_t aged;
      logic [ACT_CNT_W-1:0] picked;
      logic [ACT_CNT_W-1:0] raised;

      assign act_hit = act_valid && src_known && (act_bank == BANK_W'(unsigned'(b)));
      assign cover_hit = s1_q.valid && (s1_q.rank == RANK_W'(b / RANK_BANKS)) &&
                         s1_q.banks[b % RANK_BANKS];
      assign ref_hit = cover_hit && !s1_q.rfm;
      assign rfm_hit = cover_hit && s1_q.rfm;

      // one subtract per count, whose borrow gives the floor at zero
      always_comb begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          logic [ACT_CNT_W:0] less;
          less = {1'b0, count_q[b][s]} - {1'b0, allowance[s]};
          if (rfm_hit) aged[s] = count_q[b][s] >> 1;
          else if (ref_hit) aged[s] = less[ACT_CNT_W] ? '0 : less[ACT_CNT_W-1:0];
          else aged[s] = count_q[b][s];
        end
      end

      assign picked = aged[src_pick];
      assign shrink = act_hit && picked == '1;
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
            count_q[b][s] <= aged[s] >> 1;
          end else if (cover_hit) begin
            count_q[b][s] <= aged[s];
          end
        end
      end
    end else begin : g_no_count
      assign count_q[b] = '0;
    end
  end

  // stage 1: triggering banks summed per bank index, as a tree over the bank groups
  logic [NUM_BA-1:0][NUM_SRC-1:0][NUM_BG-1:0][INDEX_SUM_W-1:0] index_leaf;
  logic [NUM_BA-1:0][NUM_SRC-1:0][NUM_BG/2-1:0][INDEX_SUM_W-1:0] index_pair;
  logic [NUM_BA-1:0][NUM_SRC-1:0][NUM_BG/4-1:0][INDEX_SUM_W-1:0] index_quad;
  logic [NUM_BA-1:0][NUM_SRC-1:0][INDEX_SUM_W-1:0] index_sum;

  if (NUM_BG != 8 || NUM_BA != 4 || NUM_SRC != 5) begin : g_size_check
    $error("bill trees are built for 8 bank groups, 4 bank indexes and 5 sources");
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_BA; i++) begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        for (int unsigned g = 0; g < NUM_BG; g++) begin
          index_leaf[i][s][g] = s1_q.trigger[g*NUM_BA+i] ?
              INDEX_SUM_W'(count_q[{s1_q.rank, BG_W'(g), BA_W'(i)}][s]) : '0;
        end
        for (int unsigned k = 0; k < NUM_BG / 2; k++) begin
          index_pair[i][s][k] = index_leaf[i][s][2*k] + index_leaf[i][s][2*k+1];
        end
        for (int unsigned k = 0; k < NUM_BG / 4; k++) begin
          index_quad[i][s][k] = index_pair[i][s][2*k] + index_pair[i][s][2*k+1];
        end
        index_sum[i][s] = index_quad[i][s][0] + index_quad[i][s][1];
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

  // stage 2: sum per source
  logic [NUM_SRC-1:0][SUM_W-1:0] total;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      total[s] = (SUM_W'(s2_q.partial[0][s]) + SUM_W'(s2_q.partial[1][s])) +
                 (SUM_W'(s2_q.partial[2][s]) + SUM_W'(s2_q.partial[3][s]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_q <= '0;
    end else begin
      s3_q.valid <= s2_q.valid && run;
      if (s2_q.valid) begin
        s3_q.cycles <= s2_q.cycles;
        s3_q.total  <= total;
      end
    end
  end

  // stage 3: sum over sources, largest source and rfm time times each sum
  // ties go to the first source after the last one billed, so each source carries its distance
  // from that point as the low bits of its key and the tree needs no tie rule
  typedef logic [SUM_W+SRC_W-1:0] key_t;

  logic [TOTAL_W-1:0] divisor;
  logic [NUM_SRC-1:0][PRODUCT_W-1:0] product;
  key_t [NUM_SRC-1:0] key;
  key_t [1:0] key_pair;
  logic [1:0][SRC_W-1:0] src_pair;
  key_t key_quad;
  logic [SRC_W-1:0] src_quad;
  logic [SRC_W-1:0] best_src;

  always_comb begin
    divisor = ((TOTAL_W'(s3_q.total[0]) + TOTAL_W'(s3_q.total[1])) +
               (TOTAL_W'(s3_q.total[2]) + TOTAL_W'(s3_q.total[3]))) + TOTAL_W'(s3_q.total[4]);

    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      product[s] = PRODUCT_W'(s3_q.cycles) * PRODUCT_W'(s3_q.total[s]);
    end

    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      logic [SRC_W:0] distance;
      distance = (SRC_W + 1)'(s + NUM_SRC - 1) - (SRC_W + 1)'(last_src_q);
      if (distance >= (SRC_W + 1)'(NUM_SRC)) distance = distance - (SRC_W + 1)'(NUM_SRC);
      key[s] = {s3_q.total[s], SRC_W'(NUM_SRC - 1) - SRC_W'(distance)};
    end

    for (int unsigned k = 0; k < 2; k++) begin
      if (key[2*k+1] > key[2*k]) begin
        key_pair[k] = key[2*k+1];
        src_pair[k] = SRC_W'(2 * k + 1);
      end else begin
        key_pair[k] = key[2*k];
        src_pair[k] = SRC_W'(2 * k);
      end
    end
    if (key_pair[1] > key_pair[0]) begin
      key_quad = key_pair[1];
      src_quad = src_pair[1];
    end else begin
      key_quad = key_pair[0];
      src_quad = src_pair[0];
    end
    best_src = (key[4] > key_quad) ? SRC_W'(4) : src_quad;
  end

  // the high part of every product lies below the divisor, because the rfm time is below 256
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_q       <= '0;
      last_src_q <= SRC_W'(NUM_SRC - 1);
    end else if (!run) begin
      s4_q       <= '0;
      last_src_q <= SRC_W'(NUM_SRC - 1);
    end else begin
      s4_q.valid <= s3_q.valid && (divisor != '0);
      if (s3_q.valid && (divisor != '0)) begin
        s4_q.cycles  <= s3_q.cycles;
        s4_q.best    <= best_src;
        s4_q.divisor <= divisor;
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          s4_q.remainder[s] <= REM_W'(product[s][PRODUCT_W-1:RFM_COST_W]);
          s4_q.low[s]       <= product[s][RFM_COST_W-1:0];
        end
        last_src_q <= best_src;
      end
    end
  end

  // stages 4 to 7: restoring division of each product by the total, two quotient bits a stage
  for (genvar k = 0; k < DIV_STAGES; k++) begin : g_divide
    divide_t div_in;
    logic [NUM_SRC-1:0][REM_W-1:0] remainder_next;
    logic [NUM_SRC-1:0][RFM_COST_W-1:0] low_next;

    if (k == 0) begin : g_first
      assign div_in = s4_q;
    end else begin : g_next
      assign div_in = div_q[k-1];
    end

    always_comb begin
      remainder_next = div_in.remainder;
      low_next       = div_in.low;
      for (int unsigned step = 0; step < DIV_STEPS; step++) begin
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          logic [REM_W-1:0] doubled;
          logic [REM_W:0] less;
          doubled = {remainder_next[s][REM_W-2:0], low_next[s][RFM_COST_W-1]};
          less = {1'b0, doubled} - (REM_W + 1)'(div_in.divisor);
          low_next[s] = {low_next[s][RFM_COST_W-2:0], !less[REM_W]};
          remainder_next[s] = less[REM_W] ? doubled : less[REM_W-1:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        div_q[k] <= '0;
      end else begin
        div_q[k].valid <= div_in.valid && run;
        if (div_in.valid) begin
          div_q[k].cycles    <= div_in.cycles;
          div_q[k].best      <= div_in.best;
          div_q[k].divisor   <= div_in.divisor;
          div_q[k].remainder <= remainder_next;
          div_q[k].low       <= low_next;
        end
      end
    end
  end

  // stage 8: sum of the parts
  // the sum is kept modulo 2^8, which is enough because the corrected part lies in 0 to 255
  logic div_last_valid;
  logic [RFM_COST_W-1:0] div_last_cycles;
  logic [SRC_W-1:0] div_last_best;
  logic [NUM_SRC-1:0][RFM_COST_W-1:0] quotient;
  logic [RFM_COST_W-1:0] part_sum;

  assign div_last_valid  = div_q[DIV_STAGES-1].valid;
  assign div_last_cycles = div_q[DIV_STAGES-1].cycles;
  assign div_last_best   = div_q[DIV_STAGES-1].best;
  assign quotient        = div_q[DIV_STAGES-1].low;

  assign part_sum = ((quotient[0] + quotient[1]) + (quotient[2] + quotient[3])) + quotient[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_q <= '0;
    end else begin
      add_q.valid <= div_last_valid && run;
      if (div_last_valid) begin
        add_q.cycles   <= div_last_cycles;
        add_q.best     <= div_last_best;
        add_q.part     <= quotient;
        add_q.part_sum <= part_sum;
      end
    end
  end

  // stage 9: the cycles left by the floors go to the largest source
  logic [RFM_COST_W-1:0] difference;
  logic [NUM_SRC-1:0][RFM_COST_W-1:0] bill;

  always_comb begin
    difference = add_q.cycles - add_q.part_sum;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      bill[s] = (add_q.best == SRC_W'(s)) ? add_q.part[s] + difference : add_q.part[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_qa_service <= '0;
    end else if (!run) begin
      rh_qa_service <= '0;
    end else begin
      rh_qa_service <= '0;
      if (add_q.valid && (add_q.cycles != '0)) begin
        rh_qa_service.rfm_valid  <= 1'b1;
        rh_qa_service.rfm_cycles <= bill;
      end
    end
  end

endmodule
