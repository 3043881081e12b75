module qs_sch_group_pick
  import qs_pkg::*;
  import qs_sch_pkg::*;
#(
    parameter int unsigned N = RQ_DEPTH,
    parameter int unsigned PAY_W = 1,
    parameter int unsigned IDX_W = $clog2(N),
    parameter int unsigned PRIO_KEY_W = PRIO_W + CQ_TIER_W,
    parameter int unsigned PRIO_LEVELS = 1 << PRIO_KEY_W,
    parameter int unsigned PRIO_LOW_W = PRIO_KEY_W / 2,
    parameter int unsigned PRIO_HIGH_LEVELS = 1 << (PRIO_KEY_W - PRIO_LOW_W),
    parameter int unsigned PRIO_LOW_LEVELS = 1 << PRIO_LOW_W,
    parameter int unsigned PHASE_W = 1,
    parameter int unsigned SLICE = 16,
    parameter int unsigned SLICES = (N + SLICE - 1) / SLICE,
    parameter int unsigned GROUP_BASE = 0,
    parameter bit BANK_ANY = 1'b1,
    parameter bit MULTI = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic [N-1:0]                   leaf_valid,
    input logic [N-1:0][BANK_GROUP_W-1:0] leaf_group,
    input logic [N-1:0][        BA_W-1:0] leaf_ba,
    input logic [N-1:0]                   leaf_alt,
    input logic [N-1:0][PRIO_HIGH_LEVELS-1:0] leaf_level_high,
    input logic [N-1:0][ PRIO_LOW_LEVELS-1:0] leaf_level_low,
    input logic [N-1:0][ PRIO_LEVELS-2:0] leaf_over,
    input logic [N-1:0][       PAY_W-1:0] leaf_pay,

    // the group served now, one copy per slice of leaves, and the conditions of every group
    // the tree serves in turn
    input logic [     SLICES-1:0][PHASE_W-1:0] phase,
    input logic [(1<<PHASE_W)-1:0][ NUM_BA-1:0] bank_ok,
    input logic [(1<<PHASE_W)-1:0][ NUM_BA-1:0] bank_alt_ok,

    // last served index of the group that the tree serves in the next cycle
    input logic [IDX_W-1:0] last_next,

    output logic                  found,
    output logic                  multi,
    output logic [    NUM_BA-1:0] bank_any,
    output logic [PRIO_KEY_W-1:0] best_prio,
    output logic [     IDX_W-1:0] idx,
    output logic [     PAY_W-1:0] best_pay
);

  localparam int unsigned LOW_W = 3;
  localparam int unsigned LOW_N = 1 << LOW_W;
  localparam int unsigned HIGH_N = (N + LOW_N - 1) / LOW_N;

  // The rotation compare e < last is split into a high and a low part and registered a cycle
  // ahead from the index of the group served next, so each leaf needs one gate of it.
  logic [HIGH_N-1:0] high_below_q;
  logic [HIGH_N-1:0] high_equal_q;
  logic [ LOW_N-1:0] low_below_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_below_q <= '0;
      high_equal_q <= '0;
      low_below_q <= '0;
    end else begin
      for (int unsigned h = 0; h < HIGH_N; h++) begin
        high_below_q[h] <= (IDX_W'(h) < (last_next >> LOW_W));
        high_equal_q[h] <= (IDX_W'(h) == (last_next >> LOW_W));
      end
      for (int unsigned l = 0; l < LOW_N; l++) begin
        low_below_q[l] <= (LOW_W'(l) < last_next[LOW_W-1:0]);
      end
    end
  end

  // bank conditions of the group served now, selected once per slice
  logic [SLICES-1:0][NUM_BA-1:0] slice_ok;
  logic [SLICES-1:0][NUM_BA-1:0] slice_alt_ok;

  always_comb begin
    for (int unsigned s = 0; s < SLICES; s++) begin
      slice_ok[s] = bank_ok[phase[s]];
      slice_alt_ok[s] = bank_alt_ok[phase[s]];
    end
  end

  // leaves of this group whose bank is ready for their kind
  logic [N-1:0] valid;
  logic [N-1:0] below;
  logic [N-1:0] member;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      logic ready;
      int unsigned s;

      s = e / SLICE;
      ready = leaf_alt[e] ? slice_alt_ok[s][leaf_ba[e]] : slice_ok[s][leaf_ba[e]];
      below[e] = high_below_q[e>>LOW_W] || (high_equal_q[e>>LOW_W] && low_below_q[e%LOW_N]);
      member[e] = leaf_valid[e] && (leaf_group[e] >> PHASE_W == BANK_GROUP_W'(GROUP_BASE)) &&
                  (leaf_group[e][PHASE_W-1:0] == phase[s]);
      valid[e] = member[e] && ready;
    end
  end

  // banks of the group that hold a leaf, ready or not, off the pick
  if (BANK_ANY) begin : g_bank_any
    for (genvar a = 0; a < NUM_BA; a++) begin : g_bank
      logic [OR_TREE_W-1:0] at_bank;

      always_comb begin
        at_bank = '0;
        for (int unsigned e = 0; e < N; e++) at_bank[e] = member[e] && (leaf_ba[e] == BA_W'(unsigned'(a)));
      end

      assign bank_any[a] = or_tree_any(at_bank, $clog2(N));
    end
  end else begin : g_no_bank_any
    assign bank_any = '0;
  end

  // the best priority level first, then entries below the last served one, the highest index
  // among equals, so a tier is served in descending order from the last served entry and wraps
  // at the bottom
  /* verilator lint_off UNUSEDSIGNAL */
  logic best_below;
  /* verilator lint_on UNUSEDSIGNAL */

  qs_sch_prio_pick #(
      .N     (N),
      .LEVELS(PRIO_LEVELS),
      .LOW_W (PRIO_LOW_W),
      .PAY_W (PAY_W),
      .IDX_W (IDX_W),
      .MULTI (MULTI)
  ) u_pick (
      .valid       (valid),
      .level_high  (leaf_level_high),
      .level_low   (leaf_level_low),
      .over        (leaf_over),
      .low         (below),
      .payload     (leaf_pay),
      .found       (found),
      .multi       (multi),
      .best_level  (best_prio),
      .best_low    (best_below),
      .idx         (idx),
      .best_payload(best_pay)
  );

endmodule
