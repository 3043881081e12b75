package qs_pkg;

  // channel geometry
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned NUM_SC = 2;
  localparam int unsigned NUM_RANKS = 2;
  localparam int unsigned RANK_W = 1;
  localparam int unsigned NUM_BG = 8;
  localparam int unsigned BG_W = 3;
  localparam int unsigned NUM_BA = 4;
  localparam int unsigned BA_W = 2;
  localparam int unsigned NUM_BANKS = NUM_RANKS * NUM_BG * NUM_BA;
  localparam int unsigned BANK_W = RANK_W + BG_W + BA_W;
  localparam int unsigned ROW_W = 18;
  localparam int unsigned COL_W = 7;

  // host side
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned LINE_POS_W = 6;
  localparam int unsigned BEAT_CNT_W = 9;

  // line and code
  localparam int unsigned LINE_W = 512;
  localparam int unsigned LINE_STRB_W = LINE_W / 8;
  localparam int unsigned CHECK_W = 128;
  localparam int unsigned CW_W = LINE_W + CHECK_W;
  localparam int unsigned SYM_W = 8;
  localparam int unsigned NUM_DEV = 10;
  localparam int unsigned DEV_W = 4;
  localparam int unsigned SYMS_PER_DEV = 8;
  localparam int unsigned DEV_SYM_CNT_W = 4;

  // dfi phase-slot interface
  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned BEAT_W = 40;
  localparam int unsigned BEATS_PER_PHASE = 2;
  localparam int unsigned PHASE_DATA_W = BEAT_W * BEATS_PER_PHASE;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned MR_ADDR_W = 8;
  localparam int unsigned MR_DATA_W = 8;

  // buffers and queues
  localparam int unsigned WBUF_DEPTH = 64;
  localparam int unsigned WBUF_SLOT_W = 6;
  localparam int unsigned WBUF_RD_LAT = 2;
  localparam int unsigned ROB_DEPTH = 64;
  localparam int unsigned ROB_SLOT_W = 6;
  localparam int unsigned BUF_SLOT_W = 6;
  localparam int unsigned RQ_DEPTH = 96;
  localparam int unsigned RQ_IDX_W = 7;
  localparam int unsigned WQ_DEPTH = 64;
  localparam int unsigned WQ_IDX_W = 6;
  localparam int unsigned Q_CNT_W = 7;
  localparam int unsigned MERGE_DEPTH = 16;
  localparam int unsigned MERGE_IDX_W = 4;
  localparam int unsigned CBUF_DEPTH = 32;
  localparam int unsigned CBUF_IDX_W = 5;
  localparam int unsigned AGE_W = 10;

  // requesters: four host ports plus the RAS manager
  localparam int unsigned NUM_SRC = NUM_PORTS + 1;
  localparam int unsigned SRC_W = 3;
  localparam logic [SRC_W-1:0] SRC_RAS = 3'd4;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // counters
  localparam int unsigned NCK_W = 8;
  localparam int unsigned NCK_LONG_W = 12;
  localparam int unsigned REFI_W = 16;
  localparam int unsigned RFM_COST_W = 8;
  localparam int unsigned RFM_BILL_LAG = 10;
  localparam int unsigned TURN_COST_W = 4;

  typedef enum logic [1:0] {
    CLS_SCRUB  = 2'd0,
    CLS_LOW    = 2'd1,
    CLS_NORMAL = 2'd2,
    CLS_HIGH   = 2'd3
  } qs_class_e;

  typedef enum logic [1:0] {
    DENS_8GB  = 2'd0,
    DENS_16GB = 2'd1,
    DENS_32GB = 2'd2,
    DENS_64GB = 2'd3
  } qs_density_e;

  typedef enum logic [1:0] {
    ECC_OFF     = 2'd0,
    ECC_DETECT  = 2'd1,
    ECC_CORRECT = 2'd2
  } qs_ecc_mode_e;

  typedef enum logic [1:0] {
    REF_1X_AB = 2'd0,
    REF_2X_AB = 2'd1,
    REF_2X_SB = 2'd2
  } qs_ref_mode_e;

  typedef enum logic [1:0] {
    PAGE_OPEN     = 2'd0,
    PAGE_CLOSED   = 2'd1,
    PAGE_ADAPTIVE = 2'd2
  } qs_page_policy_e;

  typedef enum logic [4:0] {
    CMD_NOP   = 5'd0,
    CMD_ACT   = 5'd1,
    CMD_RD    = 5'd2,
    CMD_WR    = 5'd3,
    CMD_PRE   = 5'd4,
    CMD_PREAB = 5'd5,
    CMD_REFAB = 5'd6,
    CMD_REFSB = 5'd7,
    CMD_RFMAB = 5'd8,
    CMD_RFMSB = 5'd9,
    CMD_MRW   = 5'd10,
    CMD_MRR   = 5'd11,
    CMD_MPC   = 5'd12,
    CMD_PDE   = 5'd13,
    CMD_PDX   = 5'd14,
    CMD_SRE   = 5'd15,
    CMD_SRX   = 5'd16,
    CMD_PRESB = 5'd17
  } qs_cmd_e;

  // power state of a rank
  typedef enum logic [1:0] {
    PWR_ACTIVE       = 2'd0,
    PWR_DOWN         = 2'd1,
    PWR_SELF_REFRESH = 2'd2
  } qs_pwr_state_e;

  // mpc opcodes used by the controller
  localparam logic [7:0] MPC_ZQCAL_START = 8'h05;
  localparam logic [7:0] MPC_ZQCAL_LATCH = 8'h04;

  // line status seen by the read return
  typedef enum logic [1:0] {
    LST_OK     = 2'd0,
    LST_ERR    = 2'd1,
    LST_POISON = 2'd2,
    LST_DECERR = 2'd3
  } qs_line_status_e;

  // ecc event kinds
  typedef enum logic [1:0] {
    EV_CORRECTED = 2'd0,
    EV_UNCORR    = 2'd1,
    EV_POISON    = 2'd2,
    EV_DETECTED  = 2'd3
  } qs_ecc_event_e;

  // read destinations
  typedef enum logic [1:0] {
    DST_ROB   = 2'd0,
    DST_MERGE = 2'd1,
    DST_SCRUB = 2'd2,
    DST_MRR   = 2'd3
  } qs_rd_dst_e;

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } qs_dram_addr_t;

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
  } qs_bank_addr_t;

  // line request from a host port or the ras manager, as inserted into a queue
  typedef struct packed {
    logic                  is_write;
    logic                  full;
    logic                  urgent;
    qs_class_e             cls;
    logic [SRC_W-1:0]      src;
    logic [BUF_SLOT_W-1:0] slot;
    qs_dram_addr_t         addr;
  } qs_line_req_t;

  // reorder-buffer allocation for one read line, host port to read return
  typedef struct packed {
    logic                    sc;
    logic [BEAT_CNT_W-1:0]   beats;
    logic                    last;
    logic                    decerr;
  } qs_rd_alloc_t;

  // write-buffer access from a subchannel
  typedef struct packed {
    logic                   valid;
    logic [PORT_W-1:0]      port;
    logic [WBUF_SLOT_W-1:0] slot;
  } qs_wbuf_ref_t;

  typedef struct packed {
    logic [LINE_STRB_W-1:0] strb;
    logic [LINE_W-1:0]      data;
  } qs_wbuf_data_t;

  // read return stream, one per subchannel
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [ROB_SLOT_W-1:0] slot;
    logic                  done;
    qs_line_status_e       status;
    logic [LINE_W-1:0]     data;
  } qs_ret_data_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [ROB_SLOT_W-1:0] slot;
    qs_line_status_e       status;
  } qs_ret_status_t;

  // queue retirements for admission accounting
  typedef struct packed {
    logic [NUM_SRC-1:0][1:0] rd_count;
    logic [NUM_SRC-1:0][1:0] wr_count;
  } qs_retire_t;

  // service delivered in one cycle, for billing
  typedef struct packed {
    logic                  cas_valid;
    logic [SRC_W-1:0]      cas_src;
    logic                  act_valid;
    logic [SRC_W-1:0]      act_src;
    logic                  new_row_valid;
    logic [SRC_W-1:0]      new_row_src;
    logic                  turn_valid;
    logic [NUM_SRC-1:0]    turn_srcs;
    logic [TURN_COST_W-1:0] turn_cycles;
    logic                  rfm_valid;
    logic [NUM_SRC-1:0][RFM_COST_W-1:0] rfm_cycles;
  } qs_service_t;

  // dfi command record, one per slot
  typedef struct packed {
    logic                 valid;
    qs_cmd_e              cmd;
    logic [RANK_W-1:0]    rank;
    logic [BG_W-1:0]      bg;
    logic [BA_W-1:0]      ba;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic                 ap;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    logic [7:0]           mpc_op;
  } qs_dfi_cmd_t;

  // tag of a read in flight, carried from RD issue to the return
  typedef struct packed {
    qs_rd_dst_e            dst;
    logic [SRC_W-1:0]      src;
    logic [BUF_SLOT_W-1:0] slot;
    logic [WQ_IDX_W-1:0]   wq_idx;
    qs_dram_addr_t         addr;
  } qs_rd_tag_t;

  // write burst issued, carried from WR issue to the write datapath
  typedef struct packed {
    logic                   from_host;
    logic                   rmw;
    logic [PORT_W-1:0]      port;
    logic [WBUF_SLOT_W-1:0] wbuf_slot;
    logic                   full;
    logic [MERGE_IDX_W-1:0] merge_slot;
    logic [WQ_IDX_W-1:0]    wq_idx;
    qs_dram_addr_t          addr;
  } qs_wr_tag_t;

  // error event from a subchannel's ecc to the ras manager
  typedef struct packed {
    logic                                   valid;
    qs_ecc_event_e                          kind;
    qs_rd_dst_e                             dst;
    logic [SRC_W-1:0]                       src;
    qs_dram_addr_t                          addr;
    logic [NUM_DEV-1:0][DEV_SYM_CNT_W-1:0]  dev_syms;
    logic                                   beyond_mark;
  } qs_ecc_event_t;

  // device mark, per subchannel and rank
  typedef struct packed {
    logic             valid;
    logic [DEV_W-1:0] dev;
  } qs_mark_t;

  // software mode-register mailbox
  typedef struct packed {
    logic                 valid;
    logic                 is_read;
    logic                 sc;
    logic [RANK_W-1:0]    rank;
    logic [MR_ADDR_W-1:0] addr;
    logic [MR_DATA_W-1:0] data;
  } qs_mr_req_t;

  typedef struct packed {
    logic                 done;
    logic [MR_DATA_W-1:0] data;
  } qs_mr_rsp_t;

  // per-subchannel status and event pulses for the register block
  typedef struct packed {
    logic init_done;
    logic quiescent;
    logic sr_active;
    qs_pwr_state_e [NUM_RANKS-1:0] rank_pwr;
    logic sr_entry_pulse;
    logic sr_exit_pulse;
    logic act_pulse;
    logic rd_pulse;
    logic wr_pulse;
    logic refab_pulse;
    logic refsb_pulse;
    logic rfm_pulse;
  } qs_sc_status_t;

  // address-map settings
  typedef struct packed {
    logic [LINE_POS_W-1:0]    sc_off;
    logic [LINE_POS_W-1:0]    rank_off;
    logic [LINE_POS_W-1:0]    bg_off;
    logic [LINE_POS_W-1:0]    ba_off;
    logic [LINE_POS_W-1:0]    row_off;
    logic [LINE_POS_W-1:0]    col_lo_off;
    logic [2:0]               col_lo_w;
    logic [LINE_POS_W-1:0]    col_hi_off;
    logic [ROW_W-1:0]         xor_sc;
    logic [ROW_W-1:0]         xor_rank;
    logic [BG_W-1:0][ROW_W-1:0] xor_bg;
    logic [BA_W-1:0][ROW_W-1:0] xor_ba;
  } qs_amap_cfg_t;

  // timing settings, every value in nCK
  typedef struct packed {
    logic [NCK_W-1:0]      cl;
    logic [NCK_W-1:0]      cwl;
    logic [NCK_W-1:0]      rcd;
    logic [NCK_W-1:0]      rp;
    logic [NCK_W-1:0]      ras;
    logic [NCK_W-1:0]      rtp;
    logic [NCK_W-1:0]      wr;
    logic [NCK_W-1:0]      faw;
    logic [NCK_W-1:0]      rc;
    logic [NCK_W-1:0]      rrd_s;
    logic [NCK_W-1:0]      rrd_l;
    logic [NCK_W-1:0]      ccd_s;
    logic [NCK_W-1:0]      ccd_l;
    logic [NCK_W-1:0]      ccd_l_wr;
    logic [NCK_W-1:0]      wtr_s;
    logic [NCK_W-1:0]      wtr_l;
    logic [NCK_W-1:0]      rtw;
    logic [NCK_W-1:0]      rtrs;
    logic [NCK_W-1:0]      mrd;
    logic [NCK_W-1:0]      mrr;
    logic [NCK_LONG_W-1:0] rfc1;
    logic [NCK_LONG_W-1:0] rfc2;
    logic [NCK_LONG_W-1:0] rfcsb;
    logic [NCK_W-1:0]      refsbrd;
    logic [REFI_W-1:0]     refi1;
    logic [REFI_W-1:0]     refi2;
    logic [NCK_LONG_W-1:0] rfmab;
    logic [NCK_LONG_W-1:0] rfmsb;
    logic [NCK_LONG_W-1:0] xs;
    logic [NCK_W-1:0]      xp;
    logic [NCK_W-1:0]      pd;
    logic [REFI_W-1:0]     zqcal;
    logic [NCK_W-1:0]      zqlat;
    logic [5:0]            phy_wrlat;
    logic [NCK_W-1:0]      phy_rdlat;
  } qs_timing_cfg_t;

  // scheduler settings
  typedef struct packed {
    qs_page_policy_e  page_policy;
    logic [Q_CNT_W-1:0] wq_high;
    logic [Q_CNT_W-1:0] wq_low;
    logic [5:0]       min_batch;
    logic [5:0]       hit_cap;
    logic [3:0]       rank_switch_limit;
    logic [15:0]      esc_age;
  } qs_sched_cfg_t;

  // refresh and row-hammer settings
  typedef struct packed {
    qs_ref_mode_e  ref_mode;
    logic [3:0]    postpone_max;
    logic [3:0]    pullin_max;
    logic [9:0]    raaimt;
    logic [9:0]    raammt;
    logic [9:0]    raa_ref_dec;
    logic [15:0]   row_req_level;
    logic [15:0]   row_threshold;
  } qs_rh_cfg_t;

  // per-port qos settings
  typedef struct packed {
    logic [3:0] weight;
    qs_class_e  cls;
    logic [4:0] rsv_rd;
    logic [4:0] rsv_wr;
  } qs_port_qos_t;

  typedef struct packed {
    qs_port_qos_t [NUM_PORTS-1:0] port;
    logic [4:0]   ras_rsv_rd;
    logic [4:0]   ras_rsv_wr;
    logic [3:0]   scrub_weight;
    logic [7:0]   act_cost;
    logic [15:0]  hammer_budget;
    logic [7:0]   hammer_refill;
    logic [15:0]  throttle_interval;
  } qs_qos_cfg_t;

  typedef struct packed {
    logic [15:0] mark_threshold;
    logic        auto_mark;
    logic        writeback_en;
    logic [3:0]  mark_rows;
    logic [23:0] decay_interval;
    logic        scrub_en;
    logic [23:0] scrub_interval;
  } qs_ras_cfg_t;

  typedef struct packed {
    logic [15:0] pd_idle;
    logic [23:0] sr_idle;
    logic        sr_req;
    logic [23:0] zq_interval;
  } qs_pwr_cfg_t;


  localparam int unsigned MR_TABLE_DEPTH = 16;
  localparam int unsigned MR_TABLE_IDX_W = 4;

  typedef struct packed {
    logic [MR_ADDR_W-1:0] addr;
    logic [MR_DATA_W-1:0] data;
  } qs_mr_entry_t;

  typedef struct packed {
    logic [15:0]                             reset_cycles;
    logic [15:0]                             cke_cycles;
    logic [MR_TABLE_IDX_W:0]                 mr_count;
    qs_mr_entry_t [MR_TABLE_DEPTH-1:0]       mr_table;
  } qs_init_cfg_t;

  // configuration bundle from the register block
  typedef struct packed {
    logic            start;
    logic            hold;
    logic            rank2;
    qs_density_e     density;
    qs_ecc_mode_e    ecc_mode;
    qs_amap_cfg_t    amap;
    qs_timing_cfg_t  timing;
    qs_sched_cfg_t   sched;
    qs_rh_cfg_t      rh;
    qs_qos_cfg_t     qos;
    qs_ras_cfg_t     ras;
    qs_pwr_cfg_t     pwr;
    qs_init_cfg_t    init;
  } qs_cfg_t;


  // subchannel internals

  // queue entry summary, command queue to scheduler, registered
  localparam int unsigned CQ_TIER_W = 2;

  typedef struct packed {
    logic                 valid;
    logic                 need_rd;
    logic                 cas_ok;
    logic                 row_hit;
    logic                 wr_dep;
    logic                 rd_dep;
    logic                 rd_blocked;
    logic                 urgent;
    logic                 high;
    logic [CQ_TIER_W-1:0] tier;
    logic [SRC_W-1:0]     src;
    logic [NUM_SRC-1:0]   dep_srcs;
    qs_dram_addr_t        addr;
  } qs_cq_entry_t;

  // cas issued in a cycle, scheduler to command queue
  typedef struct packed {
    logic                valid;
    logic                is_write_q;
    logic                is_rd;
    logic                ap;
    logic [RQ_IDX_W-1:0] idx;
  } qs_cas_issue_t;

  typedef enum logic [1:0] {
    BEV_ACT      = 2'd0,
    BEV_PRE      = 2'd1,
    BEV_PRE_RANK = 2'd2
  } qs_bank_evt_e;

  // bank open or close broadcast
  typedef struct packed {
    logic             valid;
    qs_bank_evt_e     kind;
    qs_bank_addr_t    bank;
    logic [ROW_W-1:0] row;
  } qs_bank_evt_t;

  localparam int unsigned NUM_BANK_EVT = 4;

  // maintenance request to the scheduler
  typedef struct packed {
    logic                 valid;
    logic                 urgent;
    qs_cmd_e              cmd;
    logic [RANK_W-1:0]    rank;
    logic [BG_W-1:0]      bg;
    logic [BA_W-1:0]      ba;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    logic [7:0]           mpc_op;
  } qs_maint_req_t;

  // activation seen by the refresh and row-hammer unit
  typedef struct packed {
    logic             valid;
    qs_bank_addr_t    bank;
    logic [ROW_W-1:0] row;
    logic [SRC_W-1:0] src;
  } qs_act_evt_t;

  // merge-buffer fill, read path to the command queue
  typedef struct packed {
    logic                valid;
    logic [WQ_IDX_W-1:0] wq_idx;
    logic                poison;
  } qs_merge_done_t;

  // forwarded line, command queue to the return stream
  typedef struct packed {
    logic                   valid;
    logic [PORT_W-1:0]      port;
    logic [ROB_SLOT_W-1:0]  rob_slot;
  } qs_fwd_t;

  // error log record
  typedef struct packed {
    logic             valid;
    qs_ecc_event_e    kind;
    logic             sc;
    logic [DEV_W-1:0] dev;
    logic [SRC_W-1:0] src;
    qs_dram_addr_t    addr;
  } qs_err_log_t;

  localparam int unsigned DEV_CNT_W = 16;

  // interrupt causes
  localparam int unsigned NUM_IRQ = 10;
  localparam int unsigned IRQ_CORR = 0;
  localparam int unsigned IRQ_UNCORR = 1;
  localparam int unsigned IRQ_MARK = 2;
  localparam int unsigned IRQ_MARK_LOG = 3;
  localparam int unsigned IRQ_WB_DROP = 4;
  localparam int unsigned IRQ_CFG_ERR = 5;
  localparam int unsigned IRQ_MR_DONE = 6;
  localparam int unsigned IRQ_POISON = 7;
  localparam int unsigned IRQ_SR_ENTRY = 8;
  localparam int unsigned IRQ_SR_EXIT = 9;

  // row width for a density
  function automatic logic [4:0] qs_row_bits(qs_density_e density);
    case (density)
      DENS_8GB:  return 5'd16;
      DENS_16GB: return 5'd16;
      DENS_32GB: return 5'd17;
      DENS_64GB: return 5'd18;
      default:   return 5'd18;
    endcase
  endfunction

  // bank-address width for a density
  function automatic logic [1:0] qs_ba_bits(qs_density_e density);
    return (density == DENS_8GB) ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [BANK_W-1:0] qs_bank_index(qs_bank_addr_t bank);
    return {bank.rank, bank.bg, bank.ba};
  endfunction

endpackage
