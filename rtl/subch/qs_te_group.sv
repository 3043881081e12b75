module qs_te_group
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
#(
    parameter logic [GROUP_W-1:0] GROUP = '0
) (
    input logic         clk,
    input logic         rst_n,
    input qs_te_rules_t rules,

    input qs_te_cas_pick_t il_te_cas_pick,
    input qs_te_act_pick_t il_te_act_pick,
    input qs_te_pre_pick_t il_te_pre_pick,
    input logic            preab_hit,

    // conditions of the group's rank for the coming cycle and the one after
    input qs_te_rank_ok_t rank_ok_d,
    input qs_te_rank_ok_t rank_soon_d,

    output logic              [NUM_BA-1:0]            act_legal_q,
    output logic              [NUM_BA-1:0]            rd_legal_q,
    output logic              [NUM_BA-1:0]            wr_legal_q,
    output logic              [NUM_BA-1:0]            pre_legal_q,
    output logic              [NUM_BA-1:0]            act_soon_q,
    output logic              [NUM_BA-1:0]            rd_soon_q,
    output logic              [NUM_BA-1:0]            wr_soon_q,
    output logic              [NUM_BA-1:0]            pre_soon_q,
    output logic              [NUM_BA-1:0]            open_q,
    output logic              [NUM_BA-1:0][ROW_W-1:0] row_q,
    output qs_te_bank_maint_t [NUM_BA-1:0]            maint_d,
    output logic                                      idle_d
);

  // decode of the picks against this group's own index
  logic              act_in_group;
  logic              cas_in_group;
  logic [NUM_BA-1:0] act_hit;
  logic [NUM_BA-1:0] cas_hit;
  logic [NUM_BA-1:0] pre_hit;

  always_comb begin
    act_in_group = il_te_act_pick.valid && (il_te_act_pick.bank[BANK_W-1:BA_W] == GROUP);
    cas_in_group = il_te_cas_pick.valid && (il_te_cas_pick.bank[BANK_W-1:BA_W] == GROUP);
    for (int unsigned a = 0; a < NUM_BA; a++) begin
      act_hit[a] = act_in_group && (il_te_act_pick.bank[BA_W-1:0] == BA_W'(a));
      cas_hit[a] = cas_in_group && (il_te_cas_pick.bank[BA_W-1:0] == BA_W'(a));
      pre_hit[a] = il_te_pre_pick.valid && (il_te_pre_pick.bank == {GROUP, BA_W'(a)});
    end
  end

  // banks
  logic [NUM_BA-1:0] bank_act_ok;
  logic [NUM_BA-1:0] bank_act_soon;
  logic [NUM_BA-1:0] bank_cas_ok;
  logic [NUM_BA-1:0] bank_cas_soon;
  logic [NUM_BA-1:0] bank_pre_ok;
  logic [NUM_BA-1:0] bank_pre_soon;
  logic [NUM_BA-1:0] bank_idle;

  for (genvar a = 0; a < NUM_BA; a++) begin : g_bank
    qs_te_bank u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .rules     (rules),
        .act_hit   (act_hit[a]),
        .act_row   (il_te_act_pick.row),
        .cas_hit   (cas_hit[a]),
        .cas_wr    (il_te_cas_pick.is_wr),
        .cas_ap    (il_te_cas_pick.ap),
        .pre_hit   (pre_hit[a]),
        .preab_hit (preab_hit),
        .open_q    (open_q[a]),
        .row_q     (row_q[a]),
        .act_ok_d  (bank_act_ok[a]),
        .act_soon_d(bank_act_soon[a]),
        .cas_ok_d  (bank_cas_ok[a]),
        .cas_soon_d(bank_cas_soon[a]),
        .pre_ok_d  (bank_pre_ok[a]),
        .pre_soon_d(bank_pre_soon[a]),
        .maint_d   (maint_d[a]),
        .idle_d    (bank_idle[a])
    );
  end

  // group rules: tRRD_L, tCCD_L and tWTR_L toward a RD, tCCD_L_WR toward a WR
  logic wr_in_group;
  logic rd_in_group;

  assign wr_in_group = cas_in_group && il_te_cas_pick.is_wr;
  assign rd_in_group = cas_in_group && !il_te_cas_pick.is_wr;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [TE_SHORT_W-1:0] act_cycles_q;
  logic [           1:0] act_legal;
  logic [           1:0] act_soon;
  logic [TE_SHORT_W-1:0] ccd_cycles_q;
  logic [           1:0] ccd_legal;
  logic [           1:0] ccd_soon;
  logic [ TE_BANK_W-1:0] wtr_cycles_q;
  logic [           1:0] wtr_legal;
  logic [           1:0] wtr_soon;
  logic [TE_SHORT_W-1:0] wr_cycles_q;
  logic [           1:0] wr_legal;
  logic [           1:0] wr_soon;
  /* verilator lint_on UNUSEDSIGNAL */

  qs_te_timer #(
      .WIDTH(TE_SHORT_W),
      .EARLY(1),
      .LOADS(1)
  ) u_act (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (act_in_group),
      .rule    (rules.act_to_act_l),
      .cycles_q(act_cycles_q),
      .legal_d (act_legal),
      .soon_d  (act_soon)
  );

  qs_te_timer #(
      .WIDTH(TE_SHORT_W),
      .EARLY(1),
      .LOADS(1)
  ) u_ccd (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (rd_in_group),
      .rule    (rules.rd_to_rd_l),
      .cycles_q(ccd_cycles_q),
      .legal_d (ccd_legal),
      .soon_d  (ccd_soon)
  );

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wtr (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (wr_in_group),
      .rule    (rules.wr_to_rd_l),
      .cycles_q(wtr_cycles_q),
      .legal_d (wtr_legal),
      .soon_d  (wtr_soon)
  );

  qs_te_timer #(
      .WIDTH(TE_SHORT_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wr (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (wr_in_group),
      .rule    (rules.wr_to_wr_l),
      .cycles_q(wr_cycles_q),
      .legal_d (wr_legal),
      .soon_d  (wr_soon)
  );

  logic rd_legal;
  logic rd_soon;

  assign rd_legal = ccd_legal[0] && wtr_legal[0];
  assign rd_soon  = ccd_soon[0] && wtr_soon[0];

  // legal and soon bits, registered
  logic [NUM_BA-1:0] act_legal_d;
  logic [NUM_BA-1:0] rd_legal_d;
  logic [NUM_BA-1:0] wr_legal_d;
  logic [NUM_BA-1:0] pre_legal_d;
  logic [NUM_BA-1:0] act_soon_d;
  logic [NUM_BA-1:0] rd_soon_d;
  logic [NUM_BA-1:0] wr_soon_d;
  logic [NUM_BA-1:0] pre_soon_d;

  always_comb begin
    for (int unsigned a = 0; a < NUM_BA; a++) begin
      act_legal_d[a] = bank_act_ok[a] && act_legal[0] && rank_ok_d.act && rank_ok_d.index_act[a];
      rd_legal_d[a] = bank_cas_ok[a] && rd_legal && rank_ok_d.rd;
      wr_legal_d[a] = bank_cas_ok[a] && wr_legal[0] && rank_ok_d.wr;
      pre_legal_d[a] = bank_pre_ok[a] && rank_ok_d.pre;
      act_soon_d[a] = bank_act_soon[a] && act_soon[0] && rank_soon_d.act && rank_soon_d.index_act[a];
      rd_soon_d[a] = bank_cas_soon[a] && rd_soon && rank_soon_d.rd;
      wr_soon_d[a] = bank_cas_soon[a] && wr_soon[0] && rank_soon_d.wr;
      pre_soon_d[a] = bank_pre_soon[a] && rank_soon_d.pre;
    end
  end

  assign idle_d = (&bank_idle) && act_legal[0] && rd_legal && wr_legal[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_legal_q <= '0;
      rd_legal_q  <= '0;
      wr_legal_q  <= '0;
      pre_legal_q <= '0;
      act_soon_q  <= '0;
      rd_soon_q   <= '0;
      wr_soon_q   <= '0;
      pre_soon_q  <= '0;
    end else begin
      act_legal_q <= act_legal_d;
      rd_legal_q  <= rd_legal_d;
      wr_legal_q  <= wr_legal_d;
      pre_legal_q <= pre_legal_d;
      act_soon_q  <= act_soon_d;
      rd_soon_q   <= rd_soon_d;
      wr_soon_q   <= wr_soon_d;
      pre_soon_q  <= pre_soon_d;
    end
  end

endmodule
