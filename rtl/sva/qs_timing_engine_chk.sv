module qs_timing_engine_chk
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    // the bundle is read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input qs_te_cas_pick_t il_te_cas_pick,
    input qs_te_act_pick_t il_te_act_pick,
    input qs_te_pre_pick_t il_te_pre_pick,
    input qs_dfi_cmd_t     il_te_maint,
    input logic            il_te_maint_issue,

    input logic               [NUM_BANKS-1:0]            te_il_act_legal,
    input logic               [NUM_BANKS-1:0]            te_il_rd_legal,
    input logic               [NUM_BANKS-1:0]            te_il_wr_legal,
    input logic               [NUM_BANKS-1:0]            te_il_pre_legal,
    input qs_te_maint_legal_t [NUM_RANKS-1:0]            te_il_maint_legal,
    input logic               [NUM_BANKS-1:0]            te_sch_act_rdy,
    input logic               [NUM_BANKS-1:0]            te_sch_rd_rdy,
    input logic               [NUM_BANKS-1:0]            te_sch_wr_rdy,
    input logic               [NUM_BANKS-1:0]            te_sch_pre_rdy,
    input logic               [NUM_BANKS-1:0]            te_cq_bank_open,
    input logic               [NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row,
    input logic                                          te_all_idle,
    input logic               [NUM_RANKS-1:0]            rank_power_down,
    input logic               [NUM_RANKS-1:0]            rank_self_refresh
);

  // the properties sample rst_n on clk while the design uses it as an asynchronous reset
  // verilator lint_off SYNCASYNCNET
  // the command records are read in part
  // verilator lint_off UNUSEDSIGNAL

  function automatic logic maint_kind(qs_cmd_e cmd);
    return cmd inside {CMD_PREAB, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, CMD_MRW, CMD_MRR,
                       CMD_MPC, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX};
  endfunction

  function automatic logic maint_bit(qs_te_maint_legal_t legal, qs_dfi_cmd_t cmd);
    case (cmd.cmd)
      CMD_REFAB: return legal.refab;
      CMD_RFMAB: return legal.rfmab;
      CMD_REFSB: return legal.refsb[cmd.ba];
      CMD_RFMSB: return legal.rfmsb[cmd.ba];
      CMD_PREAB: return legal.preab;
      CMD_MRW: return legal.mrw;
      CMD_MRR: return legal.mrr;
      CMD_MPC: return legal.mpc;
      CMD_PDE: return legal.pde;
      CMD_PDX: return legal.pdx;
      CMD_SRE: return legal.sre;
      CMD_SRX: return legal.srx;
      CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PRESB: return 1'b0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [RANK_W-1:0] rank_of(logic [BANK_W-1:0] bank);
    return bank[BANK_W-1-:RANK_W];
  endfunction

  // decode of the cycle
  logic maint_refresh;
  logic maint_rank_wide;
  logic maint_mrr;
  logic cas_to_maint_rank;
  logic act_to_maint_rank;
  logic pre_to_maint_rank;
  logic quiet;

  always_comb begin
    maint_refresh = il_te_maint_issue &&
        (il_te_maint.cmd inside {CMD_REFAB, CMD_RFMAB, CMD_REFSB, CMD_RFMSB});
    maint_rank_wide = il_te_maint_issue &&
        (il_te_maint.cmd inside {CMD_PREAB, CMD_MRW, CMD_MPC, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX});
    maint_mrr = il_te_maint_issue && (il_te_maint.cmd == CMD_MRR);
    cas_to_maint_rank = il_te_cas_pick.valid && (rank_of(il_te_cas_pick.bank) == il_te_maint.rank);
    act_to_maint_rank = il_te_act_pick.valid && (rank_of(il_te_act_pick.bank) == il_te_maint.rank);
    pre_to_maint_rank = il_te_pre_pick.valid && (rank_of(il_te_pre_pick.bank) == il_te_maint.rank);
    quiet = !il_te_cas_pick.valid && !il_te_act_pick.valid && !il_te_pre_pick.valid &&
        !il_te_maint_issue;
  end

  // every pick had its legal bit
  a_cas_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_cas_pick.valid |->
      (il_te_cas_pick.is_wr ? te_il_wr_legal[il_te_cas_pick.bank] : te_il_rd_legal[il_te_cas_pick.bank]));

  a_act_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_act_pick.valid |-> te_il_act_legal[il_te_act_pick.bank]);

  a_pre_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_pre_pick.valid |-> te_il_pre_legal[il_te_pre_pick.bank]);

  a_maint_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_maint_issue |-> il_te_maint.valid && maint_kind(
      il_te_maint.cmd
  ));

  a_maint_legal :
  assert property (@(posedge clk) disable iff (!rst_n) il_te_maint_issue |-> maint_bit(
      te_il_maint_legal[il_te_maint.rank], il_te_maint
  ));

  // commands that may share a cycle
  a_cas_pre_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_cas_pick.valid && il_te_pre_pick.valid |-> il_te_cas_pick.bank != il_te_pre_pick.bank);

  a_cas_act_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_cas_pick.valid && il_te_act_pick.valid |-> il_te_cas_pick.bank != il_te_act_pick.bank);

  a_act_pre_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_act_pick.valid && il_te_pre_pick.valid |-> il_te_act_pick.bank != il_te_pre_pick.bank);

  a_refresh_pair :
  assert property (@(posedge clk) disable iff (!rst_n) maint_refresh |-> !act_to_maint_rank);

  a_rank_wide_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_rank_wide |-> !cas_to_maint_rank && !act_to_maint_rank && !pre_to_maint_rank);

  a_mrr_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_mrr |-> !il_te_cas_pick.valid && !act_to_maint_rank && !pre_to_maint_rank);

  // bank state against the legal and soon bits
  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((te_il_act_legal | te_sch_act_rdy) & te_cq_bank_open) == '0);

  a_access_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((te_il_rd_legal | te_il_wr_legal | te_il_pre_legal | te_sch_rd_rdy | te_sch_wr_rdy |
        te_sch_pre_rdy) & ~te_cq_bank_open) == '0);

  a_idle_closed :
  assert property (@(posedge clk) disable iff (!rst_n) te_all_idle |-> te_cq_bank_open == '0);

  // bank table follows the picks
  a_act_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_act_pick.valid |=> te_cq_bank_open[$past(
      il_te_act_pick.bank
  )] && te_cq_open_row[$past(
      il_te_act_pick.bank
  )] == $past(
      il_te_act_pick.row
  ));

  a_pre_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_pre_pick.valid |=> !te_cq_bank_open[$past(
      il_te_pre_pick.bank
  )]);

  a_ap_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_cas_pick.valid && il_te_cas_pick.ap |=> !te_cq_bank_open[$past(
      il_te_cas_pick.bank
  )]);

  a_cas_keeps_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      il_te_cas_pick.valid && !il_te_cas_pick.ap |=> te_cq_bank_open[$past(
      il_te_cas_pick.bank
  )]);

  // power states
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    localparam int unsigned FIRST = r * BANKS_PER_RANK;
    logic asleep;
    logic absent;
    assign asleep = rank_power_down[r] || rank_self_refresh[r];
    assign absent = (r != 0) && !cfg.rank2;

    a_one_state :
    assert property (@(posedge clk) disable iff (!rst_n) !(rank_power_down[r] && rank_self_refresh[r]));

    a_asleep_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        asleep |-> (te_il_act_legal[FIRST+:BANKS_PER_RANK] | te_il_rd_legal[FIRST+:BANKS_PER_RANK] |
                    te_il_wr_legal[FIRST+:BANKS_PER_RANK] | te_il_pre_legal[FIRST+:BANKS_PER_RANK]) == '0);

    a_exit_only_asleep :
    assert property (@(posedge clk) disable iff (!rst_n)
        !asleep |-> !te_il_maint_legal[r].pdx && !te_il_maint_legal[r].srx);

    a_absent_rank :
    assert property (@(posedge clk) disable iff (!rst_n) absent && $past(
        absent
    ) && $past(
        absent, 2
    ) |-> te_il_maint_legal[r] == '0 && te_il_act_legal[FIRST+:BANKS_PER_RANK] == '0 &&
        te_il_rd_legal[FIRST+:BANKS_PER_RANK] == '0);

    a_pde_sleeps :
    assert property (@(posedge clk) disable iff (!rst_n)
        il_te_maint_issue && il_te_maint.rank == RANK_W'(unsigned'(r)) && il_te_maint.cmd == CMD_PDE |=>
        rank_power_down[r]);

    a_sre_sleeps :
    assert property (@(posedge clk) disable iff (!rst_n)
        il_te_maint_issue && il_te_maint.rank == RANK_W'(unsigned'(r)) && il_te_maint.cmd == CMD_SRE |=>
        rank_self_refresh[r]);
  end

  // A quiet cycle turns the soon bits into the next legal bits, unless the rules changed within
  // the two-cycle configuration and legal-bit pipeline or reset was just released. A stop acts on
  // the engine in the cycle after cfg.start is low, like a command, so that cycle is not quiet.
  logic [2:0] running_q;
  logic start_q1;
  qs_timing_cfg_t timing_q1;
  qs_timing_cfg_t timing_q2;
  logic rank2_q1;
  logic rank2_q2;
  logic rules_steady;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
      start_q1  <= 1'b0;
      timing_q1 <= '0;
      timing_q2 <= '0;
      rank2_q1  <= 1'b0;
      rank2_q2  <= 1'b0;
    end else begin
      running_q <= {running_q[1:0], 1'b1};
      start_q1  <= cfg.start;
      timing_q1 <= cfg.timing;
      timing_q2 <= timing_q1;
      rank2_q1  <= cfg.rank2;
      rank2_q2  <= rank2_q1;
    end
  end

  assign rules_steady = running_q[2] && start_q1 && (cfg.timing == timing_q1) && (timing_q1 == timing_q2) &&
      (cfg.rank2 == rank2_q1) && (rank2_q1 == rank2_q2);

  a_soon_act :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && rules_steady |=> te_il_act_legal == $past(
      te_sch_act_rdy
  ));

  a_soon_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && rules_steady |=> te_il_rd_legal == $past(
      te_sch_rd_rdy
  ));

  a_soon_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && rules_steady |=> te_il_wr_legal == $past(
      te_sch_wr_rdy
  ));

  a_soon_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && rules_steady |=> te_il_pre_legal == $past(
      te_sch_pre_rdy
  ));

endmodule
