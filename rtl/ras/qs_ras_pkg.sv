package qs_ras_pkg;
  import qs_pkg::*;

  // automatic marking records, per subchannel, rank and device
  localparam int unsigned LINE_SLOTS = 4;
  localparam int unsigned LINE_PTR_W = 2;
  localparam int unsigned ROW_SLOTS = 7;
  localparam int unsigned ROW_SLOT_W = 3;
  localparam int unsigned ROW_CNT_W = 4;
  localparam int unsigned MARK_CNT_W = 16;
  localparam int unsigned MARK_ROWS_MIN = 2;
  localparam int unsigned MARK_ROWS_MAX = ROW_SLOTS + 1;
  localparam int unsigned DECAY_W = 24;

  // write-back buffer, per subchannel
  localparam int unsigned WB_DEPTH = 4;

  // patrol scrub
  localparam int unsigned SCRUB_TIMER_W = 24;
  localparam int unsigned SWEEP_W = 16;

  // a line within its rank
  typedef struct packed {
    logic [BG_W-1:0]  bg;
    logic [BA_W-1:0]  ba;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } ras_line_t;

  typedef struct packed {
    logic [BG_W-1:0]  bg;
    logic [BA_W-1:0]  ba;
    logic [ROW_W-1:0] row;
  } ras_row_t;

  // corrected error, registered from an ecc event
  typedef struct packed {
    logic               corrected;
    logic               writeback;
    logic               beyond_mark;
    logic [RANK_W-1:0]  rank;
    ras_line_t          line;
    logic [NUM_DEV-1:0] devs;
  } ras_err_t;

endpackage
