module qs_timing_engine
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
#(
    parameter int unsigned BUILT_BG = NUM_BG
) (
    input logic    clk,
    input logic    rst_n,
    input qs_cfg_t cfg,

    // picks of this cycle from stage two
    input qs_te_cas_pick_t il_te_cas_pick,
    input qs_te_act_pick_t il_te_act_pick,
    input qs_te_pre_pick_t il_te_pre_pick,
    // only the command, rank, bank index and MPC opcode of the maintenance record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_dfi_cmd_t     il_te_maint,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            il_te_maint_issue,

    // legal bits for the coming cycle
    output logic               [NUM_BANKS-1:0] te_il_act_legal,
    output logic               [NUM_BANKS-1:0] te_il_rd_legal,
    output logic               [NUM_BANKS-1:0] te_il_wr_legal,
    output logic               [NUM_BANKS-1:0] te_il_pre_legal,
    output qs_te_maint_legal_t [NUM_RANKS-1:0] te_il_maint_legal,

    // legal in the cycle after the coming one if the coming one issues nothing
    output logic [NUM_BANKS-1:0] te_sch_act_rdy,
    output logic [NUM_BANKS-1:0] te_sch_rd_rdy,
    output logic [NUM_BANKS-1:0] te_sch_wr_rdy,
    output logic [NUM_BANKS-1:0] te_sch_pre_rdy,

    // bank table
    output logic [NUM_BANKS-1:0]            te_cq_bank_open,
    output logic [NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row,
    output logic                            te_all_idle
);

  qs_te_rules_t rules_q;

  qs_te_cfg u_cfg (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .rules_q(rules_q)
  );

  // stop
  // Clearing START returns the bank table and every rank's power state to reset in the second
  // cycle after cfg.start falls. The bank table is closed through the PREab path of each rank,
  // which costs no flop per bank, and the running rules are left to count out.
  logic stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stop_q <= 1'b0;
    else stop_q <= !cfg.start;
  end

  // decode of the cycle's commands per rank
  qs_te_rank_cmd_t [NUM_RANKS-1:0] rank_cmd;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      logic maint_here;
      logic cas_here;
      logic cas_rd;
      logic cas_wr;
      logic mrr;
      maint_here = il_te_maint_issue && (il_te_maint.rank == RANK_W'(r));
      cas_here = il_te_cas_pick.bank[BANK_W-1-:RANK_W] == RANK_W'(r);
      cas_rd = il_te_cas_pick.valid && !il_te_cas_pick.is_wr;
      cas_wr = il_te_cas_pick.valid && il_te_cas_pick.is_wr;
      mrr = il_te_maint_issue && (il_te_maint.cmd == CMD_MRR);

      rank_cmd[r].act = il_te_act_pick.valid && (il_te_act_pick.bank[BANK_W-1-:RANK_W] == RANK_W'(r));
      rank_cmd[r].pre = il_te_pre_pick.valid && (il_te_pre_pick.bank[BANK_W-1-:RANK_W] == RANK_W'(r));

      // the MRR is the cycle's CAS and returns a burst like a RD
      rank_cmd[r].rd_same = (cas_rd && cas_here) || (mrr && maint_here);
      rank_cmd[r].wr_same = cas_wr && cas_here;
      rank_cmd[r].rd_other = (cas_rd && !cas_here) || (mrr && !maint_here);
      rank_cmd[r].wr_other = cas_wr && !cas_here;

      rank_cmd[r].refab = maint_here && (il_te_maint.cmd == CMD_REFAB);
      rank_cmd[r].rfmab = maint_here && (il_te_maint.cmd == CMD_RFMAB);
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        rank_cmd[r].refsb[a] = maint_here && (il_te_maint.cmd == CMD_REFSB) &&
            (il_te_maint.ba == BA_W'(a));
        rank_cmd[r].rfmsb[a] = maint_here && (il_te_maint.cmd == CMD_RFMSB) &&
            (il_te_maint.ba == BA_W'(a));
      end
      rank_cmd[r].preab = stop_q || (maint_here && (il_te_maint.cmd == CMD_PREAB));
      rank_cmd[r].mrw = maint_here && (il_te_maint.cmd == CMD_MRW);
      rank_cmd[r].mrr = maint_here && (il_te_maint.cmd == CMD_MRR);
      rank_cmd[r].zqlat = maint_here && (il_te_maint.cmd == CMD_MPC) &&
          (il_te_maint.mpc_op == MPC_ZQCAL_LATCH);
      rank_cmd[r].pde = maint_here && (il_te_maint.cmd == CMD_PDE);
      rank_cmd[r].pdx = maint_here && (il_te_maint.cmd == CMD_PDX);
      rank_cmd[r].sre = maint_here && (il_te_maint.cmd == CMD_SRE);
      rank_cmd[r].srx = maint_here && (il_te_maint.cmd == CMD_SRX);
    end
  end

  // ranks
  qs_te_rank_ok_t    [ NUM_RANKS-1:0]                     rank_ok_d;
  qs_te_rank_ok_t    [ NUM_RANKS-1:0]                     rank_soon_d;
  qs_te_bank_maint_t [ NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_maint_d;
  // power states, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [ NUM_RANKS-1:0]                     rank_power_down;
  logic              [ NUM_RANKS-1:0]                     rank_self_refresh;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [ NUM_RANKS-1:0]                     rank_idle_d;
  logic              [NUM_GROUPS-1:0]                     group_idle_d;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    // rank 1 follows the setting at once, so its bits are right in the first cycle after reset
    qs_te_rank u_rank (
        .clk           (clk),
        .rst_n         (rst_n),
        .rules         (rules_q),
        .configured    ((r == 0) || cfg.rank2),
        .stop          (stop_q),
        .cmd           (rank_cmd[r]),
        .bank_maint_d  (bank_maint_d[r]),
        .rank_ok_d     (rank_ok_d[r]),
        .rank_soon_d   (rank_soon_d[r]),
        .maint_legal_q (te_il_maint_legal[r]),
        .power_down_q  (rank_power_down[r]),
        .self_refresh_q(rank_self_refresh[r]),
        .idle_d        (rank_idle_d[r])
    );
  end

  // bank groups, each with its four banks
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int unsigned RANK = g / NUM_BG;
    localparam int unsigned FIRST = g * NUM_BA;

    // groups past BUILT_BG of each rank have no timers and are never legal, which only a
    // reduced layout build uses
    if ((g % NUM_BG) < BUILT_BG) begin : g_built
      qs_te_group #(
          .GROUP(GROUP_W'(g))
      ) u_group (
          .clk           (clk),
          .rst_n         (rst_n),
          .rules         (rules_q),
          .il_te_cas_pick(il_te_cas_pick),
          .il_te_act_pick(il_te_act_pick),
          .il_te_pre_pick(il_te_pre_pick),
          .preab_hit     (rank_cmd[RANK].preab),
          .rank_ok_d     (rank_ok_d[RANK]),
          .rank_soon_d   (rank_soon_d[RANK]),
          .act_legal_q   (te_il_act_legal[FIRST+:NUM_BA]),
          .rd_legal_q    (te_il_rd_legal[FIRST+:NUM_BA]),
          .wr_legal_q    (te_il_wr_legal[FIRST+:NUM_BA]),
          .pre_legal_q   (te_il_pre_legal[FIRST+:NUM_BA]),
          .act_soon_q    (te_sch_act_rdy[FIRST+:NUM_BA]),
          .rd_soon_q     (te_sch_rd_rdy[FIRST+:NUM_BA]),
          .wr_soon_q     (te_sch_wr_rdy[FIRST+:NUM_BA]),
          .pre_soon_q    (te_sch_pre_rdy[FIRST+:NUM_BA]),
          .open_q        (te_cq_bank_open[FIRST+:NUM_BA]),
          .row_q         (te_cq_open_row[FIRST+:NUM_BA]),
          .maint_d       (bank_maint_d[RANK][(g%NUM_BG)*NUM_BA+:NUM_BA]),
          .idle_d        (group_idle_d[g])
      );
    end else begin : g_tied
      assign te_il_act_legal[FIRST+:NUM_BA] = '0;
      assign te_il_rd_legal[FIRST+:NUM_BA] = '0;
      assign te_il_wr_legal[FIRST+:NUM_BA] = '0;
      assign te_il_pre_legal[FIRST+:NUM_BA] = '0;
      assign te_sch_act_rdy[FIRST+:NUM_BA] = '0;
      assign te_sch_rd_rdy[FIRST+:NUM_BA] = '0;
      assign te_sch_wr_rdy[FIRST+:NUM_BA] = '0;
      assign te_sch_pre_rdy[FIRST+:NUM_BA] = '0;
      assign te_cq_bank_open[FIRST+:NUM_BA] = '0;
      assign te_cq_open_row[FIRST+:NUM_BA] = '0;
      assign bank_maint_d[RANK][(g%NUM_BG)*NUM_BA+:NUM_BA] = '1;
      assign group_idle_d[g] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) te_all_idle <= 1'b1;
    else te_all_idle <= (&rank_idle_d) && (&group_idle_d);
  end

endmodule
