package qs_te_pkg;
  import qs_pkg::*;
  import qs_sch_pkg::*;

  localparam int unsigned NUM_GROUPS = NUM_RANKS * NUM_BG;
  localparam int unsigned GROUP_W = RANK_W + BG_W;
  localparam int unsigned BANKS_PER_RANK = NUM_BG * NUM_BA;

  // picks of one cycle from stage two, the combinational half of the issue loop
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic              is_wr;
    logic              ap;
  } qs_te_cas_pick_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } qs_te_act_pick_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
  } qs_te_pre_pick_t;

  // per-rank legal bits of the maintenance kinds for the coming cycle
  typedef struct packed {
    logic              refab;
    logic              rfmab;
    logic [NUM_BA-1:0] refsb;
    logic [NUM_BA-1:0] rfmsb;
    logic              preab;
    logic              mrw;
    logic              mrr;
    logic              mpc;
    logic              pde;
    logic              pdx;
    logic              sre;
    logic              srx;
  } qs_te_maint_legal_t;

  // timer widths in cycles
  localparam int unsigned TE_SUM_W = 13;
  localparam int unsigned TE_EARLY_W = 3;
  localparam int unsigned TE_BANK_W = 7;
  localparam int unsigned TE_MID_W = 6;
  localparam int unsigned TE_SHORT_W = 5;

  // target classes of the any-command timer, first the strictest (the cas slot)
  localparam int unsigned TE_AT_CAS = 0;
  localparam int unsigned TE_AT_MAINT = 1;
  localparam int unsigned TE_AT_PRE = 2;
  localparam int unsigned TE_AT_ACT = 3;

  // A rule as loaded into a timer: the cycles it still runs after the issuing cycle for the
  // timer's strictest target slot, per later target slot a bit set when that slot is already
  // legal one cycle earlier, and the legal and soon flags of that value.
  typedef struct packed {
    logic [TE_CYC_W-1:0]   cycles;
    logic [TE_EARLY_W-1:0] early;
    logic [TE_EARLY_W:0]   legal;
    logic [TE_EARLY_W:0]   soon;
  } qs_te_load_t;

  // every rule in cycles, from the configuration stage
  typedef struct packed {
    // bank
    qs_te_load_t act_to_cas;
    qs_te_load_t act_to_act;
    qs_te_load_t act_to_pre;
    qs_te_load_t rd_to_pre;
    qs_te_load_t wr_to_pre;
    qs_te_load_t act_via_ap;
    qs_te_load_t rd_via_ap;
    qs_te_load_t wr_via_ap;
    qs_te_load_t pre_to_act;
    qs_te_load_t preab_to_act;
    // bank group
    qs_te_load_t act_to_act_l;
    qs_te_load_t rd_to_rd_l;
    qs_te_load_t wr_to_rd_l;
    qs_te_load_t wr_to_wr_l;
    // rank and data bus
    qs_te_load_t act_to_act_s;
    qs_te_load_t act_faw;
    qs_te_load_t rd_to_rd_s;
    qs_te_load_t wr_to_rd_s;
    qs_te_load_t rd_to_rd_o;
    qs_te_load_t wr_to_rd_o;
    qs_te_load_t rd_to_wr;
    qs_te_load_t wr_to_wr_s;
    qs_te_load_t wr_to_wr_o;
    // refresh and maintenance
    qs_te_load_t refsb_to_act;
    qs_te_load_t refsb_busy;
    qs_te_load_t rfmsb_busy;
    qs_te_load_t rfmsb_to_rank;
    qs_te_load_t refab_to_any;
    qs_te_load_t rfmab_to_any;
    qs_te_load_t mrw_to_any;
    qs_te_load_t mrr_to_any;
    qs_te_load_t zqlat_to_any;
    qs_te_load_t pdx_to_any;
    qs_te_load_t srx_to_any;
    qs_te_load_t enter_to_exit;
    qs_te_load_t rd_to_pde;
    qs_te_load_t wr_to_pde;
  } qs_te_rules_t;

  // next-cycle conditions of one rank, shared by its banks
  typedef struct packed {
    logic              act;
    logic [NUM_BA-1:0] index_act;
    logic              rd;
    logic              wr;
    logic              pre;
  } qs_te_rank_ok_t;

  // next-cycle conditions of one bank that the whole-rank maintenance kinds need
  typedef struct packed {
    logic closed_ready;
    logic pre_ready;
  } qs_te_bank_maint_t;

  // decoded commands of the cycle that reach one rank
  typedef struct packed {
    logic              act;
    logic              pre;
    logic              rd_same;
    logic              wr_same;
    logic              rd_other;
    logic              wr_other;
    logic              refab;
    logic              rfmab;
    logic [NUM_BA-1:0] refsb;
    logic [NUM_BA-1:0] rfmsb;
    logic              preab;
    logic              mrw;
    logic              mrr;
    logic              zqlat;
    logic              pde;
    logic              pdx;
    logic              sre;
    logic              srx;
  } qs_te_rank_cmd_t;

  // A rule of length nck from slot from_slot needs n >= ceil((nck + from_slot - to_slot) / 8)
  // cycles before a command in slot to_slot, and the timer holds that count less one in the next
  // cycle. A later target slot needs one cycle less exactly when the low three bits of the sum
  // fall below the slot distance.
  function automatic qs_te_load_t te_load(logic [TE_SUM_W-1:0] nck, int unsigned from_slot,
                                          int unsigned strict_slot, int unsigned early_slot0,
                                          int unsigned early_slot1, int unsigned early_slot2);
    qs_te_load_t load;
    logic [TE_SUM_W:0] sum;
    logic [TE_SUM_W-3:0] whole;
    logic [2:0][SLOT_W-1:0] distance;
    sum = {1'b0, nck} + (TE_SUM_W + 1)'(7 + from_slot - strict_slot);
    whole = sum[TE_SUM_W:3];
    distance[0] = SLOT_W'(early_slot0 - strict_slot);
    distance[1] = SLOT_W'(early_slot1 - strict_slot);
    distance[2] = SLOT_W'(early_slot2 - strict_slot);
    load.cycles = (whole == '0) ? '0 : TE_CYC_W'(whole - 1'b1);
    for (int unsigned k = 0; k < TE_EARLY_W; k++) begin
      load.early[k] = (whole > (TE_SUM_W - 2)'(1'b1)) && (sum[2:0] < distance[k]);
    end
    load.legal[0] = load.cycles == '0;
    load.soon[0] = load.cycles <= TE_CYC_W'(1'b1);
    for (int unsigned k = 0; k < TE_EARLY_W; k++) begin
      load.legal[k+1] = load.legal[0] || (load.cycles == TE_CYC_W'(1'b1) && load.early[k]);
      load.soon[k+1] = load.soon[0] || (load.cycles == TE_CYC_W'(2'd2) && load.early[k]);
    end
    return load;
  endfunction

endpackage
