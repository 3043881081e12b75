module qs_te_bank
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  qs_te_bank_hit_t hit,
    input  qs_te_bank_upd_t upd,
    output qs_te_bank_t     bank_q
);

  qs_te_bank_t bank_d;

  logic open_mid;
  logic preab_close;

  // the veto leaves at most one of act, cas and pre per bank, and a preab can only follow.
  // An ACT or a same-bank refresh finds the count already at or before its slot.
  always_comb begin
    open_mid = hit.act || (bank_q.open && !hit.pre && !(hit.cas && hit.cas_ap));
    preab_close = hit.preab && open_mid;

    if (hit.act && preab_close) bank_d.act = upd.act_closed;
    else if (hit.act) bank_d.act = upd.act_act;
    else if (hit.cas && hit.cas_ap) bank_d.act = upd.cas_act;
    else if (hit.refsb) bank_d.act = upd.maint_act;
    else if (hit.pre) bank_d.act = te_max_after(bank_q.act, upd.pre_slot, upd.rp);
    else if (preab_close) bank_d.act = te_max_after(bank_q.act, upd.maint_slot, upd.rp);
    else bank_d.act = te_next_cycle(bank_q.act);

    bank_d.open = open_mid && !preab_close;
    bank_d.row  = hit.act ? upd.act_row : bank_q.row;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_q <= '0;
    else bank_q <= bank_d;
  end

endmodule
