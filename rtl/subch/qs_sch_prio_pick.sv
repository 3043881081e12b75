module qs_sch_prio_pick
  import qs_sch_pkg::*;
#(
    parameter int unsigned N = 96,
    parameter int unsigned LEVELS = 2,
    parameter int unsigned LEVEL_W = $clog2(LEVELS),
    parameter int unsigned LOW_W = LEVEL_W / 2,
    parameter int unsigned HIGH_LEVELS = 1 << (LEVEL_W - LOW_W),
    parameter int unsigned LOW_LEVELS = 1 << LOW_W,
    parameter int unsigned PAY_W = 1,
    parameter int unsigned IDX_W = $clog2(N),
    parameter bit MULTI = 1'b1
) (
    input  logic [     N-1:0]               valid,
    input  logic [     N-1:0][HIGH_LEVELS-1:0] level_high,
    input  logic [     N-1:0][ LOW_LEVELS-1:0] level_low,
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

  if (LEVELS != (1 << LEVEL_W) || LOW_W > LEVEL_W) begin : g_bad_levels
    $error("LEVELS must be a power of two and LOW_W at most its width");
  end

  if (SPAN > OR_TREE_W || LEVELS > OR_TREE_W) begin : g_bad_width
    $error("N and LEVELS must fit the OR tree of the package");
  end

  // A leaf's level is given as a thermometer (over[l] is set above level l) and as two one-hot
  // digits. The thermometer ORs over the valid leaves give every level above which a leaf waits,
  // so the best level is known without a search over the levels, and a leaf matches it when both
  // of its digits match those of the best level.
  logic [LEVELS-1:0] over_any;

  for (genvar l = 0; l < LEVELS; l++) begin : g_over
    if (l + 1 < int'(LEVELS)) begin : g_tree
      logic [OR_TREE_W-1:0] hit;

      always_comb begin
        hit = '0;
        for (int unsigned e = 0; e < N; e++) hit[e] = valid[e] && over[e][l];
      end

      assign over_any[l] = or_tree_any(hit, SPAN_W);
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

  always_comb begin
    for (int unsigned b = 0; b < LEVEL_W; b++) begin
      logic [OR_TREE_W-1:0] has_bit;
      has_bit = '0;
      for (int unsigned l = 0; l < LEVELS; l++) has_bit[l] = best_hot[l] && ((l >> b) & 1) == 1;
      best_level[b] = or_tree_any(has_bit, LEVEL_W);
    end
  end

  // digits of the best level
  logic [HIGH_LEVELS-1:0] best_high;
  logic [ LOW_LEVELS-1:0] best_low_digit;

  always_comb begin
    for (int unsigned u = 0; u < HIGH_LEVELS; u++) begin
      logic [OR_TREE_W-1:0] in_digit;
      in_digit = '0;
      for (int unsigned l = 0; l < LEVELS; l++) in_digit[l] = best_hot[l] && (l / LOW_LEVELS == u);
      best_high[u] = or_tree_any(in_digit, LEVEL_W);
    end
    for (int unsigned t = 0; t < LOW_LEVELS; t++) begin
      logic [OR_TREE_W-1:0] in_digit;
      in_digit = '0;
      for (int unsigned l = 0; l < LEVELS; l++) in_digit[l] = best_hot[l] && (l % LOW_LEVELS == t);
      best_low_digit[t] = or_tree_any(in_digit, LEVEL_W);
    end
  end

  logic [N-1:0] match;
  logic [N-1:0] match_low;

  for (genvar e = 0; e < N; e++) begin : g_match
    logic [OR_TREE_W-1:0] high_hit;
    logic [OR_TREE_W-1:0] low_hit;

    always_comb begin
      high_hit = '0;
      low_hit = '0;
      for (int unsigned u = 0; u < HIGH_LEVELS; u++) high_hit[u] = level_high[e][u] && best_high[u];
      for (int unsigned t = 0; t < LOW_LEVELS; t++) low_hit[t] = level_low[e][t] && best_low_digit[t];
    end

    assign match[e] = valid[e] && or_tree_any(high_hit, LEVEL_W - LOW_W) && or_tree_any(low_hit, LOW_W);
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
  qs_sch_or_tree_t pair_any;

  assign pair_any = or_tree(OR_TREE_W'(valid), SPAN_W);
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
