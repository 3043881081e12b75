module tb_host_port;
  import qs_pkg::*;

  localparam int unsigned ID_W = 4;
  localparam int unsigned PORT_ID = 2;
  localparam int unsigned NUM_EPOCHS = 64;
  localparam int unsigned STREAM_EVERY = 4;
  localparam int unsigned STREAM_READS = 40;
  localparam int unsigned STREAM_WRITES = 30;
  localparam int unsigned STREAM_LONG_LEN = 31;
  localparam int unsigned EPOCH_CYCLES_MAX = 40000;
  localparam int unsigned PROBE_LINES = 4096;
  localparam int unsigned PROBE_BITS = 12;
  localparam int unsigned ALLOC_LATENCY_MAX = 4;

  typedef struct {
    longint unsigned addr;
    int              len;
    int              size;
    int              burst;
    int              id;
    int              strb_mode;
    int              index;
  } burst_t;

  typedef struct {
    longint unsigned        line;
    int                     beats;
    bit                     last;
    bit                     decerr;
    bit                     sc;
    qs_dram_addr_t          addr;
    int                     id;
    int                     slot;
    int                     burst_index;
    logic [LINE_W-1:0]      data;
    logic [LINE_STRB_W-1:0] strb;
  } line_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit                    last;
  } wbeat_t;

  typedef struct {
    int id;
    int resp;
    int burst_index;
  } bresp_t;

  typedef struct {
    int                     cycle;
    int                     slot;
    logic [LINE_W-1:0]      data;
    logic [LINE_STRB_W-1:0] strb;
  } wbuf_check_t;

  logic clk;
  logic rst_n;
  qs_cfg_t cfg;

  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [ID_W-1:0] s_axi_awid;
  logic [AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [AXI_LEN_W-1:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [AXI_DATA_W-1:0] s_axi_wdata;
  logic [AXI_STRB_W-1:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [ID_W-1:0] s_axi_arid;
  logic [AXI_ADDR_W-1:0] s_axi_araddr;
  logic [AXI_LEN_W-1:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;

  logic [NUM_SC-1:0] hp_qa_rd_valid;
  logic [NUM_SC-1:0] hp_qa_rd_ready;
  qs_line_req_t [NUM_SC-1:0] hp_qa_rd_req;
  logic [NUM_SC-1:0] hp_qa_wr_valid;
  logic [NUM_SC-1:0] hp_qa_wr_ready;
  qs_line_req_t [NUM_SC-1:0] hp_qa_wr_req;
  logic hp_rr_alloc_valid;
  logic rr_hp_alloc_ready;
  qs_rd_alloc_t hp_rr_alloc;
  logic [ID_W-1:0] hp_rr_alloc_id;
  logic [ROB_SLOT_W-1:0] rr_hp_alloc_slot;
  qs_wbuf_ref_t [NUM_SC-1:0] sc_hp_wbuf_rd;
  qs_wbuf_ref_t [NUM_SC-1:0] sc_hp_wbuf_rel;
  qs_wbuf_data_t [NUM_SC-1:0] hp_sc_wbuf_data;
  logic hp_reg_idle;

  logic [LINE_ADDR_W-1:0] probe_line;
  qs_host_pkg::qs_host_map_t probe_map;

  qs_host_port #(
      .ID_W   (ID_W),
      .PORT_ID(PORT_ID)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_awlock     (1'b0),
      .s_axi_awcache    (4'h0),
      .s_axi_awprot     (3'h0),
      .s_axi_awqos      (4'h0),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arlock     (1'b1),
      .s_axi_arcache    (4'hf),
      .s_axi_arprot     (3'h7),
      .s_axi_arqos      (4'hf),
      .hp_qa_rd_valid   (hp_qa_rd_valid),
      .hp_qa_rd_ready   (hp_qa_rd_ready),
      .hp_qa_rd_req     (hp_qa_rd_req),
      .hp_qa_wr_valid   (hp_qa_wr_valid),
      .hp_qa_wr_ready   (hp_qa_wr_ready),
      .hp_qa_wr_req     (hp_qa_wr_req),
      .hp_rr_alloc_valid(hp_rr_alloc_valid),
      .rr_hp_alloc_ready(rr_hp_alloc_ready),
      .hp_rr_alloc      (hp_rr_alloc),
      .hp_rr_alloc_id   (hp_rr_alloc_id),
      .rr_hp_alloc_slot (rr_hp_alloc_slot),
      .sc_hp_wbuf_rd    (sc_hp_wbuf_rd),
      .sc_hp_wbuf_rel   (sc_hp_wbuf_rel),
      .hp_sc_wbuf_data  (hp_sc_wbuf_data),
      .hp_reg_idle      (hp_reg_idle)
  );

  // second decoder instance for the bijection sweep
  qs_host_amap u_probe_amap (
      .amap   (cfg.amap),
      .rank2  (cfg.rank2),
      .density(cfg.density),
      .line   (probe_line),
      .map    (probe_map)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // test state
  int seed;
  int idle_w_seed;
  int stat_idle_w_cycles;
  int cycle;
  int epoch_cycle;
  int burst_count;
  int capacity_bits;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  line_t alloc_expect[$];
  line_t rd_expect[NUM_SC][$];
  line_t wr_expect[NUM_SC][$];
  bresp_t b_expect[$];
  int burst_lines_left[int];
  longint unsigned seen_map[longint unsigned];

  bit rob_busy[ROB_DEPTH];
  bit wbuf_held[NUM_SC][WBUF_DEPTH];
  int wbuf_reads[NUM_SC][WBUF_DEPTH];
  int wbuf_last_read[NUM_SC][WBUF_DEPTH];
  logic [LINE_W-1:0] wbuf_data[NUM_SC][WBUF_DEPTH];
  logic [LINE_STRB_W-1:0] wbuf_strb[NUM_SC][WBUF_DEPTH];
  wbuf_check_t wbuf_checks[NUM_SC][$];
  int held_total;

  int aw_accepted;
  int b_received;
  int ar_lines_accepted;
  int allocs_seen;

  int p_ar;
  int p_aw;
  int p_w;
  int p_alloc;
  int p_rd_ready;
  int p_wr_ready;
  int p_b_ready;
  int p_wbuf;

  bit ar_fired;
  bit aw_fired;
  bit w_fired;
  bit probe_pending;
  bit probe_armed;
  int probe_cycle;
  bit probe_sc;

  int stat_lines_rd;
  int stat_lines_wr;
  int stat_decerr_rd;
  int stat_decerr_wr;
  int stat_bursts[4];
  int stat_b;
  int stat_wbuf_reads;
  int stat_resets;
  int stat_probe_latency;
  int stat_tags_full;
  int stat_slots_out;
  int stat_rd_fifo_full;
  int stat_wr_fifo_full;
  int stat_alloc_stall;

  // handshake runs of a streaming epoch: ar, aw, w, alloc
  bit stream;
  int run_first[4];
  int run_last[4];
  int run_count[4];

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [LINE_W-1:0] rand_line();
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  // address map model

  function automatic int row_width(qs_density_e density);
    case (density)
      DENS_8GB:  return 16;
      DENS_16GB: return 16;
      DENS_32GB: return 17;
      default:   return 18;
    endcase
  endfunction

  function automatic int bank_width(qs_density_e density);
    return (density == DENS_8GB) ? 1 : 2;
  endfunction

  function automatic int total_bits(qs_cfg_t c);
    return 1 + int'(c.rank2) + BG_W + bank_width(c.density) + row_width(c.density) + COL_W;
  endfunction

  function automatic longint unsigned take_bits(longint unsigned line, int offset, int width);
    longint unsigned value = 0;
    for (int i = 0; i < width; i++) begin
      if (offset + i < LINE_ADDR_W && line[offset+i]) value |= (64'd1 << i);
    end
    return value;
  endfunction

  function automatic bit row_parity(longint unsigned row, logic [ROW_W-1:0] mask, int width);
    bit parity = 0;
    for (int i = 0; i < width; i++) parity ^= row[i] & mask[i];
    return parity;
  endfunction

  function automatic void model_decode(input qs_cfg_t c, input longint unsigned line,
                                       output bit decerr, output bit sc,
                                       output qs_dram_addr_t addr);
    int w_row = row_width(c.density);
    int w_ba = bank_width(c.density);
    int w_lo = int'(c.amap.col_lo_w);
    longint unsigned row;
    longint unsigned bg;
    longint unsigned ba;
    decerr = 0;
    for (int i = total_bits(c); i < LINE_ADDR_W; i++) if (line[i]) decerr = 1;
    row  = take_bits(line, int'(c.amap.row_off), w_row);
    sc   = take_bits(line, int'(c.amap.sc_off), 1) ^ row_parity(row, c.amap.xor_sc, w_row);
    addr = '0;
    if (c.rank2)
      addr.rank = take_bits(
          line, int'(c.amap.rank_off), 1
      ) ^ row_parity(
          row, c.amap.xor_rank, w_row
      );
    bg = take_bits(line, int'(c.amap.bg_off), BG_W);
    for (int i = 0; i < BG_W; i++) addr.bg[i] = bg[i] ^ row_parity(row, c.amap.xor_bg[i], w_row);
    ba = take_bits(line, int'(c.amap.ba_off), w_ba);
    for (int i = 0; i < w_ba; i++) addr.ba[i] = ba[i] ^ row_parity(row, c.amap.xor_ba[i], w_row);
    addr.row = ROW_W'(row);
    addr.col = COL_W'(take_bits(line, int'(c.amap.col_lo_off), w_lo) |
                      (take_bits(line, int'(c.amap.col_hi_off), COL_W - w_lo) << w_lo));
  endfunction

  // legal random map: every field run placed back to back in a shuffled order
  function automatic qs_cfg_t random_cfg();
    qs_cfg_t c;
    int widths[7];
    int order[7];
    int offset;
    int pick;
    int swap;
    c = '0;
    c.density = qs_density_e'($urandom % 4);
    c.rank2 = $urandom % 2;
    c.amap.col_lo_w = 3'($urandom % 8);
    widths[0] = 1;
    widths[1] = int'(c.rank2);
    widths[2] = BG_W;
    widths[3] = bank_width(c.density);
    widths[4] = row_width(c.density);
    widths[5] = int'(c.amap.col_lo_w);
    widths[6] = COL_W - int'(c.amap.col_lo_w);
    for (int i = 0; i < 7; i++) order[i] = i;
    for (int i = 6; i > 0; i--) begin
      pick = $urandom % (i + 1);
      swap = order[i];
      order[i] = order[pick];
      order[pick] = swap;
    end
    offset = 0;
    for (int i = 0; i < 7; i++) begin
      // an empty run may sit anywhere
      pick = (widths[order[i]] == 0) ? ($urandom % 64) : offset;
      case (order[i])
        0: c.amap.sc_off = 6'(pick);
        1: c.amap.rank_off = 6'(pick);
        2: c.amap.bg_off = 6'(pick);
        3: c.amap.ba_off = 6'(pick);
        4: c.amap.row_off = 6'(pick);
        5: c.amap.col_lo_off = 6'(pick);
        default: c.amap.col_hi_off = 6'(pick);
      endcase
      offset += widths[order[i]];
    end
    if (chance(80)) begin
      c.amap.xor_sc   = ROW_W'($urandom);
      c.amap.xor_rank = ROW_W'($urandom);
      for (int i = 0; i < BG_W; i++) c.amap.xor_bg[i] = ROW_W'($urandom);
      for (int i = 0; i < BA_W; i++) c.amap.xor_ba[i] = ROW_W'($urandom);
    end
    c.start = 1'b1;
    return c;
  endfunction

  // axi burst model

  function automatic longint unsigned beat_address(burst_t b, int n);
    longint unsigned bytes = 64'd1 << b.size;
    longint unsigned aligned = (b.addr / bytes) * bytes;
    longint unsigned total;
    longint unsigned boundary;
    longint unsigned addr;
    if (b.burst == 0) return b.addr;
    if (n == 0) return b.addr;
    addr = aligned + longint'(n) * bytes;
    if (b.burst == 2) begin
      total = bytes * longint'(b.len + 1);
      boundary = (b.addr / total) * total;
      if (addr >= boundary + total) addr -= total;
    end
    return addr;
  endfunction

  function automatic void beat_lanes(burst_t b, int n, output int low, output int high);
    longint unsigned addr = beat_address(b, n);
    longint unsigned bytes = 64'd1 << b.size;
    low  = int'(addr % 64);
    high = int'(((addr / bytes) * bytes) % 64) + int'(bytes) - 1;
  endfunction

  // split a burst into line requests, filling write data beats along the way
  task automatic model_burst(input burst_t b, input bit is_write);
    line_t lines[$];
    line_t current;
    longint unsigned line;
    int low;
    int high;
    wbeat_t beat;
    for (int n = 0; n <= b.len; n++) begin
      line = beat_address(b, n) >> LINE_OFFSET_W;
      if (n == 0 || line != current.line) begin
        if (n != 0) lines.push_back(current);
        current = '{default: 0};
        current.line = line;
        current.id = b.id;
        current.burst_index = b.index;
        current.data = rand_line();
        current.strb = '0;
        model_decode(cfg, line, current.decerr, current.sc, current.addr);
      end
      current.beats++;
      if (is_write) begin
        beat_lanes(b, n, low, high);
        beat.data = rand_line();
        beat.strb = '0;
        for (int lane = low; lane <= high; lane++) begin
          case (b.strb_mode)
            0: beat.strb[lane] = 1'b1;
            1: beat.strb[lane] = chance(60);
            default: beat.strb[lane] = chance(8);
          endcase
        end
        beat.last = (n == b.len);
        w_queue.push_back(beat);
        for (int lane = 0; lane < LINE_STRB_W; lane++) begin
          if (beat.strb[lane]) current.data[8*lane+:8] = beat.data[8*lane+:8];
        end
        current.strb |= beat.strb;
      end
    end
    current.last = 1;
    lines.push_back(current);

    if (is_write) begin
      burst_lines_left[b.index] = 0;
      b_expect.push_back('{id: b.id, resp: 0, burst_index: b.index});
      foreach (lines[i]) begin
        stat_lines_wr++;
        if (lines[i].decerr) begin
          b_expect[$].resp = 3;
          stat_decerr_wr++;
        end else begin
          wr_expect[lines[i].sc].push_back(lines[i]);
          burst_lines_left[b.index]++;
        end
      end
    end else begin
      foreach (lines[i]) begin
        stat_lines_rd++;
        if (lines[i].decerr) stat_decerr_rd++;
        alloc_expect.push_back(lines[i]);
      end
    end
  endtask

  function automatic burst_t random_burst(bit probe);
    burst_t b;
    int kind = $urandom % 16;
    longint unsigned line;
    longint unsigned offset;
    longint unsigned bytes;
    b.burst = (kind < 2) ? 0 : (kind < 11) ? 1 : (kind < 15) ? 2 : 3;
    b.size  = chance(40) ? 6 : ($urandom % 7);
    case (b.burst)
      0: b.len = $urandom % 16;
      2: b.len = (2 << ($urandom % 4)) - 1;
      default: b.len = chance(3) ? ($urandom % 256) : chance(50) ? ($urandom % 4) : ($urandom % 24);
    endcase
    if (chance(85)) begin
      line = rand64() % (64'd1 << capacity_bits);
      // now and then run into the top of the capacity
      if (chance(10)) line = (64'd1 << capacity_bits) - 1 - ($urandom % 8);
    end else begin
      line = rand64() % (64'd1 << LINE_ADDR_W);
    end
    if (line > (64'd1 << LINE_ADDR_W) - 600) line -= 600;
    offset = $urandom % 64;
    bytes  = 64'd1 << b.size;
    if (b.burst == 2) offset = (offset / bytes) * bytes;
    b.addr = (line << LINE_OFFSET_W) | offset;
    b.id = $urandom % (1 << ID_W);
    b.strb_mode = chance(40) ? 0 : chance(80) ? 1 : 2;
    if (probe) begin
      b.burst = 1;
      b.len   = 0;
      b.addr  = (rand64() % (64'd1 << capacity_bits)) << LINE_OFFSET_W;
    end
    b.index = burst_count++;
    stat_bursts[b.burst]++;
    return b;
  endfunction

  // checks

  function automatic void fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_map(longint unsigned line, bit sc, qs_dram_addr_t addr);
    longint unsigned key = {addr, sc};
    if (seen_map.exists(key) && seen_map[key] != line)
      fail($sformatf("lines %0h and %0h both map to %0h", seen_map[key], line, key));
    seen_map[key] = line;
  endfunction

  task automatic check_bijection();
    longint unsigned base;
    int positions[PROBE_BITS];
    int total = total_bits(cfg);
    longint unsigned line;
    bit decerr;
    bit sc;
    qs_dram_addr_t addr;
    longint unsigned key;
    longint unsigned seen[longint unsigned];
    base = rand64() % (64'd1 << total);
    for (int i = 0; i < PROBE_BITS; i++) positions[i] = $urandom % total;
    for (int n = 0; n < PROBE_LINES; n++) begin
      line = base;
      for (int i = 0; i < PROBE_BITS; i++) line[positions[i]] = n[i];
      probe_line = LINE_ADDR_W'(line);
      #1;
      model_decode(cfg, line, decerr, sc, addr);
      if (decerr || probe_map.decerr) fail("bijection sweep left the capacity");
      if (probe_map.sc !== sc || probe_map.addr !== addr)
        fail($sformatf(
             "decode of %0h: %0h/%0h expected %0h/%0h", line, probe_map.sc, probe_map.addr, sc, addr
             ));
      key = {addr, sc};
      if (seen.exists(key) && seen[key] != line)
        fail($sformatf("decode is not one to one: %0h and %0h", seen[key], line));
      seen[key] = line;
    end
    // just beyond the top of the capacity
    line = (64'd1 << total) + (rand64() % 1024);
    probe_line = LINE_ADDR_W'(line);
    #1;
    if (!probe_map.decerr) fail("line beyond capacity decoded as valid");
  endtask

  // per-cycle drive

  task automatic drive();
    int slot;
    int pick;
    if (ar_fired) s_axi_arvalid = 1'b0;
    if (aw_fired) s_axi_awvalid = 1'b0;
    if (w_fired) s_axi_wvalid = 1'b0;
    ar_fired = 0;
    aw_fired = 0;
    w_fired  = 0;

    if (!s_axi_arvalid && ar_queue.size() != 0 && (chance(p_ar) || probe_pending)) begin
      s_axi_arvalid = 1'b1;
      s_axi_araddr = ar_queue[0].addr[AXI_ADDR_W-1:0];
      s_axi_arlen = AXI_LEN_W'(ar_queue[0].len);
      s_axi_arsize = 3'(ar_queue[0].size);
      s_axi_arburst = 2'(ar_queue[0].burst);
      s_axi_arid = ID_W'(ar_queue[0].id);
    end
    if (!s_axi_awvalid && aw_queue.size() != 0 && chance(p_aw)) begin
      s_axi_awvalid = 1'b1;
      s_axi_awaddr = aw_queue[0].addr[AXI_ADDR_W-1:0];
      s_axi_awlen = AXI_LEN_W'(aw_queue[0].len);
      s_axi_awsize = 3'(aw_queue[0].size);
      s_axi_awburst = 2'(aw_queue[0].burst);
      s_axi_awid = ID_W'(aw_queue[0].id);
    end
    if (!s_axi_wvalid && w_queue.size() != 0 && chance(p_w)) begin
      s_axi_wvalid = 1'b1;
      s_axi_wdata  = w_queue[0].data;
      s_axi_wstrb  = w_queue[0].strb;
      s_axi_wlast  = w_queue[0].last;
    end

    // payload while WVALID is low
    // a separate random stream keeps the rest of the stimulus of a seed as it was
    if (!s_axi_wvalid) begin
      for (int w = 0; w < AXI_DATA_W / 32; w++) s_axi_wdata[w*32+:32] = $random(idle_w_seed);
      for (int w = 0; w < AXI_STRB_W / 32; w++) s_axi_wstrb[w*32+:32] = $random(idle_w_seed);
      s_axi_wlast = 1'($random(idle_w_seed));
      stat_idle_w_cycles++;
    end

    // reorder-buffer slots
    rr_hp_alloc_ready = 1'b0;
    rr_hp_alloc_slot = ROB_SLOT_W'($urandom);
    pick = $urandom % ROB_DEPTH;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      slot = (pick + i) % ROB_DEPTH;
      if (!rob_busy[slot]) begin
        rr_hp_alloc_ready = chance(p_alloc) || probe_pending || probe_armed;
        rr_hp_alloc_slot  = ROB_SLOT_W'(slot);
        break;
      end
    end
    if (chance(20)) rob_busy[$urandom%ROB_DEPTH] = 0;

    s_axi_bready = chance(p_b_ready);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      hp_qa_rd_ready[sc] = chance(p_rd_ready);
      hp_qa_wr_ready[sc] = chance(p_wr_ready);
      drive_wbuf(sc);
    end
  endtask

  task automatic drive_wbuf(int sc);
    int slot;
    int pick;
    sc_hp_wbuf_rd[sc]  = '0;
    sc_hp_wbuf_rel[sc] = '0;
    if (chance(10)) begin
      sc_hp_wbuf_rd[sc] = '{
          valid: 1'b1,
          port: PORT_W'(PORT_ID + 1 + $urandom % 3),
          slot: WBUF_SLOT_W'($urandom)
      };
    end
    if (chance(10)) begin
      sc_hp_wbuf_rel[sc] = '{
          valid: 1'b1,
          port: PORT_W'(PORT_ID + 1 + $urandom % 3),
          slot: WBUF_SLOT_W'($urandom)
      };
    end
    if (held_total == 0 || !chance(p_wbuf)) return;
    pick = $urandom % WBUF_DEPTH;
    for (int i = 0; i < WBUF_DEPTH; i++) begin
      slot = (pick + i) % WBUF_DEPTH;
      if (wbuf_held[sc][slot]) begin
        if (wbuf_reads[sc][slot] == 0 || chance(30)) begin
          sc_hp_wbuf_rd[sc] = '{valid: 1'b1, port: PORT_W'(PORT_ID), slot: WBUF_SLOT_W'(slot)};
          wbuf_checks[sc].push_back('{cycle: cycle, slot: slot, data: wbuf_data[sc][slot],
                                    strb: wbuf_strb[sc][slot]});
          wbuf_reads[sc][slot]++;
          wbuf_last_read[sc][slot] = cycle;
          stat_wbuf_reads++;
        end
        if (wbuf_reads[sc][slot] != 0 && wbuf_last_read[sc][slot] < cycle && chance(60)) begin
          sc_hp_wbuf_rel[sc]  = '{valid: 1'b1, port: PORT_W'(PORT_ID), slot: WBUF_SLOT_W'(slot)};
          wbuf_held[sc][slot] = 0;
          held_total--;
        end
        break;
      end
    end
  endtask

  // per-cycle observe, after the inputs have settled

  task automatic observe();
    line_t expect_line;
    bresp_t expect_b;
    wbuf_check_t read_check;
    bit busy;

    if (!rst_n && (s_axi_awready || s_axi_wready || s_axi_arready)) fail("ready high in reset");

    // idle must be low while anything accepted is unfinished
    busy = (aw_accepted != b_received) || (held_total != 0) || (ar_lines_accepted != allocs_seen) ||
        (rd_expect[0].size() != 0) || (rd_expect[1].size() != 0);
    if (busy && hp_reg_idle) fail("idle while work is outstanding");

    if (probe_armed && hp_qa_rd_valid[probe_sc]) begin
      if (cycle - probe_cycle > ALLOC_LATENCY_MAX)
        fail($sformatf("first line request after %0d cycles", cycle - probe_cycle));
      if (cycle - probe_cycle > stat_probe_latency) stat_probe_latency = cycle - probe_cycle;
      probe_armed = 0;
    end

    if (!u_dut.aw_tag_ready) stat_tags_full++;
    if (!(&u_dut.u_wbuf.slot_avail)) stat_slots_out++;
    if (!(&u_dut.rd_push_ready)) stat_rd_fifo_full++;
    if (!(&u_dut.u_wbuf.fifo_push_ready)) stat_wr_fifo_full++;
    if (hp_rr_alloc_valid && !rr_hp_alloc_ready) stat_alloc_stall++;
    count_run(0, s_axi_arvalid && s_axi_arready);
    count_run(1, s_axi_awvalid && s_axi_awready);
    count_run(2, s_axi_wvalid && s_axi_wready);
    count_run(3, hp_rr_alloc_valid && rr_hp_alloc_ready);

    if (s_axi_arvalid && s_axi_arready) begin
      ar_fired = 1;
      if (probe_pending) begin
        probe_pending = 0;
        probe_armed = 1;
        probe_cycle = cycle;
        probe_sc = alloc_expect[0].sc;
      end
      for (int i = 0; i < alloc_expect.size(); i++) begin
        if (alloc_expect[i].burst_index == ar_queue[0].index) ar_lines_accepted++;
      end
      void'(ar_queue.pop_front());
    end
    if (s_axi_awvalid && s_axi_awready) begin
      aw_fired = 1;
      void'(aw_queue.pop_front());
      aw_accepted++;
    end
    if (s_axi_wvalid && s_axi_wready) begin
      w_fired = 1;
      void'(w_queue.pop_front());
    end

    if (hp_rr_alloc_valid && rr_hp_alloc_ready) begin
      if (alloc_expect.size() == 0) fail("unexpected reorder-buffer allocation");
      expect_line = alloc_expect.pop_front();
      allocs_seen++;
      if (hp_rr_alloc.sc !== expect_line.sc ||
          hp_rr_alloc.beats !== BEAT_CNT_W'(expect_line.beats) ||
          hp_rr_alloc.last !== expect_line.last || hp_rr_alloc.decerr !== expect_line.decerr ||
          hp_rr_alloc_id !== ID_W'(expect_line.id))
        fail($sformatf(
             "alloc %p expected sc %0d beats %0d last %0d decerr %0d id %0d line %0h",
             hp_rr_alloc,
             expect_line.sc,
             expect_line.beats,
             expect_line.last,
             expect_line.decerr,
             expect_line.id,
             expect_line.line
             ));
      rob_busy[rr_hp_alloc_slot] = 1;
      expect_line.slot = int'(rr_hp_alloc_slot);
      if (!expect_line.decerr) rd_expect[expect_line.sc].push_back(expect_line);
    end

    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (hp_qa_rd_valid[sc] && hp_qa_rd_ready[sc]) begin
        if (rd_expect[sc].size() == 0) fail("unexpected read line request");
        expect_line = rd_expect[sc].pop_front();
        if (hp_qa_rd_req[sc].is_write !== 1'b0 || hp_qa_rd_req[sc].full !== 1'b0 ||
            hp_qa_rd_req[sc].urgent !== 1'b0 || hp_qa_rd_req[sc].cls !== CLS_NORMAL ||
            hp_qa_rd_req[sc].src !== SRC_W'(PORT_ID) ||
            hp_qa_rd_req[sc].slot !== BUF_SLOT_W'(expect_line.slot) ||
            hp_qa_rd_req[sc].addr !== expect_line.addr)
          fail($sformatf(
               "read request %p on sc %0d, expected slot %0d addr %p line %0h",
               hp_qa_rd_req[sc],
               sc,
               expect_line.slot,
               expect_line.addr,
               expect_line.line
               ));
        check_map(expect_line.line, 1'(sc), hp_qa_rd_req[sc].addr);
      end

      if (hp_qa_wr_valid[sc] && hp_qa_wr_ready[sc]) begin
        if (wr_expect[sc].size() == 0) fail("unexpected write line request");
        expect_line = wr_expect[sc].pop_front();
        if (hp_qa_wr_req[sc].is_write !== 1'b1 || hp_qa_wr_req[sc].full !== (&expect_line.strb) ||
            hp_qa_wr_req[sc].urgent !== 1'b0 || hp_qa_wr_req[sc].cls !== CLS_NORMAL ||
            hp_qa_wr_req[sc].src !== SRC_W'(PORT_ID) || hp_qa_wr_req[sc].addr !== expect_line.addr)
          fail($sformatf(
               "write request %p on sc %0d, expected addr %p line %0h",
               hp_qa_wr_req[sc],
               sc,
               expect_line.addr,
               expect_line.line
               ));
        if (wbuf_held[sc][hp_qa_wr_req[sc].slot]) fail("write-buffer slot handed out twice");
        check_map(expect_line.line, 1'(sc), hp_qa_wr_req[sc].addr);
        wbuf_held[sc][hp_qa_wr_req[sc].slot]  = 1;
        wbuf_reads[sc][hp_qa_wr_req[sc].slot] = 0;
        wbuf_data[sc][hp_qa_wr_req[sc].slot]  = expect_line.data;
        wbuf_strb[sc][hp_qa_wr_req[sc].slot]  = expect_line.strb;
        held_total++;
        burst_lines_left[expect_line.burst_index]--;
      end

      // buffer read data, two cycles after the request
      while (wbuf_checks[sc].size() != 0 && wbuf_checks[sc][0].cycle <= cycle - WBUF_RD_LAT) begin
        read_check = wbuf_checks[sc].pop_front();
        if (read_check.cycle != cycle - WBUF_RD_LAT) fail("write-buffer read check missed");
        if (hp_sc_wbuf_data[sc].strb !== read_check.strb)
          fail($sformatf(
               "slot %0d strobes %0h expected %0h",
               read_check.slot,
               hp_sc_wbuf_data[sc].strb,
               read_check.strb
               ));
        for (int lane = 0; lane < LINE_STRB_W; lane++) begin
          if (read_check.strb[lane] &&
              hp_sc_wbuf_data[sc].data[8*lane+:8] !== read_check.data[8*lane+:8])
            fail($sformatf("slot %0d byte %0d data mismatch", read_check.slot, lane));
        end
      end
    end

    if (s_axi_bvalid && s_axi_bready) begin
      if (b_expect.size() == 0) fail("unexpected B response");
      expect_b = b_expect.pop_front();
      if (s_axi_bid !== ID_W'(expect_b.id) || s_axi_bresp !== 2'(expect_b.resp))
        fail($sformatf(
             "B id %0d resp %0d, expected id %0d resp %0d",
             s_axi_bid,
             s_axi_bresp,
             expect_b.id,
             expect_b.resp
             ));
      if (burst_lines_left[expect_b.burst_index] != 0) fail("B before every line was admitted");
      burst_lines_left.delete(expect_b.burst_index);
      b_received++;
      stat_b++;
    end
  endtask

  function automatic void count_run(int channel, bit fire);
    if (!fire) return;
    if (run_count[channel] == 0) run_first[channel] = cycle;
    run_last[channel] = cycle;
    run_count[channel]++;
  endfunction

  // a stream of back-to-back transfers must move one per cycle
  function automatic void check_runs();
    string names[4] = '{"AR", "AW", "W", "alloc"};
    for (int i = 0; i < 4; i++) begin
      if (run_last[i] - run_first[i] + 1 != run_count[i])
        fail($sformatf(
             "%s: %0d handshakes over %0d cycles",
             names[i],
             run_count[i],
             run_last[i] - run_first[i] + 1
             ));
    end
  endfunction

  task automatic step();
    @(negedge clk);
    cycle++;
    epoch_cycle++;
    drive();
    #1;
    observe();
  endtask

  function automatic void clear_state();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    alloc_expect.delete();
    b_expect.delete();
    burst_lines_left.delete();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      rd_expect[sc].delete();
      wr_expect[sc].delete();
      wbuf_checks[sc].delete();
      for (int s = 0; s < WBUF_DEPTH; s++) begin
        wbuf_held[sc][s]  = 0;
        wbuf_reads[sc][s] = 0;
      end
    end
    for (int s = 0; s < ROB_DEPTH; s++) rob_busy[s] = 0;
    held_total = 0;
    aw_accepted = 0;
    b_received = 0;
    ar_lines_accepted = 0;
    allocs_seen = 0;
    probe_pending = 0;
    probe_armed = 0;
    ar_fired = 0;
    aw_fired = 0;
    w_fired = 0;
  endfunction

  function automatic void idle_inputs();
    s_axi_arvalid = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b0;
    rr_hp_alloc_ready = 1'b0;
    hp_qa_rd_ready = '0;
    hp_qa_wr_ready = '0;
    sc_hp_wbuf_rd = '0;
    sc_hp_wbuf_rel = '0;
  endfunction

  function automatic bit drained();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        alloc_expect.size() == 0 && b_expect.size() == 0 && held_total == 0 &&
        rd_expect[0].size() == 0 && rd_expect[1].size() == 0 &&
        wr_expect[0].size() == 0 && wr_expect[1].size() == 0;
  endfunction

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    clear_state();
    repeat (cycles) begin
      @(negedge clk);
      #1;
      if (s_axi_awready || s_axi_wready || s_axi_arready) fail("ready high in reset");
    end
  endtask

  function automatic void pick_pressure();
    int levels[5] = '{100, 90, 60, 30, 10};
    p_ar = levels[$urandom%4];
    p_aw = levels[$urandom%4];
    p_w = levels[$urandom%4];
    p_alloc = levels[$urandom%5];
    p_rd_ready = levels[$urandom%5];
    p_wr_ready = levels[$urandom%5];
    p_b_ready = levels[$urandom%5];
    p_wbuf = levels[$urandom%4];
  endfunction

  initial begin
    int reset_at;
    int bursts;
    int spin;
    bit short_writes;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_w_seed = seed;
    stat_idle_w_cycles = 0;
    $display("tb_host_port: seed %0d", seed);
    cycle = 0;
    burst_count = 0;
    // a falling edge on rst_n clears the flops before the first clock edge
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    cfg = '0;
    probe_line = '0;
    s_axi_awid = '0;
    s_axi_awaddr = '0;
    s_axi_awlen = '0;
    s_axi_awsize = '0;
    s_axi_awburst = '0;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_wlast = 1'b0;
    s_axi_arid = '0;
    s_axi_araddr = '0;
    s_axi_arlen = '0;
    s_axi_arsize = '0;
    s_axi_arburst = '0;
    rr_hp_alloc_slot = '0;
    idle_inputs();
    clear_state();
    apply_reset(3);

    for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
      // configuration is only changed while the port is idle or in reset
      cfg = random_cfg();
      capacity_bits = total_bits(cfg);
      seen_map.delete();
      check_bijection();
      pick_pressure();
      stream = (epoch % STREAM_EVERY) == STREAM_EVERY - 1;
      for (int i = 0; i < 4; i++) run_count[i] = 0;

      ar_queue.push_back(random_burst(1));
      model_burst(ar_queue[0], 0);
      probe_pending = 1;
      for (int s = 0; s < ROB_DEPTH; s++) rob_busy[s] = 0;
      if (stream) begin
        p_ar = 100;
        p_aw = 100;
        p_w = 100;
        p_alloc = 100;
        p_rd_ready = 100;
        p_wr_ready = 100;
        p_b_ready = 100;
        p_wbuf = 100;
        for (int i = 1; i < STREAM_READS; i++) begin
          ar_queue.push_back(random_burst(1));
          model_burst(ar_queue[$], 0);
        end
        for (int i = 0; i <= STREAM_WRITES; i++) begin
          aw_queue.push_back(random_burst(1));
          aw_queue[$].size = 6;
          if (i == STREAM_WRITES) aw_queue[$].len = STREAM_LONG_LEN;
          model_burst(aw_queue[$], 1);
        end
        reset_at = -1;
      end else begin
        // every few epochs, a crowd of short writes against a slow B channel fills the burst tags
        short_writes = (epoch % STREAM_EVERY) == 1;
        if (short_writes) p_b_ready = 5;
        bursts = short_writes ? 100 : 20 + $urandom % 60;
        for (int i = 0; i < bursts; i++) begin
          ar_queue.push_back(random_burst(0));
          model_burst(ar_queue[$], 0);
          aw_queue.push_back(random_burst(0));
          if (short_writes) begin
            aw_queue[$].burst = 1;
            aw_queue[$].len   = 0;
          end
          model_burst(aw_queue[$], 1);
        end
        reset_at = chance(35) ? 20 + $urandom % 800 : -1;
      end

      // the first burst is offered in the first cycle after reset
      epoch_cycle = 0;
      if (!rst_n) begin
        @(negedge clk);
        rst_n = 1'b1;
        cycle++;
        drive();
        #1;
        observe();
      end

      while (!drained()) begin
        step();
        if (epoch_cycle == reset_at) begin
          stat_resets++;
          apply_reset(1 + $urandom % 4);
          break;
        end
        if (epoch_cycle > EPOCH_CYCLES_MAX) fail("watchdog: epoch did not drain");
      end

      if (rst_n) begin
        if (stream) check_runs();
        p_b_ready = 100;
        spin = 0;
        while (!hp_reg_idle) begin
          step();
          if (++spin > 64) fail("port not idle after the traffic drained");
        end
        for (int i = 0; i < 8; i++) begin
          step();
          if (!hp_reg_idle) fail("idle dropped without traffic");
        end
        if (chance(50)) apply_reset(1 + $urandom % 3);
      end
      $display("epoch %0d: density %0d rank2 %0d col_lo_w %0d cycles %0d", epoch, cfg.density,
               cfg.rank2, cfg.amap.col_lo_w, epoch_cycle);
    end

    $display("read lines %0d (decerr %0d), write lines %0d (decerr %0d), B %0d, buffer reads %0d",
             stat_lines_rd, stat_decerr_rd, stat_lines_wr, stat_decerr_wr, stat_b, stat_wbuf_reads);
    $display("bursts fixed %0d incr %0d wrap %0d reserved %0d, resets in traffic %0d",
             stat_bursts[0], stat_bursts[1], stat_bursts[2], stat_bursts[3], stat_resets);
    $display("longest AR handshake to line request at the fifo head: %0d cycles",
             stat_probe_latency);
    $display({"cycles with burst tags full %0d, a buffer out of slots %0d, a read fifo full %0d, ",
              "a write fifo full %0d, alloc stalled %0d"}, stat_tags_full, stat_slots_out,
               stat_rd_fifo_full, stat_wr_fifo_full, stat_alloc_stall);
    $display("cycles with a random W payload while WVALID is low %0d", stat_idle_w_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
