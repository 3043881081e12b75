module qs_te_bank
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  qs_te_bank_hit_t hit,
    input  qs_te_bank_upd_t upd,
    output qs_te_bank_t     bank_q,
    output logic            idle_d
);

  qs_te_bank_t bank_d;

  logic open_mid;
  logic preab_close;
  logic [TE_T_W-1:0] act_term;

  // the veto leaves at most one of act, cas and pre per bank, and a preab can only follow
  always_comb begin
    open_mid = hit.act || (bank_q.open && !hit.pre && !(hit.cas && hit.cas_ap));
    preab_close = hit.preab && open_mid;

    if (hit.act && preab_close) act_term = upd.act_closed;
    else if (hit.act) act_term = upd.act_act;
    else if (hit.cas && hit.cas_ap) act_term = upd.cas_act;
    else if (hit.pre) act_term = upd.pre_act;
    else if (preab_close || hit.refsb) act_term = upd.maint_act;
    else act_term = '0;

    bank_d.open = open_mid && !preab_close;
    bank_d.row  = hit.act ? upd.act_row : bank_q.row;
    bank_d.act  = te_max(te_next_cycle(bank_q.act), act_term);

    if (hit.act) begin
      bank_d.cas = upd.act_cas;
      bank_d.pre = upd.act_pre;
    end else if (hit.cas) begin
      bank_d.cas = TE_SHORT_W'(te_next_cycle(TE_T_W'(bank_q.cas)));
      bank_d.pre = upd.cas_pre;
    end else begin
      bank_d.cas = TE_SHORT_W'(te_next_cycle(TE_T_W'(bank_q.cas)));
      bank_d.pre = TE_MID_W'(te_next_cycle(TE_T_W'(bank_q.pre)));
    end
  end

  assign idle_d = !bank_d.open && (bank_d.act == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_q <= '0;
    else bank_q <= bank_d;
  end

endmodule
