module qs_timing_engine_chk
  import qs_pkg::*;
  import qs_sch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input qs_dfi_cmd_t [TE_NUM_REQ-1:0] sch_te_req,
    input logic        [TE_NUM_REQ-1:0] te_sch_placed,
    input qs_dfi_cmd_t [ NUM_SLOTS-1:0] te_phy_slots
);

  // the properties sample rst_n on clk while the design uses it as an asynchronous reset
  // verilator lint_off SYNCASYNCNET

  logic [TE_NUM_REQ-1:0] req_valid;
  always_comb begin
    for (int k = 0; k < TE_NUM_REQ; k++) req_valid[k] = sch_te_req[k].valid;
  end

  function automatic logic two_slot(qs_cmd_e cmd);
    return (cmd == CMD_ACT) || (cmd == CMD_RD) || (cmd == CMD_WR) ||
           (cmd == CMD_MRW) || (cmd == CMD_MRR);
  endfunction

  function automatic int unsigned count_kind(qs_dfi_cmd_t [NUM_SLOTS-1:0] slots, int unsigned kind);
    int unsigned n;
    n = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slots[s].valid) begin
        case (slots[s].cmd)
          CMD_RD, CMD_WR: if (kind == TE_REQ_CAS) n++;
          CMD_ACT: if (kind == TE_REQ_ACT) n++;
          CMD_PRE: if (kind == TE_REQ_PRE) n++;
          default: if (kind == TE_REQ_MAINT) n++;
        endcase
      end
    end
    return n;
  endfunction

  function automatic logic slots_overlap(qs_dfi_cmd_t [NUM_SLOTS-1:0] slots);
    logic hit;
    hit = 1'b0;
    for (int s = 1; s < NUM_SLOTS; s++) begin
      if (slots[s].valid && slots[s-1].valid && two_slot(slots[s-1].cmd)) hit = 1'b1;
    end
    return hit;
  endfunction

  logic spilled;
  assign spilled = te_phy_slots[NUM_SLOTS-1].valid && two_slot(te_phy_slots[NUM_SLOTS-1].cmd);

  // placement
  a_placed_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) (te_sch_placed & ~req_valid) == '0);

  logic [3:0] placed_count;
  logic [3:0] slot_count;
  always_comb begin
    placed_count = '0;
    slot_count   = '0;
    for (int k = 0; k < TE_NUM_REQ; k++) placed_count += 4'(te_sch_placed[k]);
    for (int s = 0; s < NUM_SLOTS; s++) slot_count += 4'(te_phy_slots[s].valid);
  end

  logic running_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  a_placed_shows_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> slot_count == $past(
      placed_count
  ));

  // one command per kind and no overlap on the ca slots
  for (genvar k = 0; k < TE_NUM_REQ; k++) begin : g_kind
    a_one_per_kind :
    assert property (@(posedge clk) disable iff (!rst_n) count_kind(te_phy_slots, k) <= 1);
  end

  // each position carries its own kind, and the decoded bank update relies on one command per bank
  function automatic logic kind_fits(int unsigned k, qs_cmd_e cmd);
    case (k)
      TE_REQ_CAS: return cmd inside {CMD_RD, CMD_WR};
      TE_REQ_ACT: return cmd == CMD_ACT;
      TE_REQ_PRE: return cmd == CMD_PRE;
      default: return !(cmd inside {CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PRESB});
    endcase
  endfunction

  function automatic logic same_bank(qs_dfi_cmd_t a, qs_dfi_cmd_t b);
    return (a.rank == b.rank) && (a.bg == b.bg) && (a.ba == b.ba);
  endfunction

  for (genvar k = 0; k < TE_NUM_REQ; k++) begin : g_pick
    a_pick_kind :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[k] |-> kind_fits(
        k, sch_te_req[k].cmd
    ));
  end

  for (genvar k = 1; k < TE_REQ_MAINT; k++) begin : g_bank_once
    for (genvar j = 0; j < k; j++) begin : g_before
      a_one_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(te_sch_placed[j] && te_sch_placed[k] && same_bank(
          sch_te_req[j], sch_te_req[k]
      )));
    end
  end

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !slots_overlap(te_phy_slots));

  a_spill_reserves_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) spilled |=> !te_phy_slots[0].valid);

endmodule
