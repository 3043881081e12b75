package qs_host_pkg;
  import qs_pkg::*;

  // outstanding write bursts awaiting their B response
  localparam int unsigned HP_TAG_DEPTH = 32;
  localparam int unsigned HP_TAG_W = 5;
  localparam int unsigned HP_PEND_W = 8;

  localparam int unsigned HP_REQ_FIFO_DEPTH = 8;
  localparam int unsigned HP_MAP_FIFO_DEPTH = 2;
  localparam int unsigned HP_DESC_FIFO_DEPTH = 4;

  localparam logic [1:0] AXI_BURST_FIXED = 2'd0;
  localparam logic [1:0] AXI_BURST_WRAP = 2'd2;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // one line of a burst, as cut by the splitter
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [BEAT_CNT_W-1:0]  beats;
    logic                   last;
  } qs_host_line_t;

  // decoded line address
  typedef struct packed {
    logic          sc;
    logic          decerr;
    qs_dram_addr_t addr;
  } qs_host_map_t;

  // write line waiting for its data beats
  typedef struct packed {
    logic [HP_TAG_W-1:0]   tag;
    logic [BEAT_CNT_W-1:0] beats;
    logic                  last;
    qs_host_map_t          map;
  } qs_host_wdesc_t;

  // write line request with the burst it belongs to
  typedef struct packed {
    logic [HP_TAG_W-1:0] tag;
    qs_line_req_t        req;
  } qs_host_wreq_t;

endpackage
