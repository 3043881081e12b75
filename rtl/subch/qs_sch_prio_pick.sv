module qs_sch_prio_pick #(
    parameter int unsigned N = 96,
    parameter int unsigned LEVELS = 2,
    parameter int unsigned LEVEL_W = $clog2(LEVELS),
    parameter int unsigned PAY_W = 1,
    parameter int unsigned IDX_W = $clog2(N),
    parameter bit MULTI = 1'b1
) (
    input  logic [     N-1:0]               valid,
    input  logic [     N-1:0][  LEVELS-1:0] level,
    input  logic [     N-1:0][LEVELS-2:0] over,
    input  logic [     N-1:0]               low,
    input  logic [     N-1:0][   PAY_W-1:0] payload,
    output logic                            found,
    output logic                            multi,
    output logic [LEVEL_W-1:0]              best_level,
    output logic                            best_low,
    output logic [  IDX_W-1:0]              idx,
    output logic [  PAY_W-1:0]              best_payload
);

  localparam int unsigned SPAN_W = $clog2(N);
  localparam int unsigned SPAN = 1 << SPAN_W;

  // A leaf's level is given one-hot and as a thermometer (over[l] is set above level l). The
  // thermometer ORs over the valid leaves give every level above which a leaf waits, so a leaf
  // is at the best level when nothing waits above its own, without a search over the levels.
  logic [LEVELS-1:0] over_any;

  for (genvar l = 0; l < LEVELS; l++) begin : g_over
    if (l + 1 < int'(LEVELS)) begin : g_tree
      logic [SPAN_W:0][SPAN-1:0] hit;

      always_comb begin
        hit = '0;
        for (int unsigned e = 0; e < N; e++) hit[0][e] = valid[e] && over[e][l];
        for (int unsigned j = 1; j <= SPAN_W; j++) begin
          for (int unsigned n = 0; n < (SPAN >> j); n++) hit[j][n] = hit[j-1][2*n] || hit[j-1][2*n+1];
        end
      end

      assign over_any[l] = hit[SPAN_W][0];
    end else begin : g_top
      assign over_any[l] = 1'b0;
    end
  end

  // best level, one-hot from the thermometer and then encoded
  logic [LEVELS-1:0] best_hot;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      best_hot[l] = ((l == 0) || over_any[(l>0)?l-1:0]) && !over_any[l];
    end
  end

  for (genvar b = 0; b < LEVEL_W; b++) begin : g_best_level
    logic [LEVEL_W:0][LEVELS-1:0] has_bit;

    always_comb begin
      has_bit = '0;
      for (int unsigned l = 0; l < LEVELS; l++) has_bit[0][l] = best_hot[l] && ((l >> b) & 1) == 1;
      for (int unsigned j = 1; j <= LEVEL_W; j++) begin
        for (int unsigned n = 0; n < (LEVELS >> j); n++) begin
          has_bit[j][n] = has_bit[j-1][2*n] || has_bit[j-1][2*n+1];
        end
      end
    end

    assign best_level[b] = has_bit[LEVEL_W][0];
  end

  // leaves at the best level, by an and-or of the leaf's one-hot level over a balanced tree
  logic [N-1:0] match;
  logic [N-1:0] match_low;

  for (genvar e = 0; e < N; e++) begin : g_match
    logic [LEVEL_W:0][LEVELS-1:0] term;

    always_comb begin
      term = '0;
      for (int unsigned l = 0; l < LEVELS; l++) term[0][l] = level[e][l] && !over_any[l];
      for (int unsigned j = 1; j <= LEVEL_W; j++) begin
        for (int unsigned n = 0; n < (LEVELS >> j); n++) term[j][n] = term[j-1][2*n] || term[j-1][2*n+1];
      end
    end

    assign match[e] = valid[e] && term[LEVEL_W][0];
    assign match_low[e] = match[e] && low[e];
  end

  // Tournament over the index tree. A node takes its upper half when that half holds a leaf with
  // the rotation bit, or holds any leaf while the lower half has none with it, so the payload
  // passes one select per level instead of a search followed by an or over all leaves. The
  // payload of leaf 0 is gated so that nothing found gives a zero payload.
  for (genvar j = 0; j <= SPAN_W; j++) begin : g_level
    localparam int unsigned NODES = SPAN >> j;

    // the root's any is the found of the pair tree
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NODES-1:0] node_any;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NODES-1:0] node_low;
    logic [NODES-1:0][PAY_W-1:0] node_pay;
    logic [NODES-1:0][IDX_W-1:0] node_idx;

    if (j == 0) begin : g_leaf
      always_comb begin
        node_any = '0;
        node_low = '0;
        node_pay = '0;
        node_idx = '0;
        for (int unsigned e = 0; e < N; e++) begin
          node_any[e] = match[e];
          node_low[e] = match_low[e];
          node_pay[e] = (e == 0) ? (payload[e] & {PAY_W{match[e]}}) : payload[e];
        end
      end
    end else begin : g_node
      always_comb begin
        for (int unsigned n = 0; n < NODES; n++) begin
          logic upper;
          upper = g_level[j-1].node_low[2*n+1] ||
                  (g_level[j-1].node_any[2*n+1] && !g_level[j-1].node_low[2*n]);
          node_any[n] = g_level[j-1].node_any[2*n] || g_level[j-1].node_any[2*n+1];
          node_low[n] = g_level[j-1].node_low[2*n] || g_level[j-1].node_low[2*n+1];
          node_pay[n] = upper ? g_level[j-1].node_pay[2*n+1] : g_level[j-1].node_pay[2*n];
          node_idx[n] = upper ? g_level[j-1].node_idx[2*n+1] : g_level[j-1].node_idx[2*n];
          node_idx[n][j-1] = upper;
        end
      end
    end
  end

  assign best_low = g_level[SPAN_W].node_low[0];
  assign idx = g_level[SPAN_W].node_idx[0];
  assign best_payload = g_level[SPAN_W].node_pay[0];

  // found, and whether a second leaf is valid, over a balanced tree of pairs of valid leaves,
  // which is shallower than the tournament
  logic [SPAN_W:0][SPAN-1:0] pair_any;

  always_comb begin
    pair_any = '0;
    for (int unsigned e = 0; e < N; e++) pair_any[0][e] = valid[e];
    for (int unsigned j = 1; j <= SPAN_W; j++) begin
      for (int unsigned n = 0; n < (SPAN >> j); n++) pair_any[j][n] = pair_any[j-1][2*n] || pair_any[j-1][2*n+1];
    end
  end

  assign found = pair_any[SPAN_W][0];

  if (MULTI) begin : g_multi
    logic [SPAN_W:0][SPAN-1:0] pair_multi;

    always_comb begin
      pair_multi = '0;
      for (int unsigned j = 1; j <= SPAN_W; j++) begin
        for (int unsigned n = 0; n < (SPAN >> j); n++) begin
          pair_multi[j][n] = pair_multi[j-1][2*n] || pair_multi[j-1][2*n+1] ||
                             (pair_any[j-1][2*n] && pair_any[j-1][2*n+1]);
        end
      end
    end

    assign multi = pair_multi[SPAN_W][0];
  end else begin : g_no_multi
    assign multi = 1'b0;
  end

endmodule
