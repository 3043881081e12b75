package qs_qos_pkg;
  import qs_pkg::*;

  // admission tiers, higher wins
  localparam int unsigned NUM_TIERS = 10;
  localparam int unsigned TIER_W = 4;
  localparam logic [TIER_W-1:0] TIER_ESCALATED = 4'd9;
  localparam logic [TIER_W-1:0] TIER_IN_HIGH = 4'd8;
  localparam logic [TIER_W-1:0] TIER_IN_NORMAL = 4'd7;
  localparam logic [TIER_W-1:0] TIER_IN_LOW = 4'd6;
  localparam logic [TIER_W-1:0] TIER_IN_SCRUB = 4'd5;
  localparam logic [TIER_W-1:0] TIER_OUT_TOP = 4'd4;

  // share buckets, in units of 1/W data-bus cycles
  localparam int unsigned LEVEL_W = 16;
  localparam int unsigned LEVEL_SUM_W = 20;
  localparam int unsigned LEVEL_CEIL = 1024;
  localparam int unsigned LEVEL_SATISFIED = 512;
  localparam int signed LEVEL_MIN = -32768;

  // billing widths: two subchannels of one burst, one ACT, one turnaround and
  // one RFM each
  localparam int unsigned COST_W = 11;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned WEIGHT_SUM_W = 7;
  localparam int unsigned EARN_W = WEIGHT_W + COST_W;
  localparam int unsigned CHARGE_W = COST_W + WEIGHT_SUM_W;
  localparam int unsigned RANK_CNT_W = 3;
  localparam int unsigned RANK_STEP_W = 8;

  // hammer buckets
  localparam int unsigned HAMMER_W = 16;
  localparam int unsigned HAMMER_LEVEL_W = HAMMER_W + 1;
  localparam int unsigned HAMMER_SUM_W = HAMMER_W + 3;
  localparam int unsigned REFILL_PERIOD_W = 6;

  // refusal count that marks a source as backlogged, saturating at twice that
  localparam int unsigned BACKLOG_W = 4;

  // short cycles of a port raise its want count by 8 and other cycles lower it by 1. A port short
  // in more than one cycle in nine reaches 16 and is never satisfied, while the single short cycle
  // of an axi handshake stays below 16
  localparam int unsigned WANT_W = 6;
  localparam int unsigned WANT_STEP = 8;
  localparam int unsigned WANT_MAX = 63;
  localparam int unsigned WANT_LEVEL = 16;

  // inactive cycles after which a returning source drops its credit
  localparam int unsigned IDLE_W = 10;

  // shared entries that only escalated requests may take
  localparam int unsigned ESC_HEADROOM = 4;

  // read turnover window of 256 cycles. A source holds at most TURNOVER_FLOOR shared read entries
  // beyond the reads it retired in the current or the last window
  localparam int unsigned TURNOVER_W = 8;
  localparam int unsigned TURNOVER_FLOOR = 8;

  // admission wait and throttle gap, as wide as their settings
  localparam int unsigned WAIT_W = 16;
  localparam int unsigned GAP_W = 16;

endpackage
