module qs_te_timer
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
#(
    parameter int unsigned WIDTH = 7,
    parameter int unsigned EARLY = 1,
    parameter int unsigned LOADS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic        [LOADS-1:0] load,
    // each timer reads the fields of the rule that fit its width
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_te_load_t [LOADS-1:0] rule,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [WIDTH-1:0] cycles_q,
    output logic [  EARLY:0] legal_d,
    output logic [  EARLY:0] soon_d
);

  localparam logic [WIDTH-1:0] ONE = WIDTH'(1'b1);
  localparam logic [WIDTH-1:0] TWO = WIDTH'(2'd2);
  localparam logic [WIDTH-1:0] THREE = WIDTH'(2'd3);

  logic [EARLY-1:0] early_q;

  // count down, with the flags of the next count read from the present one
  logic [WIDTH-1:0] dec_cycles;
  logic [  EARLY:0] dec_legal;
  logic [  EARLY:0] dec_soon;

  always_comb begin
    dec_cycles   = (cycles_q == '0) ? '0 : cycles_q - 1'b1;
    dec_legal[0] = cycles_q <= ONE;
    dec_soon[0]  = cycles_q <= TWO;
    for (int unsigned k = 0; k < EARLY; k++) begin
      dec_legal[k+1] = dec_legal[0] || (cycles_q == TWO && early_q[k]);
      dec_soon[k+1]  = dec_soon[0] || (cycles_q == THREE && early_q[k]);
    end
  end

  // A load always starts the rule afresh, because the command that loads a timer is legal
  // only once its earlier count has run out or is a shorter count of the same rule.
  logic [LOADS-1:0][WIDTH-1:0] next_cycles;
  logic [LOADS-1:0][EARLY-1:0] next_early;
  logic [LOADS-1:0][  EARLY:0] cand_legal;
  logic [LOADS-1:0][  EARLY:0] cand_soon;

  always_comb begin
    for (int unsigned i = 0; i < LOADS; i++) begin
      next_cycles[i] = rule[i].cycles[WIDTH-1:0];
      next_early[i]  = rule[i].early[EARLY-1:0];
      cand_legal[i]  = rule[i].legal[EARLY:0];
      cand_soon[i]   = rule[i].soon[EARLY:0];
    end
  end

  // Every successor and its flags come from registered values, so the loads of the cycle, at
  // most one of which is set, only select among them.
  logic             loaded;
  logic [WIDTH-1:0] cycles_d;
  logic [EARLY-1:0] early_d;

  always_comb begin
    loaded   = |load;
    cycles_d = loaded ? '0 : dec_cycles;
    early_d  = loaded ? '0 : early_q;
    legal_d  = loaded ? '0 : dec_legal;
    soon_d   = loaded ? '0 : dec_soon;
    for (int unsigned i = 0; i < LOADS; i++) begin
      if (load[i]) begin
        cycles_d |= next_cycles[i];
        early_d |= next_early[i];
        legal_d |= cand_legal[i];
        soon_d |= cand_soon[i];
      end
    end
  end

  // the count runs every cycle until it reaches zero, so only the early bits need an enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_q <= '0;
    else cycles_q <= cycles_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) early_q <= '0;
    else if (loaded) early_q <= early_d;
  end

endmodule
