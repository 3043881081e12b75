module qs_refresh_rh
  import qs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input qs_cfg_t cfg,
    input logic ip_rh_run,

    input logic [NUM_RANKS-1:0] cq_rank_busy,
    input qs_act_evt_t          sch_rh_act,

    output qs_maint_req_t        rh_sch_maint,
    input  logic                 sch_rh_maint_ack,
    output logic [NUM_BANKS-1:0] rh_sch_act_block,

    output logic rh_refab_pulse,
    output logic rh_refsb_pulse,
    output logic rh_rfm_pulse
);

  localparam int unsigned CREDIT_W = 6;
  localparam int unsigned NCK_PER_CYCLE = 8;
  localparam logic signed [CREDIT_W-1:0] CREDIT_ONE = 6'sd1;
  localparam logic signed [CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};

  logic [REFI_W-1:0] refi;
  logic [REFI_W:0] refi_less_cycle_q;
  logic refi_short_q;
  logic [REFI_W:0] phase_q;
  logic [REFI_W:0] phase_wrap;
  logic interval_tick;

  logic signed [CREDIT_W-1:0] credit_q[NUM_RANKS];
  logic signed [CREDIT_W-1:0] postpone_limit;
  logic signed [CREDIT_W-1:0] pullin_limit;
  logic [NUM_RANKS-1:0] rank_present;
  logic [NUM_RANKS-1:0] rank_urgent;
  logic [NUM_RANKS-1:0] rank_allowed;
  logic [NUM_RANKS-1:0] rank_want;
  logic [NUM_RANKS-1:0] rank_want_urgent;
  logic [NUM_RANKS-1:0] rank_issued;
  logic [RANK_W-1:0] pick_rank;

  qs_maint_req_t req_q;
  logic req_ack;
  logic refab_pulse_q;
  logic unused_inputs;

  // interval timer
  // until REFsb exists, both 2x modes refresh all banks at tREFI2
  assign refi = (cfg.rh.ref_mode == REF_1X_AB) ? cfg.timing.refi1 : cfg.timing.refi2;

  // tREFI below one cycle of nCK is treated as one interval per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refi_less_cycle_q <= '0;
      refi_short_q      <= 1'b1;
    end else begin
      refi_less_cycle_q <= (REFI_W + 1)'(refi) - (REFI_W + 1)'(NCK_PER_CYCLE);
      refi_short_q      <= (refi <= REFI_W'(NCK_PER_CYCLE));
    end
  end

  assign interval_tick = refi_short_q || (phase_q >= refi_less_cycle_q);
  assign phase_wrap = phase_q - refi_less_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (!ip_rh_run || refi_short_q) begin
      phase_q <= '0;
    end else begin
      phase_q <= interval_tick ? phase_wrap : phase_q + (REFI_W + 1)'(NCK_PER_CYCLE);
    end
  end

  // refresh credit per rank
  assign postpone_limit = $signed(CREDIT_W'(cfg.rh.postpone_max));
  assign pullin_limit = -$signed(CREDIT_W'(cfg.rh.pullin_max));
  assign req_ack = req_q.valid && sch_rh_maint_ack;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    assign rank_present[r] = (r == 0) || cfg.rank2;
    assign rank_issued[r] = req_ack && (req_q.rank == RANK_W'(unsigned'(r)));
    // urgent from the postpone limit on, a full tREFI before the credit could pass it
    assign rank_urgent[r] = rank_present[r] && (credit_q[r] >= postpone_limit);
    assign rank_allowed[r] = rank_present[r] && (credit_q[r] > pullin_limit);
    assign rank_want[r] = rank_allowed[r] && (rank_urgent[r] || !cq_rank_busy[r]);
    assign rank_want_urgent[r] = rank_want[r] && rank_urgent[r];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[r] <= '0;
      end else if (!ip_rh_run) begin
        credit_q[r] <= '0;
      end else if (interval_tick && !rank_issued[r]) begin
        if (credit_q[r] != CREDIT_MAX) credit_q[r] <= credit_q[r] + CREDIT_ONE;
      end else if (!interval_tick && rank_issued[r]) begin
        credit_q[r] <= credit_q[r] - CREDIT_ONE;
      end
    end
  end

  assign pick_rank = rank_want_urgent[0] ? '0
      : rank_want_urgent[1] ? '1
      : rank_want[0] ? '0 : '1;

  // one request at a time
  // a pending request turns urgent when any rank is urgent, so a pull-in REF that the
  // scheduler holds back cannot delay the other rank's refresh by more than one close-out
  // and one tRFC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (!ip_rh_run) begin
      req_q <= '0;
    end else if (req_q.valid) begin
      if (req_ack) req_q.valid <= 1'b0;
      else req_q.urgent <= req_q.urgent || (rank_urgent != '0);
    end else if (rank_want != '0) begin
      req_q        <= '0;
      req_q.valid  <= 1'b1;
      req_q.cmd    <= CMD_REFAB;
      req_q.rank   <= pick_rank;
      req_q.urgent <= rank_urgent != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) refab_pulse_q <= 1'b0;
    else refab_pulse_q <= req_ack;
  end

  // refsb, rfm and the row-hammer trackers are not implemented yet
  assign unused_inputs = (^sch_rh_act) ^ (^cfg);
  assign rh_sch_act_block = '0;
  assign rh_refsb_pulse = 1'b0;
  assign rh_rfm_pulse = 1'b0;

  assign rh_sch_maint = req_q;
  assign rh_refab_pulse = refab_pulse_q;

endmodule
