package qs_ip_pkg;

  // maintenance priority among the init and power requesters, highest wins
  typedef enum logic [2:0] {
    LVL_IP_NONE     = 3'd0,
    LVL_IP_SLEEP    = 3'd1,
    LVL_IP_MAILBOX  = 3'd2,
    LVL_IP_ENTRY    = 3'd3,
    LVL_IP_ZQ_LATCH = 3'd4,
    LVL_IP_WAKE     = 3'd5
  } qs_ip_level_e;

endpackage
