module qs_sch_group_pick
  import qs_pkg::*;
  import qs_sch_pkg::*;
#(
    parameter int unsigned N = RQ_DEPTH,
    parameter int unsigned PAY_W = 1,
    parameter int unsigned IDX_W = $clog2(N),
    parameter int unsigned PRIO_KEY_W = PRIO_W + CQ_TIER_W,
    parameter int unsigned PHASE_W = 1,
    parameter int unsigned GROUP_BASE = 0
) (
    input logic [N-1:0]                   leaf_valid,
    input logic [N-1:0][BANK_GROUP_W-1:0] leaf_group,
    input logic [N-1:0][        BA_W-1:0] leaf_ba,
    input logic [N-1:0]                   leaf_alt,
    input logic [N-1:0][  PRIO_KEY_W-1:0] leaf_prio,
    input logic [N-1:0][       PAY_W-1:0] leaf_pay,

    input logic [     PHASE_W-1:0] phase,
    input logic [      NUM_BA-1:0] bank_ok,
    input logic [      NUM_BA-1:0] bank_alt_ok,
    input logic [       IDX_W-1:0] last,

    output logic                  found,
    output logic                  multi,
    output logic [PRIO_KEY_W-1:0] best_prio,
    output logic [     IDX_W-1:0] idx,
    output logic [     PAY_W-1:0] best_pay
);

  localparam int unsigned LOW_W = 3;
  localparam int unsigned LOW_N = 1 << LOW_W;
  localparam int unsigned HIGH_N = (N + LOW_N - 1) / LOW_N;
  localparam int unsigned KEY_W = PRIO_KEY_W + 1;

  // the rotation compare e < last, split so that each leaf needs one gate
  logic [HIGH_N-1:0] high_below;
  logic [HIGH_N-1:0] high_equal;
  logic [ LOW_N-1:0] low_below;

  always_comb begin
    for (int unsigned h = 0; h < HIGH_N; h++) begin
      high_below[h] = (IDX_W'(h) < (last >> LOW_W));
      high_equal[h] = (IDX_W'(h) == (last >> LOW_W));
    end
    for (int unsigned l = 0; l < LOW_N; l++) begin
      low_below[l] = (LOW_W'(l) < last[LOW_W-1:0]);
    end
  end

  // leaves of this group whose bank is ready for their kind
  logic [N-1:0] valid;
  logic [N-1:0][KEY_W-1:0] key;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      logic ready;
      logic below;
      ready = leaf_alt[e] ? bank_alt_ok[leaf_ba[e]] : bank_ok[leaf_ba[e]];
      below = high_below[e>>LOW_W] || (high_equal[e>>LOW_W] && low_below[e%LOW_N]);
      valid[e] = leaf_valid[e] && (leaf_group[e] >> PHASE_W == BANK_GROUP_W'(GROUP_BASE)) &&
                 (leaf_group[e][PHASE_W-1:0] == phase) && ready;
      key[e] = {leaf_prio[e], below};
    end
  end

  // entries below the last served one go first, the highest index among equals, so a tier is
  // served in descending order from the last served entry and wraps at the bottom
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KEY_W-1:0] best_key;
  /* verilator lint_on UNUSEDSIGNAL */

  qs_sch_prio_pick #(
      .N    (N),
      .KEY_W(KEY_W),
      .PAY_W(PAY_W),
      .IDX_W(IDX_W)
  ) u_pick (
      .valid       (valid),
      .key         (key),
      .payload     (leaf_pay),
      .found       (found),
      .multi       (multi),
      .best_key    (best_key),
      .idx         (idx),
      .best_payload(best_pay)
  );

  assign best_prio = best_key[KEY_W-1:1];

endmodule
