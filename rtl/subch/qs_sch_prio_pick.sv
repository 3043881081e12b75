module qs_sch_prio_pick #(
    parameter int unsigned N = 96,
    parameter int unsigned LEVELS = 2,
    parameter int unsigned LEVEL_W = $clog2(LEVELS),
    parameter int unsigned PAY_W = 1,
    parameter int unsigned IDX_W = $clog2(N)
) (
    input  logic [     N-1:0]             valid,
    input  logic [     N-1:0][LEVELS-1:0] level,
    input  logic [     N-1:0]             low,
    input  logic [     N-1:0][ PAY_W-1:0] payload,
    output logic                          found,
    output logic                          multi,
    output logic [LEVEL_W-1:0]            best_level,
    output logic                          best_low,
    output logic [ IDX_W-1:0]             idx,
    output logic [ PAY_W-1:0]             best_payload
);

  localparam int unsigned SPAN = 1 << $clog2(N);
  localparam int unsigned SPAN_W = $clog2(SPAN);

  // which levels hold a valid leaf, all levels at once
  logic [LEVELS-1:0][N-1:0] level_hit;
  logic [LEVELS-1:0] level_any;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      for (int unsigned e = 0; e < N; e++) level_hit[l][e] = valid[e] && level[e][l];
      level_any[l] = |level_hit[l];
    end
  end

  // A leaf is at the best level when no level above its own holds a leaf, so the level ORs
  // reach the leaves through one suffix OR and one and-or of the leaf's one-hot level.
  logic [LEVELS-1:0] level_above;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) level_above[l] = |(level_any >> (l + 1));
  end

  logic [SPAN-1:0] match;
  logic [SPAN-1:0] match_low;

  always_comb begin
    match = '0;
    match_low = '0;
    for (int unsigned e = 0; e < N; e++) begin
      match[e] = valid[e] && |(level[e] & ~level_above);
      match_low[e] = match[e] && low[e];
    end
  end

  // best level, encoded
  always_comb begin
    for (int unsigned b = 0; b < LEVEL_W; b++) begin
      logic [LEVELS-1:0] has_bit;
      for (int unsigned l = 0; l < LEVELS; l++) begin
        has_bit[l] = level_any[l] && !level_above[l] && ((l >> b) & 1) == 1;
      end
      best_level[b] = |has_bit;
    end
  end

  assign best_low = |match_low;

  // Highest set index, one-hot, for both sets at once. A leaf loses to every block above it in
  // the binary tree over the indexes, so each grant is an and with one or of at most SPAN_W
  // block bits.
  logic [1:0][SPAN-1:0] search;
  logic [1:0][SPAN-1:0] search_grant;

  assign search[0] = match;
  assign search[1] = match_low;

  for (genvar k = 0; k < 2; k++) begin : g_search
    logic [SPAN_W:0][SPAN-1:0] block_any;

    always_comb begin
      block_any = '0;
      block_any[0] = search[k];
      for (int unsigned j = 1; j <= SPAN_W; j++) begin
        for (int unsigned b = 0; b < (SPAN >> j); b++) begin
          block_any[j][b] = block_any[j-1][2*b] || block_any[j-1][2*b+1];
        end
      end
    end

    always_comb begin
      for (int unsigned e = 0; e < SPAN; e++) begin
        logic above;
        above = 1'b0;
        for (int unsigned j = 0; j < SPAN_W; j++) begin
          if (((e >> j) & 1) == 0) above = above || block_any[j][(e>>j)|1];
        end
        search_grant[k][e] = search[k][e] && !above;
      end
    end
  end

  logic [N-1:0] grant;

  assign grant = best_low ? search_grant[1][N-1:0] : search_grant[0][N-1:0];

  // index and payload of the one-hot grant, by balanced or trees
  always_comb begin
    for (int unsigned b = 0; b < IDX_W; b++) begin
      logic [N-1:0] has_bit;
      for (int unsigned e = 0; e < N; e++) has_bit[e] = grant[e] && ((e >> b) & 1) == 1;
      idx[b] = |has_bit;
    end
  end

  for (genvar p = 0; p < PAY_W; p++) begin : g_payload
    logic [N-1:0] has_bit;

    always_comb begin
      for (int unsigned e = 0; e < N; e++) has_bit[e] = grant[e] && payload[e][p];
    end

    assign best_payload[p] = |has_bit;
  end

  // found, and whether a second leaf is valid, over a balanced tree of pairs
  logic [SPAN_W:0][SPAN-1:0] pair_any;
  logic [SPAN_W:0][SPAN-1:0] pair_multi;

  always_comb begin
    pair_any = '0;
    pair_multi = '0;
    for (int unsigned e = 0; e < N; e++) pair_any[0][e] = valid[e];
    for (int unsigned j = 1; j <= SPAN_W; j++) begin
      for (int unsigned n = 0; n < (SPAN >> j); n++) begin
        pair_any[j][n] = pair_any[j-1][2*n] || pair_any[j-1][2*n+1];
        pair_multi[j][n] = pair_multi[j-1][2*n] || pair_multi[j-1][2*n+1] ||
                           (pair_any[j-1][2*n] && pair_any[j-1][2*n+1]);
      end
    end
  end

  assign found = pair_any[SPAN_W][0];
  assign multi = pair_multi[SPAN_W][0];

endmodule
