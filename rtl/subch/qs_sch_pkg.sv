package qs_sch_pkg;
  import qs_pkg::*;

  // picks handed to the timing engine each cycle, in placement order
  localparam int unsigned TE_NUM_REQ = 4;
  localparam int unsigned TE_REQ_CAS = 0;
  localparam int unsigned TE_REQ_ACT = 1;
  localparam int unsigned TE_REQ_PRE = 2;
  localparam int unsigned TE_REQ_MAINT = 3;

  // constraint counters in ck slots, wide enough for tRFC plus a cycle
  localparam int unsigned TE_T_W = 13;

endpackage
