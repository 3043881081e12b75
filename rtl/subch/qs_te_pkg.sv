package qs_te_pkg;
  import qs_pkg::*;
  import qs_sch_pkg::*;

  localparam int unsigned NUM_GROUPS = NUM_RANKS * NUM_BG;
  localparam int unsigned GROUP_W = RANK_W + BG_W;
  localparam int unsigned BANKS_PER_RANK = NUM_BG * NUM_BA;
  localparam int unsigned FAW_DEPTH = 4;

  // a register written from a slot plus one 8-bit setting, or plus CWL + 8 and one setting
  localparam int unsigned TE_SHORT_W = 9;
  localparam int unsigned TE_MID_W = 10;

  localparam logic [TE_T_W-SLOT_W-1:0] TE_CYCLE_ONE = 1;

  typedef logic [NUM_SLOTS-1:0] qs_te_mask_t;

  typedef struct packed {
    logic                  open;
    logic [ROW_W-1:0]      row;
    logic [TE_T_W-1:0]     act;
    logic [TE_SHORT_W-1:0] cas;
    logic [TE_MID_W-1:0]   pre;
  } qs_te_bank_t;

  typedef struct packed {
    logic [TE_SHORT_W-1:0] act;
    logic [TE_MID_W-1:0]   rd;
    logic [TE_SHORT_W-1:0] wr;
  } qs_te_group_t;

  typedef struct packed {
    logic                                 power_down;
    logic                                 self_refresh;
    logic [TE_SHORT_W-1:0]                act;
    logic [TE_MID_W-1:0]                  rd;
    logic [TE_MID_W-1:0]                  wr;
    logic [TE_T_W-1:0]                    any;
    logic [TE_SHORT_W-1:0]                sb;
    logic [TE_SHORT_W-1:0]                exit;
    logic [TE_MID_W-1:0]                  pde;
    logic [FAW_DEPTH-1:0][TE_SHORT_W-1:0] faw;
  } qs_te_rank_t;

  // bank values of the next cycle that the placed commands can write
  typedef struct packed {
    logic [ROW_W-1:0]      act_row;
    logic [TE_SHORT_W-1:0] act_cas;
    logic [TE_MID_W-1:0]   act_pre;
    logic [TE_T_W-1:0]     act_act;
    logic [TE_T_W-1:0]     act_closed;
    logic [TE_MID_W-1:0]   cas_pre;
    logic [TE_T_W-1:0]     cas_act;
    logic [TE_T_W-1:0]     pre_act;
    logic [TE_T_W-1:0]     maint_act;
  } qs_te_bank_upd_t;

  // group values of the next cycle, taken when a placed pick is in the group
  typedef struct packed {
    logic [TE_T_W-1:0] act;
    logic [TE_T_W-1:0] rd;
    logic [TE_T_W-1:0] wr;
  } qs_te_group_upd_t;

  typedef struct packed {
    logic act;
    logic cas;
    logic cas_wr;
  } qs_te_group_hit_t;

  // commands of one bank in one cycle, decoded from the placed picks
  typedef struct packed {
    logic act;
    logic cas;
    logic cas_ap;
    logic pre;
    logic preab;
    logic refsb;
  } qs_te_bank_hit_t;

  function automatic logic [TE_T_W-1:0] te_max(logic [TE_T_W-1:0] a, logic [TE_T_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // the counters split into whole cycles (high part) and a slot (low part)
  function automatic logic [TE_T_W-1:0] te_next_cycle(logic [TE_T_W-1:0] value);
    logic [TE_T_W-SLOT_W-1:0] cycles;
    cycles = value[TE_T_W-1:SLOT_W];
    if (cycles == '0 || (cycles == TE_CYCLE_ONE && value[SLOT_W-1:0] == '0)) return '0;
    return {cycles - TE_CYCLE_ONE, value[SLOT_W-1:0]};
  endfunction

  // slot plus gap moved to the next cycle. The carry out of the slot part only picks between
  // cycle counts of the gap, so the slot reaches the result through a 3-bit add and a mux.
  function automatic logic [TE_T_W-1:0] te_after(logic [SLOT_W-1:0] slot, logic [TE_T_W-1:0] gap);
    logic [SLOT_W:0] low;
    logic [TE_T_W-SLOT_W-1:0] cycles;
    low = {1'b0, slot} + {1'b0, gap[SLOT_W-1:0]};
    cycles = gap[TE_T_W-1:SLOT_W];
    if (low[SLOT_W]) begin
      if (cycles == '0 && low[SLOT_W-1:0] == '0) return '0;
      return {cycles, low[SLOT_W-1:0]};
    end
    if (cycles == '0 || (cycles == TE_CYCLE_ONE && low[SLOT_W-1:0] == '0)) return '0;
    return {cycles - TE_CYCLE_ONE, low[SLOT_W-1:0]};
  endfunction

  // slots of this cycle at or after the value
  function automatic qs_te_mask_t te_slot_mask(logic [TE_T_W-1:0] value);
    qs_te_mask_t mask;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      mask[s] = (value[TE_T_W-1:SLOT_W] == '0) && (value[SLOT_W-1:0] <= SLOT_W'(s));
    end
    return mask;
  endfunction

  function automatic logic te_hint(logic [TE_T_W-1:0] value);
    return (value >> (SLOT_W + 1)) == '0;
  endfunction

  // slots of this cycle at least gap after slot first
  function automatic qs_te_mask_t te_gap_mask(logic [TE_T_W-1:0] gap, int unsigned first);
    qs_te_mask_t mask;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      mask[s] = (s >= first) && (gap[TE_T_W-1:SLOT_W] == '0) && (gap[SLOT_W-1:0] <= SLOT_W'(s - first));
    end
    return mask;
  endfunction

  function automatic logic te_two_slot(qs_cmd_e cmd);
    return (cmd == CMD_ACT) || (cmd == CMD_RD) || (cmd == CMD_WR) ||
           (cmd == CMD_MRW) || (cmd == CMD_MRR);
  endfunction

  // lowest set bit
  function automatic qs_te_mask_t te_first(qs_te_mask_t mask);
    qs_te_mask_t first;
    logic seen;
    first = '0;
    seen  = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      first[s] = mask[s] && !seen;
      seen |= mask[s];
    end
    return first;
  endfunction

  function automatic logic [SLOT_W-1:0] te_encode(qs_te_mask_t onehot);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (onehot[s]) slot |= SLOT_W'(s);
    end
    return slot;
  endfunction

endpackage
