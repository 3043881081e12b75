package qs_sch_pkg;
  import qs_pkg::*;

  // fixed ca slot of each command kind; a two-slot command also takes the next slot
  localparam logic [SLOT_W-1:0] SLOT_CAS = 3'd0;
  localparam logic [SLOT_W-1:0] SLOT_MAINT = 3'd2;
  localparam logic [SLOT_W-1:0] SLOT_PRE = 3'd5;
  localparam logic [SLOT_W-1:0] SLOT_ACT = 3'd6;

  // rule lengths and counters in whole controller cycles, enough for 4095 nCK plus a slot
  localparam int unsigned TE_CYC_W = 10;

  // both queues seen as one, reads first
  localparam int unsigned NUM_ENT = RQ_DEPTH + WQ_DEPTH;
  localparam int unsigned ENT_W = $clog2(NUM_ENT);
  localparam int unsigned NUM_BANK_GROUPS = NUM_RANKS * NUM_BG;
  localparam int unsigned BANK_GROUP_W = RANK_W + BG_W;
  localparam int unsigned HIT_W = 6;

  // entry priority: escalated, then high class, and a logarithmic age tier
  localparam int unsigned PRIO_W = 2;
  localparam int unsigned TIER_W = 3;

  // stage one winners, one of each kind per bank group, registered
  typedef struct packed {
    logic              valid;
    logic [PRIO_W-1:0] prio;
    logic [TIER_W-1:0] tier;
    logic [ENT_W-1:0]  entry;
    logic [BA_W-1:0]   ba;
    logic              is_rd;
    logic              any_batch;
    logic              ap;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [SRC_W-1:0]  src;
  } qs_sch_cas_win_t;

  typedef struct packed {
    logic              valid;
    logic [PRIO_W-1:0] prio;
    logic [TIER_W-1:0] tier;
    logic [ENT_W-1:0]  entry;
    logic [BA_W-1:0]   ba;
    logic [ROW_W-1:0]  row;
    logic [SRC_W-1:0]  src;
  } qs_sch_act_win_t;

  typedef struct packed {
    logic            valid;
    logic            forced;
    logic            urgent;
    logic [BA_W-1:0] ba;
  } qs_sch_pre_win_t;

  // what the issue loop issued in the previous cycle
  typedef struct packed {
    logic                 cas_valid;
    logic [ENT_W-1:0]     cas_entry;
    logic                 cas_rd;
    logic [BANK_W-1:0]    cas_bank;
    logic                 act_valid;
    logic [ENT_W-1:0]     act_entry;
    logic [BANK_W-1:0]    act_bank;
    logic [NUM_BANKS-1:0] changed;
    logic [NUM_BANKS-1:0] close;
  } qs_sch_issue_t;

endpackage
