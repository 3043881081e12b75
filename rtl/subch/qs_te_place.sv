module qs_te_place
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input logic spill_q,

    // per pick, from the registers and the pick's own address
    input logic        [TE_NUM_REQ-1:0] legal,
    input logic        [TE_NUM_REQ-1:0] two_slot,
    input qs_te_mask_t [TE_NUM_REQ-1:0] need,

    // pairwise terms between the picks, from their addresses only
    input logic                                          act_after_cas_bank,
    input logic                                          pre_after_cas_bank,
    input logic                                          pre_after_act_bank,
    input logic        [TE_REQ_MAINT-1:0]                maint_after,
    input logic        [TE_REQ_MAINT-1:0]                maint_veto,
    input logic        [TE_REQ_MAINT-1:0]                maint_bound,
    input qs_te_mask_t [TE_REQ_MAINT-1:0][NUM_SLOTS-1:0] maint_bound_mask,

    output logic        [TE_NUM_REQ-1:0] placed,
    output qs_te_mask_t [TE_NUM_REQ-1:0] placed_onehot,
    output logic                         spill_d
);

  always_comb begin
    logic [NUM_SLOTS:0] busy;

    busy = '0;
    busy[0] = spill_q;
    placed = '0;
    placed_onehot = '0;

    for (int unsigned k = 0; k < TE_NUM_REQ; k++) begin
      qs_te_mask_t free;
      qs_te_mask_t cand;
      logic ok;

      free = ~busy[NUM_SLOTS-1:0];
      if (two_slot[k]) free &= ~busy[NUM_SLOTS:1];
      cand = need[k] & free;
      ok   = legal[k];

      // same bank as an earlier pick
      if (k == TE_REQ_ACT) ok &= !(placed[TE_REQ_CAS] && act_after_cas_bank);
      if (k == TE_REQ_PRE) begin
        ok &= !(placed[TE_REQ_CAS] && pre_after_cas_bank);
        ok &= !(placed[TE_REQ_ACT] && pre_after_act_bank);
      end

      // maintenance goes after the picks of its rank and after its same-cycle bounds
      if (k == TE_REQ_MAINT) begin
        qs_te_mask_t taken;
        logic above;
        taken = '0;
        for (int unsigned j = 0; j < TE_REQ_MAINT; j++) begin
          if (maint_after[j]) begin
            taken |= placed_onehot[j];
            if (two_slot[j]) taken |= placed_onehot[j] << 1;
          end
        end
        above = 1'b0;
        for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
          above |= taken[s];
          if (above) cand[s] = 1'b0;
        end
        for (int unsigned j = 0; j < TE_REQ_MAINT; j++) begin
          qs_te_mask_t bound;
          bound = '0;
          for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
            if (placed_onehot[j][s]) bound |= maint_bound_mask[j][s];
          end
          if (placed[j] && maint_bound[j]) cand &= bound;
          ok &= !(placed[j] && maint_veto[j]);
        end
      end

      if (ok && cand != '0) begin
        placed[k] = 1'b1;
        placed_onehot[k] = te_first(cand);
        busy[NUM_SLOTS-1:0] |= placed_onehot[k];
        if (two_slot[k]) busy[NUM_SLOTS:1] |= placed_onehot[k];
      end
    end

    spill_d = busy[NUM_SLOTS];
  end

endmodule
