module qs_te_bank
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    // each bank reads only its own rules
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_te_rules_t rules,
    /* verilator lint_on UNUSEDSIGNAL */

    // commands of the cycle to this bank
    input logic             act_hit,
    input logic [ROW_W-1:0] act_row,
    input logic             cas_hit,
    input logic             cas_wr,
    input logic             cas_ap,
    input logic             pre_hit,
    input logic             preab_hit,

    output logic                          open_q,
    output logic              [ROW_W-1:0] row_q,
    output logic                          act_ok_d,
    output logic                          act_soon_d,
    output logic                          cas_ok_d,
    output logic                          cas_soon_d,
    output logic                          pre_ok_d,
    output logic                          pre_soon_d,
    output qs_te_bank_maint_t             maint_d,
    output logic                          idle_d
);

  // load decode
  logic open_d;
  logic close_ap;
  logic cas_rd;
  logic cas_wr_hit;

  always_comb begin
    close_ap = cas_hit && cas_ap;
    cas_rd = cas_hit && !cas_wr;
    cas_wr_hit = cas_hit && cas_wr;
    open_d = act_hit || (open_q && !(pre_hit || close_ap || preab_hit));
  end

  /* verilator lint_off UNUSEDSIGNAL */

  // act to cas and act to act
  logic [TE_MID_W-1:0] rcd_cycles_q;
  logic [1:0] rcd_legal;
  logic [1:0] rcd_soon;

  qs_te_timer #(
      .WIDTH(TE_MID_W),
      .EARLY(1),
      .LOADS(1)
  ) u_rcd (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (act_hit),
      .rule    (rules.act_to_cas),
      .cycles_q(rcd_cycles_q),
      .legal_d (rcd_legal),
      .soon_d  (rcd_soon)
  );

  logic [TE_SHORT_W-1:0] rc_cycles_q;
  logic [1:0] rc_legal;
  logic [1:0] rc_soon;

  qs_te_timer #(
      .WIDTH(TE_SHORT_W),
      .EARLY(1),
      .LOADS(1)
  ) u_rc (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (act_hit),
      .rule    (rules.act_to_act),
      .cycles_q(rc_cycles_q),
      .legal_d (rc_legal),
      .soon_d  (rc_soon)
  );

  // precharge rules, strict for PREab and one cycle earlier for PRE where the slots allow
  logic [TE_MID_W-1:0] ras_cycles_q;
  logic [1:0] ras_legal;
  logic [1:0] ras_soon;

  qs_te_timer #(
      .WIDTH(TE_MID_W),
      .EARLY(1),
      .LOADS(1)
  ) u_ras (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (act_hit),
      .rule    (rules.act_to_pre),
      .cycles_q(ras_cycles_q),
      .legal_d (ras_legal),
      .soon_d  (ras_soon)
  );

  logic [TE_SHORT_W-1:0] rtp_cycles_q;
  logic [1:0] rtp_legal;
  logic [1:0] rtp_soon;

  qs_te_timer #(
      .WIDTH(TE_SHORT_W),
      .EARLY(1),
      .LOADS(1)
  ) u_rtp (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cas_rd),
      .rule    (rules.rd_to_pre),
      .cycles_q(rtp_cycles_q),
      .legal_d (rtp_legal),
      .soon_d  (rtp_soon)
  );

  logic [TE_BANK_W-1:0] wrr_cycles_q;
  logic [1:0] wrr_legal;
  logic [1:0] wrr_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wrr (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cas_wr_hit),
      .rule    (rules.wr_to_pre),
      .cycles_q(wrr_cycles_q),
      .legal_d (wrr_legal),
      .soon_d  (wrr_soon)
  );

  // tRP, strict for refresh and one cycle earlier for ACT where the slots allow. A PREab restarts
  // it in every bank of its rank.
  logic [TE_MID_W-1:0] rp_cycles_q;
  logic [1:0] rp_legal;
  logic [1:0] rp_soon;

  qs_te_timer #(
      .WIDTH(TE_MID_W),
      .EARLY(1),
      .LOADS(2)
  ) u_rp (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    ({pre_hit, preab_hit}),
      .rule    ({rules.pre_to_act, rules.preab_to_act}),
      .cycles_q(rp_cycles_q),
      .legal_d (rp_legal),
      .soon_d  (rp_soon)
  );

  // The auto-precharge lengths run from every ACT, RD and WR. After an explicit PRE they are
  // implied by the PRE rules and tRP, so they apply whatever closed the bank.
  logic [TE_BANK_W-1:0] ap_act_cycles_q;
  logic [1:0] ap_act_legal;
  logic [1:0] ap_act_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_ap_act (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (act_hit),
      .rule    (rules.act_via_ap),
      .cycles_q(ap_act_cycles_q),
      .legal_d (ap_act_legal),
      .soon_d  (ap_act_soon)
  );

  logic [TE_MID_W-1:0] ap_rd_cycles_q;
  logic [1:0] ap_rd_legal;
  logic [1:0] ap_rd_soon;

  qs_te_timer #(
      .WIDTH(TE_MID_W),
      .EARLY(1),
      .LOADS(1)
  ) u_ap_rd (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cas_rd),
      .rule    (rules.rd_via_ap),
      .cycles_q(ap_rd_cycles_q),
      .legal_d (ap_rd_legal),
      .soon_d  (ap_rd_soon)
  );

  logic [TE_BANK_W-1:0] ap_wr_cycles_q;
  logic [1:0] ap_wr_legal;
  logic [1:0] ap_wr_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_ap_wr (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cas_wr_hit),
      .rule    (rules.wr_via_ap),
      .cycles_q(ap_wr_cycles_q),
      .legal_d (ap_wr_legal),
      .soon_d  (ap_wr_soon)
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // bank table
  logic open_en;
  assign open_en = act_hit || pre_hit || close_ap || preab_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if (open_en) open_q <= open_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_q <= '0;
    else if (act_hit) row_q <= act_row;
  end

  // conditions of the coming cycle
  logic pre_rules;
  logic pre_rules_soon;
  logic closed_rules;
  logic closed_rules_soon;

  always_comb begin
    pre_rules = ras_legal[1] && rtp_legal[1] && wrr_legal[1];
    pre_rules_soon = ras_soon[1] && rtp_soon[1] && wrr_soon[1];
    closed_rules = rp_legal[1] && ap_act_legal[1] && ap_rd_legal[1] && ap_wr_legal[1];
    closed_rules_soon = rp_soon[1] && ap_act_soon[1] && ap_rd_soon[1] && ap_wr_soon[1];

    act_ok_d = !open_d && closed_rules && rc_legal[0];
    act_soon_d = !open_d && closed_rules_soon && rc_soon[0];
    cas_ok_d = open_d && rcd_legal[0];
    cas_soon_d = open_d && rcd_soon[0];
    pre_ok_d = open_d && pre_rules;
    pre_soon_d = open_d && pre_rules_soon;
    maint_d.closed_ready = !open_d && rp_legal[0] && ap_act_legal[0] && ap_rd_legal[0] &&
        ap_wr_legal[0];
    maint_d.pre_ready = !open_d || (ras_legal[0] && rtp_legal[0] && wrr_legal[0]);
    idle_d = maint_d.closed_ready && rc_legal[0] && rcd_legal[0] && pre_rules;
  end

endmodule
