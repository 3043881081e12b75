package tb_env_pkg;
  import qs_pkg::*;
  import qs_tb_pkg::*;

  localparam int unsigned CLK_PERIOD_PS = 2778;
  localparam longint TIME_INF = 64'sh3fff_ffff_ffff_ffff;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_INT_STATUS = 12'h00C;
  localparam logic [11:0] REG_INT_ENABLE = 12'h010;
  localparam logic [11:0] REG_DRAM_CFG = 12'h020;
  localparam logic [11:0] REG_PHY_LAT = 12'h024;
  localparam logic [11:0] REG_AMAP_OFF0 = 12'h030;
  localparam logic [11:0] REG_AMAP_OFF1 = 12'h034;
  localparam logic [11:0] REG_AMAP_XOR_SC = 12'h038;
  localparam logic [11:0] REG_AMAP_XOR_RANK = 12'h03C;
  localparam logic [11:0] REG_AMAP_XOR_BG0 = 12'h040;
  localparam logic [11:0] REG_AMAP_XOR_BA0 = 12'h04C;
  localparam logic [11:0] REG_TIMING0 = 12'h060;
  localparam logic [11:0] REG_REF_CFG = 12'h090;
  localparam logic [11:0] REG_RH_RAA = 12'h0A0;
  localparam logic [11:0] REG_RH_RAA_DEC = 12'h0A4;
  localparam logic [11:0] REG_RH_ROW = 12'h0A8;
  localparam logic [11:0] REG_SCHED0 = 12'h0B0;
  localparam logic [11:0] REG_SCHED1 = 12'h0B4;
  localparam logic [11:0] REG_QOS_PORT0 = 12'h0C0;
  localparam logic [11:0] REG_QOS_RAS = 12'h0D0;
  localparam logic [11:0] REG_QOS_COST = 12'h0D4;
  localparam logic [11:0] REG_HAMMER0 = 12'h0D8;
  localparam logic [11:0] REG_HAMMER1 = 12'h0DC;
  localparam logic [11:0] REG_PWR_PD = 12'h0E0;
  localparam logic [11:0] REG_PWR_SR = 12'h0E4;
  localparam logic [11:0] REG_PWR_ZQ = 12'h0E8;
  localparam logic [11:0] REG_PWR_STATUS = 12'h0EC;
  localparam logic [11:0] REG_INIT_CFG = 12'h0F0;
  localparam logic [11:0] REG_INIT_CKE = 12'h0F4;
  localparam logic [11:0] REG_MR_CMD = 12'h0F8;
  localparam logic [11:0] REG_MR_STATUS = 12'h0FC;
  localparam logic [11:0] REG_RAS_CFG = 12'h100;
  localparam logic [11:0] REG_SCRUB_CFG = 12'h104;
  localparam logic [11:0] REG_MARK0 = 12'h108;
  localparam logic [11:0] REG_ERR_FIRST_INFO = 12'h120;
  localparam logic [11:0] REG_ERR_FIRST_ADDR = 12'h124;
  localparam logic [11:0] REG_ERR_LAST_INFO = 12'h128;
  localparam logic [11:0] REG_ERR_LAST_ADDR = 12'h12C;
  localparam logic [11:0] REG_ERR_CLEAR = 12'h130;
  localparam logic [11:0] REG_WB_DROPPED = 12'h134;
  localparam logic [11:0] REG_RAS_MARK = 12'h138;
  localparam logic [11:0] REG_SCRUB_STATUS = 12'h13C;
  localparam logic [11:0] REG_RFM_BILL0 = 12'h140;
  localparam logic [11:0] REG_ACT_BILL0 = 12'h150;
  localparam logic [11:0] REG_QOS_STATUS = 12'h160;
  localparam logic [11:0] REG_DEV_CNT0 = 12'h200;
  localparam logic [11:0] REG_MR_TABLE0 = 12'h300;
  localparam logic [11:0] REG_CYCLES = 12'h400;
  localparam logic [11:0] REG_ACT_CNT0 = 12'h410;

  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_CFG_ERR = 1;
  localparam int unsigned STATUS_QUIESCENT = 2;
  localparam int unsigned STATUS_INIT_DONE = 3;

  string tb_test_name = "";
  int unsigned tb_seed = 0;

  function automatic longint tb_cycle();
    return longint'($time / CLK_PERIOD_PS);
  endfunction

  // a failing run still writes its coverage data, which $fatal would skip
  import "DPI-C" function void tb_coverage_flush();

  function automatic void tb_fail(string check, string expected, string seen);
    $display("FAIL seed=%0d test=%s cycle=%0d check=%s", tb_seed, tb_test_name, tb_cycle(), check);
    $display("  expected: %s", expected);
    $display("  seen:     %s", seen);
    tb_coverage_flush();
    $fatal(1, "%s", check);
  endfunction

  function automatic logic [63:0] lanes_mask(int lo, int hi);
    logic [63:0] m = '0;
    for (int i = lo; i <= hi; i++) m[i] = 1'b1;
    return m;
  endfunction

  // reed-solomon (80,64) over gf(2^8), x^8+x^4+x^3+x^2+1, roots alpha^1..alpha^16
  class tb_rs_code;
    static bit [7:0] exp_table[512];
    static bit [7:0] log_table[256];
    static bit [7:0] gen[17];
    static bit ready = 0;

    static function void build();
      bit [8:0] x = 1;
      bit [7:0] next_gen[17];
      if (ready) return;
      for (int i = 0; i < 255; i++) begin
        exp_table[i] = x[7:0];
        exp_table[i+255] = x[7:0];
        log_table[x[7:0]] = i[7:0];
        x = x << 1;
        if (x[8]) x = x ^ 9'h11D;
      end
      // generator in descending coefficient order, gen[0] = 1
      gen = '{default: 8'd0};
      gen[0] = 8'd1;
      for (int r = 1; r <= 16; r++) begin
        next_gen = '{default: 8'd0};
        for (int j = 0; j < r; j++) begin
          next_gen[j] ^= gen[j];
          next_gen[j+1] ^= mul(gen[j], exp_table[r]);
        end
        gen = next_gen;
      end
      ready = 1;
    endfunction

    static function bit [7:0] mul(bit [7:0] a, bit [7:0] b);
      if (a == 0 || b == 0) return 8'd0;
      return exp_table[int'(log_table[a]) + int'(log_table[b])];
    endfunction

    // codeword symbols 0..79 from the 64 message symbols
    static function void encode(input bit [7:0] msg[64], output bit [7:0] cw[80]);
      bit [7:0] work[80];
      build();
      for (int i = 0; i < 80; i++) work[i] = (i < 64) ? msg[i] : 8'd0;
      for (int i = 0; i < 64; i++) begin
        bit [7:0] coef = work[i];
        if (coef != 0) for (int j = 0; j <= 16; j++) work[i+j] ^= mul(coef, gen[j]);
      end
      for (int i = 0; i < 80; i++) cw[i] = (i < 64) ? msg[i] : work[i];
    endfunction

    // bit position in a 640-bit burst of nibble bit b (0..7) of codeword symbol s
    static function int symbol_bit(int s, int b);
      int dev = s / 8;
      int sym = s % 8;
      int beat = 2 * sym + (b / 4);
      int lane = (dev < 8) ? 4 * dev : 32 + 4 * (dev - 8);
      return 40 * beat + lane + (b % 4);
    endfunction

    // line bytes to a burst of 16 beats with check bits on cb
    static function logic [639:0] line_to_burst(logic [511:0] line);
      logic [639:0] burst = '0;
      bit [7:0] msg[64];
      bit [7:0] cw[80];
      for (int b = 0; b < 16; b++) burst[40*b+:32] = line[32*b+:32];
      for (int s = 0; s < 64; s++)
        for (int b = 0; b < 8; b++) msg[s][b] = burst[symbol_bit(s, b)];
      encode(msg, cw);
      for (int s = 64; s < 80; s++)
        for (int b = 0; b < 8; b++) burst[symbol_bit(s, b)] = cw[s][b];
      return burst;
    endfunction
  endclass

  typedef struct {
    bit          sc;
    bit          rank;
    bit [2:0]    bg;
    bit [1:0]    ba;
    bit [17:0]   row;
    bit [6:0]    col;
  } tb_coord_t;

  // configuration that firmware programs and the device models share
  class tb_config;
    bit              rank2 = 1;
    qs_density_e     density = DENS_16GB;
    qs_ecc_mode_e    ecc_mode = ECC_CORRECT;
    qs_ref_mode_e    ref_mode = REF_1X_AB;
    qs_page_policy_e page_policy = PAGE_OPEN;
    qs_timing_cfg_t  timing;
    qs_amap_cfg_t    amap;
    bit [3:0]        postpone_max = 4;
    bit [3:0]        pullin_max = 4;
    bit [9:0]        raaimt = 10'h20;
    bit [9:0]        raammt = 10'h60;
    bit [9:0]        raa_ref_dec = 10'h20;
    bit [15:0]       row_req_level = 16'h300;
    bit [15:0]       row_threshold = 16'h400;
    bit [31:0]       sched0 = 32'h10081030;
    bit [31:0]       sched1 = 32'h01000008;
    bit [31:0]       qos_port[4] = '{default: 32'h00040421};
    bit [31:0]       ras_cfg = 32'h00030400;
    bit [15:0]       reset_cycles = 16;
    bit [15:0]       cke_cycles = 16;
    bit [15:0]       mr_table[$];

    function new();
      timing = tb_perf_timing();
      set_default_map();
      mr_table = '{16'h0000, 16'h0802, 16'h2004};
    endfunction

    // sc, bank group, bank, column, then rank and row
    function void set_default_map();
      amap = '0;
      amap.sc_off = 0;
      amap.bg_off = 1;
      amap.ba_off = 4;
      amap.col_lo_w = 0;
      amap.col_lo_off = 0;
      amap.col_hi_off = 6;
      amap.rank_off = 13;
      amap.row_off = 13 + 6'(rank_w());
    endfunction

    function int rank_w();
      return rank2 ? 1 : 0;
    endfunction

    function int ba_w();
      return int'(qs_ba_bits(density));
    endfunction

    function int row_w();
      return int'(qs_row_bits(density));
    endfunction

    function int line_bits();
      return 1 + rank_w() + 3 + ba_w() + row_w() + 7;
    endfunction

    function bit in_range(bit [33:0] line);
      return (line >> line_bits()) == 0;
    endfunction

    function bit [17:0] field(bit [33:0] line, int off, int width);
      bit [33:0] v = line >> off;
      bit [33:0] m = (34'd1 << width) - 1;
      return 18'(v & m);
    endfunction

    function bit xor_bit(bit [17:0] row, bit [17:0] mask);
      bit [17:0] row_mask = (18'd1 << row_w()) - 1;
      return ^(row & mask & row_mask);
    endfunction

    function tb_coord_t decode(bit [33:0] line);
      tb_coord_t c;
      bit [6:0] lo, hi;
      int lo_w = int'(amap.col_lo_w);
      c.row = field(line, amap.row_off, row_w());
      c.sc = field(line, amap.sc_off, 1)[0] ^ xor_bit(c.row, amap.xor_sc);
      c.rank = rank2 ? (field(line, amap.rank_off, 1)[0] ^ xor_bit(c.row, amap.xor_rank)) : 1'b0;
      c.bg = 3'(field(line, amap.bg_off, 3));
      for (int i = 0; i < 3; i++) c.bg[i] ^= xor_bit(c.row, amap.xor_bg[i]);
      c.ba = 2'(field(line, amap.ba_off, ba_w()));
      c.ba[0] ^= xor_bit(c.row, amap.xor_ba[0]);
      if (ba_w() == 2) c.ba[1] ^= xor_bit(c.row, amap.xor_ba[1]);
      lo = 7'(field(line, amap.col_lo_off, lo_w));
      hi = 7'(field(line, amap.col_hi_off, 7 - lo_w));
      c.col = 7'((hi << lo_w) | lo);
      return c;
    endfunction

    // inverse of decode
    function bit [33:0] encode(tb_coord_t c);
      bit [33:0] line = '0;
      int lo_w = int'(amap.col_lo_w);
      bit sc = c.sc ^ xor_bit(c.row, amap.xor_sc);
      bit rank = c.rank ^ xor_bit(c.row, amap.xor_rank);
      bit [2:0] bg = c.bg;
      bit [1:0] ba = c.ba;
      for (int i = 0; i < 3; i++) bg[i] ^= xor_bit(c.row, amap.xor_bg[i]);
      ba[0] ^= xor_bit(c.row, amap.xor_ba[0]);
      if (ba_w() == 2) ba[1] ^= xor_bit(c.row, amap.xor_ba[1]);
      line |= 34'(sc) << amap.sc_off;
      if (rank2) line |= 34'(rank) << amap.rank_off;
      line |= 34'(bg) << amap.bg_off;
      line |= 34'(ba & ((2'd1 << ba_w()) - 1)) << amap.ba_off;
      line |= 34'(c.row) << amap.row_off;
      line |= 34'(c.col & ((7'd1 << lo_w) - 1)) << amap.col_lo_off;
      line |= 34'(c.col >> lo_w) << amap.col_hi_off;
      return line;
    endfunction

    function tb_dram_cfg_t dram_cfg();
      tb_dram_cfg_t d;
      d = '0;
      d.rank2 = rank2;
      d.density = density;
      d.ref_mode = ref_mode;
      d.timing = timing;
      d.postpone_max = postpone_max;
      d.pullin_max = pullin_max;
      d.raaimt = raaimt;
      d.raammt = raammt;
      d.raa_ref_dec = raa_ref_dec;
      d.row_threshold = row_threshold;
      return d;
    endfunction

    function bit [31:0] dram_cfg_reg();
      return {22'd0, page_policy, ref_mode, ecc_mode, density, 1'b0, rank2};
    endfunction

    function bit [31:0] amap_off0();
      return {2'd0, amap.ba_off, 2'd0, amap.bg_off, 2'd0, amap.rank_off, 2'd0, amap.sc_off};
    endfunction

    function bit [31:0] amap_off1();
      return {2'd0, amap.col_hi_off, 5'd0, amap.col_lo_w, 2'd0, amap.col_lo_off, 2'd0, amap.row_off};
    endfunction
  endclass

  function automatic void timing_regs(qs_timing_cfg_t t, output bit [31:0] regs[11]);
    regs[0] = {t.rp, t.rcd, t.cwl, t.cl};
    regs[1] = {t.faw, t.wr, t.rtp, t.ras};
    regs[2] = {t.ccd_s, t.rrd_l, t.rrd_s, t.rc};
    regs[3] = {t.wtr_l, t.wtr_s, t.ccd_l_wr, t.ccd_l};
    regs[4] = {t.mrr, t.mrd, t.rtrs, t.rtw};
    regs[5] = {4'd0, t.rfc2, 4'd0, t.rfc1};
    regs[6] = {8'd0, t.refsbrd, 4'd0, t.rfcsb};
    regs[7] = {t.refi2, t.refi1};
    regs[8] = {4'd0, t.rfmsb, 4'd0, t.rfmab};
    regs[9] = {t.pd, t.xp, 4'd0, t.xs};
    regs[10] = {8'd0, t.zqlat, t.zqcal};
  endfunction

  class tb_apb_driver;
    virtual tb_apb_if vif;

    function new(virtual tb_apb_if apb_if);
      vif = apb_if;
    endfunction

    function void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                  output bit err);
      int wait_cycles = 0;
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? strb : 4'd0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        wait_cycles++;
        if (wait_cycles > 32)
          tb_fail("apb pready", "PREADY in the access phase", $sformatf("no PREADY for 32 cycles at 0x%03h", addr));
      end while (!vif.pready);
      rdata = vif.prdata;
      err = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      transfer(1'b1, addr, data, strb, unused, err);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit err);
      transfer(1'b0, addr, '0, 4'h0, data, err);
    endtask

    task write_ok(bit [11:0] addr, bit [31:0] data);
      bit err;
      write(addr, data, err);
      if (err) tb_fail("apb write", $sformatf("OKAY at 0x%03h", addr), "PSLVERR");
    endtask

    task read_ok(bit [11:0] addr, output bit [31:0] data);
      bit err;
      read(addr, data, err);
      if (err) tb_fail("apb read", $sformatf("OKAY at 0x%03h", addr), "PSLVERR");
    endtask
  endclass

  class tb_firmware;
    tb_apb_driver apb;
    tb_config     cfg;

    function new(tb_apb_driver driver, tb_config config_handle);
      apb = driver;
      cfg = config_handle;
    endfunction

    task program_config();
      bit [31:0] regs[11];
      apb.write_ok(REG_DRAM_CFG, cfg.dram_cfg_reg());
      apb.write_ok(REG_PHY_LAT, {16'd0, cfg.timing.phy_rdlat, 2'd0, cfg.timing.phy_wrlat});
      apb.write_ok(REG_AMAP_OFF0, cfg.amap_off0());
      apb.write_ok(REG_AMAP_OFF1, cfg.amap_off1());
      apb.write_ok(REG_AMAP_XOR_SC, {14'd0, cfg.amap.xor_sc});
      apb.write_ok(REG_AMAP_XOR_RANK, {14'd0, cfg.amap.xor_rank});
      for (int i = 0; i < 3; i++) apb.write_ok(REG_AMAP_XOR_BG0 + 12'(4 * i), {14'd0, cfg.amap.xor_bg[i]});
      for (int i = 0; i < 2; i++) apb.write_ok(REG_AMAP_XOR_BA0 + 12'(4 * i), {14'd0, cfg.amap.xor_ba[i]});
      timing_regs(cfg.timing, regs);
      for (int i = 0; i < 11; i++) apb.write_ok(REG_TIMING0 + 12'(4 * i), regs[i]);
      apb.write_ok(REG_REF_CFG, {24'd0, cfg.pullin_max, cfg.postpone_max});
      apb.write_ok(REG_RH_RAA, {6'd0, cfg.raammt, 6'd0, cfg.raaimt});
      apb.write_ok(REG_RH_RAA_DEC, {22'd0, cfg.raa_ref_dec});
      apb.write_ok(REG_RH_ROW, {cfg.row_threshold, cfg.row_req_level});
      apb.write_ok(REG_SCHED0, cfg.sched0);
      apb.write_ok(REG_SCHED1, cfg.sched1);
      for (int p = 0; p < 4; p++) apb.write_ok(REG_QOS_PORT0 + 12'(4 * p), cfg.qos_port[p]);
      apb.write_ok(REG_RAS_CFG, cfg.ras_cfg);
      apb.write_ok(REG_INIT_CFG, {11'd0, 5'(cfg.mr_table.size()), cfg.reset_cycles});
      apb.write_ok(REG_INIT_CKE, {16'd0, cfg.cke_cycles});
      foreach (cfg.mr_table[i]) apb.write_ok(REG_MR_TABLE0 + 12'(4 * i), {16'd0, cfg.mr_table[i]});
    endtask

    task start(int timeout_cycles = 200000);
      bit [31:0] status;
      longint t0 = tb_cycle();
      apb.write_ok(REG_CTRL, 32'h1);
      repeat (8) @(posedge apb.vif.clk);
      forever begin
        apb.read_ok(REG_STATUS, status);
        if (status[STATUS_CFG_ERR])
          tb_fail("start", "start accepted", $sformatf("STATUS 0x%08h (CFG_ERR)", status));
        if (status[STATUS_INIT_DONE]) break;
        if (tb_cycle() - t0 > timeout_cycles)
          tb_fail("start", "STATUS.INIT_DONE", $sformatf("STATUS 0x%08h after %0d cycles", status, timeout_cycles));
        repeat (16) @(posedge apb.vif.clk);
      end
    endtask

    task bring_up();
      program_config();
      start();
    endtask
  endclass


  // a write or an injected fault on one line, serialized somewhere between its opening and closing events
  class tb_line_rec;
    bit [33:0]  line;
    bit [511:0] data;
    bit [63:0]  strb;
    bit         corrupt;
    int         slot = -1;
    bit         retired;
  endclass

  // one line access of a read, serialized between its AR handshake and the first R beat of the line
  class tb_read_rec;
    bit [33:0]  line;
    longint     t_ar;
    string      what;
    int         slot = -1;
    bit         closed;
    longint     t_close;
    bit [511:0] seen;
    bit [1:0]   resp;
    bit         ruser;
    bit         lane_check;
    bit [63:0]  window_lanes;
    bit         offered[bit [576:0]];
    int         matched_images;
    string      allowed;
    bit         failed;
    bit         retired;
  endclass

  // one line access of a burst
  class tb_line_acc;
    bit [33:0]  line;
    int         first_beat;
    int         beats;
    bit         in_range;
    bit [511:0] data;
    bit [63:0]  strb;
    bit [1:0]   resp;
    longint     t_first;
    tb_read_rec rec;
  endclass

  class tb_axi_txn;
    bit         is_write;
    int         port;
    bit [7:0]   id;
    bit [39:0]  addr;
    bit [7:0]   len;
    bit [2:0]   size;
    bit [1:0]   burst;
    bit [511:0] data[$];
    bit [63:0]  strb[$];
    bit [39:0]  beat_addr[$];
    int         group_of_beat[$];
    tb_line_acc groups[$];
    tb_line_acc lines[$];
    tb_line_rec recs[$];
    bit [1:0]   exp_bresp;
    longint     t_valid;
    longint     t_addr;
    longint     t_resp;
    int         beats_done;
    bit         w_done;
    bit         split;

    function int nbytes();
      return 1 << size;
    endfunction

    // beat addresses and line accesses, from the axi4 burst rules
    function void compute(tb_config cfg);
      int nb = nbytes();
      bit [39:0] aligned = (addr / nb) * nb;
      bit [39:0] wrap_size = 40'(nb * (int'(len) + 1));
      bit [39:0] wrap_base = (addr / wrap_size) * wrap_size;
      beat_addr.delete();
      group_of_beat.delete();
      groups.delete();
      for (int n = 0; n <= int'(len); n++) begin
        bit [39:0] a;
        case (burst)
          BURST_FIXED: a = addr;
          BURST_WRAP: begin
            a = addr + 40'(n * nb);
            if (a >= wrap_base + wrap_size) a -= wrap_size;
          end
          default: a = (n == 0) ? addr : aligned + 40'(n * nb);
        endcase
        beat_addr.push_back(a);
        if (groups.size() == 0 || groups[$].line != a[39:6]) begin
          tb_line_acc g = new();
          g.line = a[39:6];
          g.first_beat = n;
          g.beats = 0;
          g.in_range = cfg.in_range(a[39:6]);
          groups.push_back(g);
        end
        groups[$].beats++;
        group_of_beat.push_back(groups.size() - 1);
      end
      exp_bresp = RESP_OKAY;
      foreach (groups[i]) if (!groups[i].in_range) exp_bresp = RESP_DECERR;
    endfunction

    function bit [63:0] beat_lanes(int n);
      int nb = nbytes();
      bit [39:0] a = beat_addr[n];
      int lo = int'(a[5:0]);
      int hi = int'(((a / nb) * nb) % 64) + nb - 1;
      return lanes_mask(lo, hi);
    endfunction

    // payload and merged line contents; partial_pct of the beats get a random strobe subset
    function void fill(tb_config cfg, int partial_pct);
      compute(cfg);
      data.delete();
      strb.delete();
      lines.delete();
      if (!is_write) return;
      for (int n = 0; n <= int'(len); n++) begin
        bit [511:0] d;
        bit [63:0] s = beat_lanes(n);
        for (int w = 0; w < 16; w++) d[32*w+:32] = $urandom();
        if ($urandom_range(99) < partial_pct) s &= {$urandom(), $urandom()};
        data.push_back(d);
        strb.push_back(s);
      end
      merge_lines();
    endfunction

    // union of strobes per line, a later beat replacing an earlier one
    function void merge_lines();
      lines.delete();
      split = 0;
      foreach (groups[i]) begin
        tb_line_acc m = null;
        foreach (lines[j]) if (lines[j].line == groups[i].line) m = lines[j];
        if (m == null) begin
          m = new();
          m.line = groups[i].line;
          m.in_range = groups[i].in_range;
          m.strb = '0;
          m.data = '0;
          lines.push_back(m);
        end else begin
          split = 1;
        end
        for (int n = groups[i].first_beat; n < groups[i].first_beat + groups[i].beats; n++)
          for (int b = 0; b < 64; b++)
            if (strb[n][b]) begin
              m.data[8*b+:8] = data[n][8*b+:8];
              m.strb[b] = 1'b1;
            end
      end
    endfunction

    function string describe();
      return $sformatf("%s port %0d id 0x%02h addr 0x%010h len %0d size %0d burst %0d", is_write ? "write" : "read",
                       port, id, addr, len, size, burst);
    endfunction
  endclass

  // line model limits, each checked where it is reached
  localparam int ORD_WRITES = 32;
  localparam int ORD_READS = 64;
  localparam int ORD_STATES = 20000;

  typedef struct packed {
    bit         bad;
    bit [63:0]  known;
    bit [511:0] data;
  } tb_line_image_t;

  // image over the active lanes, open writes applied, open reads already matched
  typedef struct packed {
    tb_line_image_t      image;
    bit [ORD_WRITES-1:0] applied;
    bit [ORD_READS-1:0]  matched;
  } tb_ord_state_t;

  localparam int EV_WRITE_CLOSE = 0;
  localparam int EV_READ_CLOSE = 1;
  localparam int EV_WRITE_OPEN = 2;
  localparam int EV_READ_OPEN = 3;
  localparam int EV_PRELOAD = 4;

  class tb_order_event;
    int         kind;
    longint     instant;
    bit [33:0]  line;
    tb_line_rec write_rec;
    tb_read_rec read_rec;
    bit [511:0] data;

    // closing events of an instant come before its opening events, because every window is open
    function longint order_key();
      return 2 * instant + ((kind >= EV_WRITE_OPEN) ? 1 : 0);
    endfunction
  endclass

  function automatic bit [511:0] lane_bits(bit [63:0] lanes);
    bit [511:0] m;
    for (int b = 0; b < 64; b++) m[8*b+:8] = {8{lanes[b]}};
    return m;
  endfunction

  function automatic tb_line_image_t lane_part(tb_line_image_t image, bit [63:0] lanes);
    tb_line_image_t part;
    part.bad = image.bad;
    part.known = image.known & lanes;
    part.data = image.data & lane_bits(lanes);
    return part;
  endfunction

  // lanes outside every open write, kept as a product of independent images per lane group
  class tb_lane_factor;
    bit [63:0]      lanes;
    tb_line_image_t images[$];
  endclass

  class tb_line_state;
    tb_lane_factor factors[$];
    bit [63:0]     active_lanes;
    tb_ord_state_t states[$];
    tb_line_rec    writes[ORD_WRITES];
    tb_read_rec    reads[ORD_READS];
    int            open_writes;
    int            open_reads;
    longint        last_key = -1;
  endclass

  // memory image with the serialization windows of the memory-ordering rules
  class tb_ref_model;
    tb_line_state  lines[bit [33:0]];
    tb_order_event events[$];
    tb_order_event held[bit [33:0]][$];
    longint        narrowed;
    longint        ambiguous;
    longint        raced_writes;
    longint        raced_reads;
    int            peak_configs;
    int            peak_factor_images;
    int            peak_active_lanes;
    bit            stop_on_mismatch = 1;
    longint        mismatches;
    string         mismatch_text;

    function void clear();
      lines.delete();
      events.delete();
      held.delete();
    endfunction

    function tb_line_state state(bit [33:0] line);
      if (!lines.exists(line)) begin
        tb_line_state s = new();
        tb_lane_factor f = new();
        tb_ord_state_t empty = '0;
        f.lanes = '1;
        f.images.push_back('0);
        s.factors.push_back(f);
        s.states.push_back(empty);
        lines[line] = s;
      end
      return lines[line];
    endfunction

    static function tb_line_image_t apply(tb_line_image_t image, tb_line_rec w);
      tb_line_image_t next = image;
      if (w.corrupt || (image.bad && !(&w.strb))) return {1'b1, 64'd0, 512'd0};
      next.bad = 0;
      for (int b = 0; b < 64; b++)
        if (w.strb[b]) begin
          next.data[8*b+:8] = w.data[8*b+:8];
          next.known[b] = 1'b1;
        end
      return next;
    endfunction

    static function bit accepts(tb_line_image_t image, bit [511:0] seen, bit [1:0] resp, bit ruser);
      if (image.bad) return resp == RESP_SLVERR && ruser;
      if (image.known == '0) return resp == RESP_OKAY || resp == RESP_SLVERR;
      if (resp != RESP_OKAY || ruser) return 0;
      return ((image.data ^ seen) & lane_bits(image.known)) == '0;
    endfunction

    static function string image_text(tb_line_image_t image);
      string s = "";
      if (image.bad) return "SLVERR with RUSER";
      if (image.known == '0) return "OKAY or SLVERR (never written)";
      for (int b = 63; b >= 0; b--) s = {s, image.known[b] ? $sformatf("%02h", image.data[8*b+:8]) : "--"};
      return {"OKAY data ", s};
    endfunction

    static function bit [63:0] write_lanes(tb_line_rec w);
      return w.corrupt ? '1 : w.strb;
    endfunction

    function bit [63:0] open_write_lanes(tb_line_state s);
      bit [63:0] lanes = '0;
      foreach (s.writes[w]) if (s.writes[w] != null) lanes |= write_lanes(s.writes[w]);
      return lanes;
    endfunction

    // the active image with the first image of every factor filled in
    function tb_line_image_t whole(tb_line_state s, tb_line_image_t image);
      tb_line_image_t full = image;
      foreach (s.factors[i]) begin
        full.data |= s.factors[i].images[0].data;
        full.known |= s.factors[i].images[0].known;
      end
      return full;
    endfunction

    // an okay read is checked lane by lane, so the lanes outside the active ones are checked once for all states
    function bit read_matches(tb_line_state s, tb_line_image_t image, tb_read_rec r);
      bit ok;
      bit [576:0] key = image;
      if (r.lane_check) ok = !image.bad && ((image.data ^ r.seen) & lane_bits(image.known)) == '0;
      else ok = accepts(image, r.seen, r.resp, r.ruser);
      if (!r.offered.exists(key)) begin
        r.offered[key] = ok;
        if (ok) r.matched_images++;
        else if (r.offered.size() - r.matched_images <= 4)
          r.allowed = {r.allowed, (r.allowed == "") ? "" : " | ", image_text(whole(s, image))};
      end
      return ok;
    endfunction

    // expand every factor that meets the given lanes into the states
    function void pull(tb_line_state s, bit [63:0] lanes);
      tb_lane_factor kept[$];
      foreach (s.factors[i]) begin
        tb_lane_factor f = s.factors[i];
        bit [63:0] take = f.lanes & lanes;
        tb_line_image_t parts[$];
        tb_ord_state_t list[$];
        if (take == '0) begin
          kept.push_back(f);
          continue;
        end

        // a factor of one image splits anywhere
        if (f.images.size() == 1 && take != f.lanes) begin
          tb_lane_factor rest = new();
          rest.lanes = f.lanes & ~take;
          rest.images.push_back(lane_part(f.images[0], rest.lanes));
          kept.push_back(rest);
          parts.push_back(lane_part(f.images[0], take));
        end else begin
          take = f.lanes;
          parts = f.images;
        end
        list = s.states;
        s.states.delete();
        foreach (list[j])
          foreach (parts[k]) begin
            tb_ord_state_t n = list[j];
            n.image.data |= parts[k].data;
            n.image.known |= parts[k].known;
            n.image.bad |= parts[k].bad;
            s.states.push_back(n);
          end
        s.active_lanes |= take;
      end
      s.factors = kept;
      check_size(s);
    endfunction

    function void check_size(tb_line_state s);
      if (s.states.size() > ORD_STATES)
        tb_fail("reference model", $sformatf("at most %0d states of one line", ORD_STATES),
                $sformatf("%0d states over %0d active lanes with %0d writes and %0d reads open", s.states.size(),
                          $countones(s.active_lanes), s.open_writes, s.open_reads));
      if (s.states.size() > peak_configs) peak_configs = s.states.size();
      if ($countones(s.active_lanes) > peak_active_lanes) peak_active_lanes = $countones(s.active_lanes);
    endfunction

    // drop repeated states, and a state whose matched reads are a subset of those of another state with the
    // same image and applied writes, because every future of the first is a future of the second
    function void dedup(tb_line_state s);
      bit seen_state[tb_ord_state_t];
      tb_ord_state_t groups[bit [576+ORD_WRITES:0]][$];
      foreach (s.states[i])
        if (!seen_state.exists(s.states[i])) begin
          seen_state[s.states[i]] = 1;
          groups[{s.states[i].image, s.states[i].applied}].push_back(s.states[i]);
        end
      s.states.delete();
      foreach (groups[k]) begin
        tb_ord_state_t group[$] = groups[k];
        foreach (group[i]) begin
          bit covered = 0;
          if (s.open_reads > 0)
            foreach (group[j])
              if (j != i && (group[i].matched & ~group[j].matched) == '0 && group[i].matched != group[j].matched)
                covered = 1;
          if (!covered) s.states.push_back(group[i]);
        end
      end
    endfunction

    // add every state reached by applying open writes in any order, each open read noting the images it matches
    function void close_set(tb_line_state s);
      bit done[tb_ord_state_t];
      tb_ord_state_t work[$];
      foreach (s.states[i]) done[s.states[i]] = 1;
      work = s.states;
      while (work.size() > 0) begin
        tb_ord_state_t c = work.pop_back();
        for (int w = 0; w < ORD_WRITES; w++) begin
          tb_ord_state_t n;
          if (s.writes[w] == null || c.applied[w]) continue;
          n = c;
          n.image = apply(c.image, s.writes[w]);
          n.applied[w] = 1'b1;
          for (int r = 0; r < ORD_READS; r++)
            if (s.reads[r] != null && !n.matched[r] && read_matches(s, n.image, s.reads[r])) n.matched[r] = 1'b1;
          if (done.exists(n)) continue;
          done[n] = 1;
          s.states.push_back(n);
          work.push_back(n);
        end
        check_size(s);
      end
      dedup(s);
      check_size(s);
    endfunction

    // number of distinct images over the given lanes, and those images
    static function int distinct(tb_line_image_t images[$], bit [63:0] lanes, ref tb_line_image_t parts[$]);
      bit seen_part[bit [576:0]];
      parts.delete();
      foreach (images[i]) begin
        tb_line_image_t p = lane_part(images[i], lanes);
        bit [576:0] key = p;
        if (!seen_part.exists(key)) begin
          seen_part[key] = 1;
          parts.push_back(p);
        end
      end
      return parts.size();
    endfunction

    // split a set of images over the given lanes into independent factors, each split checked to be exact
    function void factorize(tb_line_state s, tb_line_image_t images[$], bit [63:0] lanes);
      bit [63:0] constant = '0;
      bit [63:0] blocks[$];
      bit [63:0] signature_lanes[string];
      tb_line_image_t parts[$];
      tb_line_image_t rest_parts[$];
      for (int b = 0; b < 64; b++) begin
        bit same = 1;
        if (!lanes[b]) continue;
        foreach (images[i])
          if (images[i].known[b] != images[0].known[b] || images[i].data[8*b+:8] != images[0].data[8*b+:8]) same = 0;
        if (same) constant[b] = 1'b1;
      end
      if (constant != '0) begin
        tb_lane_factor f = new();
        f.lanes = constant;
        f.images.push_back(lane_part(images[0], constant));
        s.factors.push_back(f);
      end

      // lanes that split the images alike always go together
      for (int b = 0; b < 64; b++) begin
        string signature = "";
        if (!lanes[b] || constant[b]) continue;
        foreach (images[i]) begin
          int first = i;
          for (int j = 0; j < i; j++)
            if (first == i && images[j].known[b] == images[i].known[b] && images[j].data[8*b+:8] == images[i].data[8*b+:8])
              first = j;
          signature = {signature, $sformatf("%0d,", first)};
        end
        if (signature_lanes.exists(signature)) signature_lanes[signature][b] = 1'b1;
        else signature_lanes[signature] = 64'd1 << b;
      end
      foreach (signature_lanes[k]) blocks.push_back(signature_lanes[k]);

      while (blocks.size() > 0) begin
        bit [63:0] group = blocks.pop_front();
        bit [63:0] rest = '0;
        int total = distinct(images, lanes & ~constant, parts);
        foreach (blocks[i]) rest |= blocks[i];
        forever begin
          int dependent = -1;
          int closing = -1;
          if (rest == '0) break;
          if (distinct(images, group, parts) * distinct(images, rest, rest_parts) == total) break;
          foreach (blocks[i])
            if (dependent < 0 && distinct(images, group | blocks[i], parts) <
                                 distinct(images, group, parts) * distinct(images, blocks[i], rest_parts))
              dependent = i;
          if (dependent < 0)
            foreach (blocks[i])
              if (closing < 0 && distinct(images, group | blocks[i], parts) *
                                 distinct(images, rest & ~blocks[i], rest_parts) == total)
                closing = i;
          if (dependent < 0 && closing < 0) begin
            group |= rest;
            rest = '0;
            blocks.delete();
            break;
          end
          if (dependent < 0) dependent = closing;
          group |= blocks[dependent];
          rest &= ~blocks[dependent];
          blocks.delete(dependent);
        end
        begin
          tb_lane_factor f = new();
          f.lanes = group;
          void'(distinct(images, group, f.images));
          s.factors.push_back(f);
        end

        // the remaining lanes keep their own images
        if (rest != '0) begin
          void'(distinct(images, rest, parts));
          images = parts;
        end
        lanes = rest;
        constant = '0;
      end
    endfunction

    // with no read open, move the active lanes that no open write touches into factors when they are
    // independent of the rest
    function void settle_lanes(tb_line_state s);
      bit [63:0] free = s.active_lanes & ~open_write_lanes(s);
      bit [63:0] kept = s.active_lanes & ~free;
      tb_line_image_t free_images[$];
      tb_line_image_t free_parts[$];
      tb_ord_state_t rest[$];
      bit rest_seen[tb_ord_state_t];
      if (s.open_reads > 0 || free == '0) return;
      foreach (s.states[i]) if (s.states[i].image.bad) return;
      foreach (s.states[i]) begin
        tb_ord_state_t n = s.states[i];
        free_images.push_back(s.states[i].image);
        n.image = lane_part(n.image, kept);
        if (!rest_seen.exists(n)) begin
          rest_seen[n] = 1;
          rest.push_back(n);
        end
      end
      if (distinct(free_images, free, free_parts) * rest.size() != s.states.size()) return;
      s.states = rest;
      s.active_lanes = kept;
      factorize(s, free_parts, free);
      foreach (s.factors[i])
        if (s.factors[i].images.size() > peak_factor_images) peak_factor_images = s.factors[i].images.size();
    endfunction

    // a write applied in every state, or a read matched in every state, can no longer tell states apart
    function void retire(tb_line_state s);
      bit [ORD_WRITES-1:0] applied = '1;
      bit [ORD_READS-1:0] matched = '1;
      foreach (s.states[i]) begin
        applied &= s.states[i].applied;
        matched &= s.states[i].matched;
      end
      for (int w = 0; w < ORD_WRITES; w++)
        if (s.writes[w] != null && applied[w]) begin
          s.writes[w].retired = 1;
          s.writes[w] = null;
          s.open_writes--;
        end
      for (int r = 0; r < ORD_READS; r++)
        if (s.reads[r] != null && matched[r]) begin
          s.reads[r].retired = 1;
          s.reads[r] = null;
          s.open_reads--;
        end
      if (applied == '0 && matched == '0) return;
      foreach (s.states[i]) begin
        s.states[i].applied &= ~applied;
        s.states[i].matched &= ~matched;
      end
      dedup(s);
    endfunction

    // forget a line that holds nothing but undefined contents
    function void settle(bit [33:0] line);
      tb_line_state s;
      bit unknown;
      if (!lines.exists(line)) return;
      s = lines[line];
      retire(s);
      unknown = (s.open_writes == 0 && s.open_reads == 0 && s.states.size() == 1 && s.states[0].image == '0);
      settle_lanes(s);
      foreach (s.factors[i]) if (s.factors[i].images.size() != 1 || s.factors[i].images[0] != '0) unknown = 0;
      if (unknown && !held.exists(line)) lines.delete(line);
    endfunction

    function void open_write(tb_line_rec w);
      tb_line_state s = state(w.line);
      bit [63:0] lanes = write_lanes(w);
      for (int i = 0; i < ORD_WRITES && w.slot < 0; i++) if (s.writes[i] == null) w.slot = i;
      if (w.slot < 0)
        tb_fail("reference model", $sformatf("at most %0d writes of one line in flight", ORD_WRITES),
                $sformatf("line 0x%09h", w.line));

      // an open read has had its untouched lanes checked already, so no write may reach beyond its lookahead
      foreach (s.reads[r])
        if (s.reads[r] != null && s.reads[r].lane_check && (lanes & ~s.reads[r].window_lanes) != '0)
          tb_fail("reference model", $sformatf("every write of line 0x%09h in the window of an open read known when the read opens",
                                               w.line), "a write posted after the read was checked");
      if (s.open_writes > 0) raced_writes++;
      pull(s, lanes);
      s.writes[w.slot] = w;
      s.open_writes++;
      close_set(s);
    endfunction

    function void close_write(tb_line_rec w);
      tb_line_state s;
      tb_ord_state_t list[$];
      if (w.retired) return;
      s = lines[w.line];
      list = s.states;
      s.states.delete();
      foreach (list[i])
        if (list[i].applied[w.slot]) begin
          tb_ord_state_t c = list[i];
          c.applied[w.slot] = 1'b0;
          s.states.push_back(c);
        end
      if (s.states.size() == 0)
        tb_fail("reference model", "a state with the closing write applied", $sformatf("none for line 0x%09h",
                                                                                       w.line));
      s.writes[w.slot] = null;
      s.open_writes--;
      dedup(s);
    endfunction

    // report a read that no allowed state explains; a model check counts it and forgets the read
    function bit mismatch(tb_read_rec r, int offered);
      string expected = $sformatf("%s, line 0x%09h window (%0d, %0d), one of %0d allowed images: %s", r.what, r.line,
                                  r.t_ar, r.t_close, offered, r.allowed);
      string seen = $sformatf("RRESP %0d RUSER %0d data %0128h", r.resp, r.ruser, r.seen);
      if (stop_on_mismatch) tb_fail("R data", expected, seen);
      mismatches++;
      mismatch_text = {expected, " seen ", seen};
      return 1;
    endfunction

    // the read's data is known by now, so each state needs one bit for it
    function void open_read(tb_read_rec r);
      tb_line_state s = state(r.line);
      tb_line_image_t factor_kept[$][$];
      r.lane_check = (r.resp == RESP_OKAY && !r.ruser);
      r.window_lanes = r.lane_check ? open_write_lanes(s) : '1;
      foreach (events[i])
        if (events[i].line == r.line && events[i].order_key() < 4 * r.t_close) begin
          if (events[i].kind == EV_WRITE_OPEN) r.window_lanes |= write_lanes(events[i].write_rec);
          if (events[i].kind == EV_PRELOAD) r.window_lanes = '1;
        end
      pull(s, r.window_lanes);

      // lanes that stay unchanged through the window must match whatever point the read takes
      foreach (s.factors[i]) begin
        tb_line_image_t kept[$];
        foreach (s.factors[i].images[k]) begin
          tb_line_image_t image = s.factors[i].images[k];
          bit [576:0] key = image;
          if (((image.data ^ r.seen) & lane_bits(image.known)) == '0) kept.push_back(image);
          else if (!r.offered.exists(key) && r.offered.size() < 4) begin
            r.offered[key] = 0;
            r.allowed = {r.allowed, (r.allowed == "") ? "" : " | ", $sformatf("lanes %016h ", s.factors[i].lanes),
                         image_text(image)};
          end
        end
        if (kept.size() == 0) r.failed = mismatch(r, s.factors[i].images.size());
        factor_kept.push_back(kept);
      end
      if (!r.failed)
        foreach (s.factors[i]) begin
          if (factor_kept[i].size() < s.factors[i].images.size()) narrowed++;
          s.factors[i].images = factor_kept[i];
        end

      for (int i = 0; i < ORD_READS && r.slot < 0; i++) if (s.reads[i] == null) r.slot = i;
      if (r.slot < 0)
        tb_fail("reference model", $sformatf("at most %0d reads of one line in flight", ORD_READS),
                $sformatf("line 0x%09h", r.line));
      s.reads[r.slot] = r;
      s.open_reads++;
      foreach (s.states[i]) if (r.failed || read_matches(s, s.states[i].image, r)) s.states[i].matched[r.slot] = 1'b1;
      close_set(s);
    endfunction

    function void close_read(tb_read_rec r);
      tb_line_state s;
      tb_ord_state_t list[$];
      if (r.offered.size() > 1) raced_reads++;
      if (r.matched_images > 1) ambiguous++;
      if (r.retired) return;
      s = lines[r.line];
      list = s.states;
      s.states.delete();
      foreach (list[i])
        if (list[i].matched[r.slot]) begin
          tb_ord_state_t c = list[i];
          c.matched[r.slot] = 1'b0;
          s.states.push_back(c);
        end
      if (s.states.size() == 0) begin
        r.failed = mismatch(r, r.offered.size());
        foreach (list[i]) begin
          tb_ord_state_t c = list[i];
          c.matched[r.slot] = 1'b0;
          s.states.push_back(c);
        end
      end
      if (s.states.size() < list.size()) narrowed++;
      s.reads[r.slot] = null;
      s.open_reads--;
      dedup(s);
    endfunction

    // backdoor contents of the whole line, taking effect at this instant in every state
    function void apply_preload(bit [33:0] line, bit [511:0] data);
      tb_line_state s = state(line);
      s.factors.delete();
      s.active_lanes = '1;
      foreach (s.states[i]) begin
        s.states[i].image = {1'b0, {64{1'b1}}, data};
        for (int r = 0; r < ORD_READS; r++)
          if (s.reads[r] != null && read_matches(s, s.states[i].image, s.reads[r])) s.states[i].matched[r] = 1'b1;
      end
      dedup(s);
      close_set(s);
    endfunction

    function void post(tb_order_event e);
      int i = events.size();
      while (i > 0 && events[i-1].order_key() > e.order_key()) i--;
      events.insert(i, e);
    endfunction

    // apply every event before the given half-cycle instant, in time order. A read whose data has not
    // arrived holds back its line, so that the read is checked with its data at hand.
    function void flush(longint limit);
      tb_order_event e;
      bit [33:0] released[$];
      foreach (held[line]) if (held[line][0].read_rec.closed) released.push_back(line);
      foreach (released[i]) begin
        tb_order_event list[$] = held[released[i]];
        held.delete(released[i]);
        foreach (list[j]) post(list[j]);
      end
      while (events.size() > 0 && events[0].instant < limit) begin
        e = events.pop_front();
        if (held.exists(e.line)) begin
          held[e.line].push_back(e);
          continue;
        end
        if (e.kind == EV_READ_OPEN && !e.read_rec.closed) begin
          held[e.line].push_back(e);
          continue;
        end
        if (lines.exists(e.line) && e.order_key() < lines[e.line].last_key)
          tb_fail("reference model", $sformatf("events of line 0x%09h in time order", e.line),
                  $sformatf("an event at half-cycle %0d after one at %0d", e.instant, lines[e.line].last_key / 2));
        case (e.kind)
          EV_WRITE_OPEN: open_write(e.write_rec);
          EV_WRITE_CLOSE: close_write(e.write_rec);
          EV_READ_OPEN: open_read(e.read_rec);
          EV_PRELOAD: apply_preload(e.line, e.data);
          default: close_read(e.read_rec);
        endcase
        if (lines.exists(e.line)) lines[e.line].last_key = e.order_key();
        settle(e.line);
      end
    endfunction

    function tb_line_rec write_open(bit [33:0] line, bit [511:0] data, bit [63:0] strb, longint t_aw);
      tb_line_rec w = new();
      tb_order_event e = new();
      w.line = line;
      w.data = data;
      w.strb = strb;
      e.kind = EV_WRITE_OPEN;
      e.instant = 2 * t_aw;
      e.line = line;
      e.write_rec = w;
      post(e);
      return w;
    endfunction

    function void write_close(tb_line_rec w, longint t_b);
      tb_order_event e = new();
      e.kind = EV_WRITE_CLOSE;
      e.instant = 2 * t_b;
      e.line = w.line;
      e.write_rec = w;
      post(e);
    endfunction

    function tb_read_rec read_open(bit [33:0] line, longint t_ar, string what);
      tb_read_rec r = new();
      tb_order_event e = new();
      r.line = line;
      r.t_ar = t_ar;
      r.what = what;
      e.kind = EV_READ_OPEN;
      e.instant = 2 * t_ar;
      e.line = line;
      e.read_rec = r;
      post(e);
      return r;
    endfunction

    function void read_close(tb_read_rec r, longint t_first, bit [511:0] seen, bit [1:0] resp, bit ruser);
      tb_order_event e = new();
      r.closed = 1;
      r.t_close = t_first;
      r.seen = seen;
      r.resp = resp;
      r.ruser = ruser;
      e.kind = EV_READ_CLOSE;
      e.instant = 2 * t_first;
      e.line = r.line;
      e.read_rec = r;
      post(e);
    endfunction

    // an injected fault that makes the line uncorrectable at cycle t. Its window opens after a preload
    // of the same cycle, which tests call just before corrupting the line, so it closes a cycle later.
    function void add_fault(bit [33:0] line, longint t);
      tb_line_rec w = new();
      tb_order_event opening = new();
      tb_order_event closing = new();
      w.line = line;
      w.corrupt = 1;
      opening.kind = EV_WRITE_OPEN;
      opening.instant = 2 * t + 1;
      opening.line = line;
      opening.write_rec = w;
      closing.kind = EV_WRITE_CLOSE;
      closing.instant = 2 * t + 3;
      closing.line = line;
      closing.write_rec = w;
      post(opening);
      post(closing);
    endfunction

    // backdoor contents of a line, taking effect after the handshakes of this cycle, because the R
    // beat that let the test find its ports idle is one of them
    function void preload(bit [33:0] line, bit [511:0] data);
      tb_order_event e = new();
      e.kind = EV_PRELOAD;
      e.instant = 2 * tb_cycle() + 1;
      e.line = line;
      e.data = data;
      post(e);
    endfunction

    // one state of the line allowed now, for lines whose accesses have all completed
    function bit expected_now(bit [33:0] line, output bit [511:0] data, output bit bad);
      tb_line_image_t image;
      flush(2 * tb_cycle());
      if (held.exists(line))
        tb_fail("reference model", $sformatf("no read of line 0x%09h waiting for its data", line), "a read in flight");
      if (!lines.exists(line)) return 0;
      image = whole(lines[line], lines[line].states[0].image);
      data = image.data;
      bad = image.bad;
      return 1;
    endfunction

    function int states_of(bit [33:0] line);
      longint n;
      flush(2 * tb_cycle());
      if (!lines.exists(line)) return 1;
      n = lines[line].states.size();
      foreach (lines[line].factors[i]) n *= lines[line].factors[i].images.size();
      return (n > 32'h7fff_ffff) ? 32'h7fff_ffff : int'(n);
    endfunction
  endclass

  // stimulus rules that keep every outcome decidable by the reference model
  class tb_line_lock;
    int unsigned wr_busy[bit [33:0]];
    int unsigned rd_busy[bit [33:0]];
    bit          split[bit [33:0]];
    bit          ready[bit [33:0]];
    int unsigned max_writes = 3;
    int unsigned max_reads = 4;

    function void clear();
      wr_busy.delete();
      rd_busy.delete();
      split.delete();
      ready.delete();
    endfunction

    function bit is_ready(bit [33:0] line);
      return ready.exists(line);
    endfunction

    function void mark_ready(bit [33:0] line);
      ready[line] = 1;
    endfunction

    // a few writes per line in flight, partial writes only over written lines
    function bit can_write(tb_axi_txn t);
      foreach (t.lines[i]) begin
        bit [33:0] l = t.lines[i].line;
        if (!t.lines[i].in_range) continue;
        if (split.exists(l)) return 0;
        if (wr_busy.exists(l) && (t.split || wr_busy[l] >= max_writes)) return 0;
        if (!(&t.lines[i].strb) && !ready.exists(l)) return 0;
        if (t.split && rd_busy.exists(l)) return 0;
      end
      return 1;
    endfunction

    function bit can_read(tb_axi_txn t);
      foreach (t.groups[i]) begin
        bit [33:0] l = t.groups[i].line;
        if (!t.groups[i].in_range) continue;
        if (!ready.exists(l) || split.exists(l)) return 0;
        if (rd_busy.exists(l) && rd_busy[l] >= max_reads) return 0;
      end
      return 1;
    endfunction

    function void take(tb_axi_txn t);
      if (t.is_write) begin
        foreach (t.lines[i])
          if (t.lines[i].in_range) begin
            bit [33:0] l = t.lines[i].line;
            if (split.exists(l) || (wr_busy.exists(l) && (t.split || wr_busy[l] >= max_writes)))
              tb_fail("line lock", $sformatf("at most %0d writes in flight per line, a split write alone",
                                             max_writes),
                      $sformatf("line 0x%09h taken again by %s", l, t.describe()));
            if (wr_busy.exists(l)) wr_busy[l]++;
            else wr_busy[l] = 1;
            if (t.split) split[l] = 1;
          end
      end else begin
        foreach (t.groups[i])
          if (t.groups[i].in_range) begin
            if (rd_busy.exists(t.groups[i].line)) rd_busy[t.groups[i].line]++;
            else rd_busy[t.groups[i].line] = 1;
          end
      end
    endfunction

    function void release_txn(tb_axi_txn t);
      if (t.is_write) begin
        foreach (t.lines[i])
          if (t.lines[i].in_range && wr_busy.exists(t.lines[i].line)) begin
            bit [33:0] l = t.lines[i].line;
            wr_busy[l]--;
            if (wr_busy[l] == 0) wr_busy.delete(l);
            if (t.split) split.delete(l);
            if (&t.lines[i].strb) ready[l] = 1;
          end
      end else begin
        foreach (t.groups[i])
          if (t.groups[i].in_range && rd_busy.exists(t.groups[i].line)) begin
            rd_busy[t.groups[i].line]--;
            if (rd_busy[t.groups[i].line] == 0) rd_busy.delete(t.groups[i].line);
          end
      end
    endfunction
  endclass

  // per-port response checks against the reference model
  class tb_scoreboard;
    int          port;
    tb_ref_model ref_model;
    tb_line_lock locks;
    tb_axi_txn   b_exp[$];
    tb_axi_txn   r_exp[bit [7:0]][$];
    tb_axi_txn   r_line_owner;
    int          latency[$];
    longint      rd_bytes;
    longint      wr_bytes;
    longint      rd_lines;
    longint      wr_lines;
    longint      b_count;
    longint      r_count;
    longint      resp_count[4];
    longint      rd_decerr;
    longint      wr_decerr;

    function new(int index, tb_ref_model model, tb_line_lock lock_table);
      port = index;
      ref_model = model;
      locks = lock_table;
    endfunction

    function void flush();
      b_exp.delete();
      r_exp.delete();
      r_line_owner = null;
    endfunction

    function void clear_stats();
      latency.delete();
      rd_bytes = 0;
      wr_bytes = 0;
      rd_lines = 0;
      wr_lines = 0;
      b_count = 0;
      r_count = 0;
    endfunction

    function int open_count();
      int n = b_exp.size();
      foreach (r_exp[id]) n += r_exp[id].size();
      return n;
    endfunction


    function void aw_accepted(tb_axi_txn t, longint now);
      t.t_addr = now;
      b_exp.push_back(t);
      foreach (t.lines[i])
        if (t.lines[i].in_range)
          t.recs.push_back(ref_model.write_open(t.lines[i].line, t.lines[i].data, t.lines[i].strb, now));
    endfunction

    function void ar_accepted(tb_axi_txn t, longint now);
      t.t_addr = now;
      r_exp[t.id].push_back(t);
      foreach (t.groups[i]) if (t.groups[i].in_range) t.groups[i].rec = ref_model.read_open(t.groups[i].line, now,
                                                                                             t.describe());
    endfunction

    function void b_seen(bit [7:0] id, bit [1:0] resp, longint now);
      tb_axi_txn t;
      if (b_exp.size() == 0) tb_fail($sformatf("port %0d B", port), "B only for an accepted AW", $sformatf("BID 0x%02h",
                                                                                                           id));
      t = b_exp.pop_front();
      if (!t.w_done)
        tb_fail($sformatf("port %0d B", port), "B after the last W beat", $sformatf("B for %s", t.describe()));
      if (id != t.id || resp != t.exp_bresp)
        tb_fail($sformatf("port %0d B", port), $sformatf("BID 0x%02h BRESP %0d in AW order (%s)", t.id, t.exp_bresp,
                                                         t.describe()), $sformatf("BID 0x%02h BRESP %0d", id, resp));
      t.t_resp = now;
      foreach (t.recs[i]) ref_model.write_close(t.recs[i], now);
      if (locks != null) locks.release_txn(t);
      wr_bytes += (int'(t.len) + 1) * t.nbytes();
      foreach (t.lines[i]) if (t.lines[i].in_range) wr_lines++;
      resp_count[resp]++;
      if (resp == RESP_DECERR) wr_decerr++;
      b_count++;
    endfunction

    // the first beat of a line access closes its read window, whenever RREADY follows
    function void r_first(bit [7:0] id, bit [511:0] data, bit [1:0] resp, bit user, longint now);
      tb_axi_txn t;
      tb_line_acc g;
      int beat;
      if (!r_exp.exists(id) || r_exp[id].size() == 0) return;
      t = r_exp[id][0];
      beat = t.beats_done;
      if (beat > int'(t.len)) return;
      g = t.groups[t.group_of_beat[beat]];
      if (beat == g.first_beat && g.in_range && g.rec != null) ref_model.read_close(g.rec, now, data, resp, user);
    endfunction

    function void r_seen(bit [7:0] id, bit [511:0] data, bit [1:0] resp, bit last, bit user, longint first_seen,
                         longint now);
      tb_axi_txn t;
      tb_line_acc g;
      int beat;
      if (!r_exp.exists(id) || r_exp[id].size() == 0)
        tb_fail($sformatf("port %0d R", port), "R only for an accepted AR", $sformatf("RID 0x%02h", id));
      t = r_exp[id][0];
      if (r_line_owner != null && r_line_owner != t)
        tb_fail($sformatf("port %0d R interleave", port), $sformatf("the rest of the line access of %s",
                                                                     r_line_owner.describe()),
                $sformatf("a beat of RID 0x%02h", id));
      beat = t.beats_done;
      g = t.groups[t.group_of_beat[beat]];
      if (beat == g.first_beat) begin
        g.t_first = first_seen;
        g.data = data;
        g.resp = resp;
        if (beat == 0) latency.push_back(int'(first_seen - t.t_addr));
        if (!g.in_range) begin
          if (resp != RESP_DECERR || user || data != '0)
            tb_fail($sformatf("port %0d R", port), $sformatf("DECERR, RUSER 0 and zero data for %s", t.describe()),
                    $sformatf("RRESP %0d RUSER %0d %s data", resp, user, (data == '0) ? "zero" : "nonzero"));
          rd_decerr++;
        end
        resp_count[resp]++;
        rd_lines++;
      end else if (data != g.data || resp != g.resp) begin
        tb_fail($sformatf("port %0d R", port), "the same line on every beat of a line access",
                $sformatf("beat %0d of %s differs", beat, t.describe()));
      end
      r_line_owner = (beat == g.first_beat + g.beats - 1) ? null : t;
      if (last != (beat == int'(t.len)))
        tb_fail($sformatf("port %0d RLAST", port), $sformatf("RLAST on beat %0d only", t.len),
                $sformatf("RLAST %0d on beat %0d of %s", last, beat, t.describe()));
      rd_bytes += t.nbytes();
      r_count++;
      t.beats_done++;
      if (t.beats_done > int'(t.len)) begin
        t.t_resp = now;
        void'(r_exp[id].pop_front());
        if (locks != null) locks.release_txn(t);
      end
    endfunction
  endclass

  class tb_axi_master;
    int               port;
    virtual tb_axi_if vif;
    tb_scoreboard     sb;
    tb_axi_txn        aw_q[$];
    tb_axi_txn        w_q[$];
    tb_axi_txn        ar_q[$];
    tb_axi_txn        aw_cur;
    tb_axi_txn        ar_cur;
    int               max_wr_out = 8;
    int               max_rd_out = 8;
    int               wr_out;
    int               rd_out;
    longint           wr_held_cycles;
    longint           rd_held_cycles;
    int               bready_pct = 100;
    int               rready_pct = 100;
    int               wvalid_pct = 100;
    bit               w_busy;
    int               w_beat;
    bit               r_pending;
    longint           r_first_seen;
    bit [511:0]       r_hold_data;
    bit [7:0]         r_hold_id;
    bit               enabled;

    function new(int index, virtual tb_axi_if axi_if, tb_scoreboard board);
      port = index;
      vif = axi_if;
      sb = board;
    endfunction

    function void send(tb_axi_txn t);
      t.port = port;
      if (t.is_write) aw_q.push_back(t);
      else ar_q.push_back(t);
    endfunction

    function int queued();
      return aw_q.size() + ar_q.size();
    endfunction

    function int pending();
      return aw_q.size() + ar_q.size() + w_q.size() + wr_out + rd_out;
    endfunction


    // drop everything outstanding, as a master must when the controller is reset
    function void flush();
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      aw_cur = null;
      ar_cur = null;
      wr_out = 0;
      rd_out = 0;
      w_busy = 0;
      w_beat = 0;
      r_pending = 0;
      sb.flush();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.arvalid <= 1'b0;
    endfunction

    task run();
      vif.clear_master();
      fork
        aw_loop();
        w_loop();
        b_loop();
        ar_loop();
        r_loop();
      join_none
      if (port == 0) fork
        model_loop();
      join_none
    endtask

    // every handshake of a cycle has been seen by its falling edge
    task model_loop();
      forever begin
        @(negedge vif.clk);
        sb.ref_model.flush(2 * tb_cycle());
      end
    endtask

    task aw_loop();
      forever begin
        @(posedge vif.clk);
        if (aw_cur != null && vif.awvalid && vif.awready) begin
          sb.aw_accepted(aw_cur, tb_cycle());
          aw_cur = null;
          vif.awvalid <= 1'b0;
        end
        if (enabled && aw_cur == null && aw_q.size() > 0 && wr_out >= max_wr_out) wr_held_cycles++;
        if (enabled && aw_cur == null && aw_q.size() > 0 && wr_out < max_wr_out) begin
          aw_cur = aw_q.pop_front();
          aw_cur.t_valid = tb_cycle();
          vif.awvalid <= 1'b1;
          vif.awid <= aw_cur.id;
          vif.awaddr <= aw_cur.addr;
          vif.awlen <= aw_cur.len;
          vif.awsize <= aw_cur.size;
          vif.awburst <= aw_cur.burst;
          vif.awlock <= 1'b0;
          wr_out++;
          w_q.push_back(aw_cur);
        end
      end
    endtask

    task w_loop();
      tb_axi_txn t;
      forever begin
        @(posedge vif.clk);
        if (w_busy && vif.wvalid && vif.wready) begin
          t = w_q[0];
          w_beat++;
          if (w_beat > int'(t.len)) begin
            t.w_done = 1;
            void'(w_q.pop_front());
            w_beat = 0;
          end
          w_busy = 0;
          vif.wvalid <= 1'b0;
        end
        if (enabled && !w_busy && w_q.size() > 0 && $urandom_range(99) < wvalid_pct) begin
          t = w_q[0];
          vif.wvalid <= 1'b1;
          vif.wdata <= t.data[w_beat];
          vif.wstrb <= t.strb[w_beat];
          vif.wlast <= (w_beat == int'(t.len));
          w_busy = 1;
        end
      end
    endtask

    task b_loop();
      forever begin
        @(posedge vif.clk);
        if (vif.bvalid && vif.bready) begin
          sb.b_seen(vif.bid, vif.bresp, tb_cycle());
          wr_out--;
        end
        vif.bready <= enabled && ($urandom_range(99) < bready_pct);
      end
    endtask

    task ar_loop();
      forever begin
        @(posedge vif.clk);
        if (ar_cur != null && vif.arvalid && vif.arready) begin
          sb.ar_accepted(ar_cur, tb_cycle());
          ar_cur = null;
          vif.arvalid <= 1'b0;
        end
        if (enabled && ar_cur == null && ar_q.size() > 0 && rd_out >= max_rd_out) rd_held_cycles++;
        if (enabled && ar_cur == null && ar_q.size() > 0 && rd_out < max_rd_out) begin
          ar_cur = ar_q.pop_front();
          ar_cur.t_valid = tb_cycle();
          vif.arvalid <= 1'b1;
          vif.arid <= ar_cur.id;
          vif.araddr <= ar_cur.addr;
          vif.arlen <= ar_cur.len;
          vif.arsize <= ar_cur.size;
          vif.arburst <= ar_cur.burst;
          vif.arlock <= 1'b0;
          rd_out++;
        end
      end
    endtask

    task r_loop();
      forever begin
        @(posedge vif.clk);
        if (!enabled) r_pending = 0;
        else if (vif.rvalid) begin
          if (!r_pending) begin
            r_pending = 1;
            r_first_seen = tb_cycle();
            r_hold_data = vif.rdata;
            r_hold_id = vif.rid;
            sb.r_first(vif.rid, vif.rdata, vif.rresp, vif.ruser, r_first_seen);
          end else if (r_hold_data != vif.rdata || r_hold_id != vif.rid) begin
            tb_fail($sformatf("port %0d R stable", port), "R payload held while RVALID waits for RREADY",
                    $sformatf("RID 0x%02h became 0x%02h or data changed", r_hold_id, vif.rid));
          end
          if (vif.rready) begin
            sb.r_seen(vif.rid, vif.rdata, vif.rresp, vif.rlast, vif.ruser, r_first_seen, tb_cycle());
            if (vif.rlast) rd_out--;
            r_pending = 0;
          end
        end
        vif.rready <= enabled && ($urandom_range(99) < rready_pct);
      end
    endtask

    task wait_idle(int timeout_cycles = 100000);
      longint t0 = tb_cycle();
      while (pending() > 0) begin
        @(posedge vif.clk);
        if (tb_cycle() - t0 > timeout_cycles)
          tb_fail($sformatf("port %0d idle", port), "every transaction answered",
                  $sformatf("%0d writes and %0d reads open after %0d cycles", wr_out, rd_out, timeout_cycles));
      end
    endtask
  endclass

  // constrained-random bursts over a pool of line regions
  class tb_traffic;
    tb_config     cfg;
    tb_line_lock  locks;
    tb_axi_master masters[4];
    bit [33:0]    region_base[$];
    int           region_lines[$];
    int           write_pct = 50;
    int           partial_pct = 20;
    int           narrow_pct = 20;
    int           unaligned_pct = 20;
    int           fixed_pct = 10;
    int           wrap_pct = 15;
    int           long_pct = 2;
    int           max_len = 15;
    int           decerr_pct = 0;
    int           id_count = 4;
    int           queue_depth = 2;
    int           hot_pct = 15;
    int           hot_count = 6;
    int           hot_partial_pct = 40;
    bit [33:0]    hot_lines[$];
    int           hot_regions = -1;
    bit [33:0]    hot_first;
    longint       hot_issued;
    longint       issued;
    longint       skipped;
    bit           stop;

    function new(tb_config config_handle, tb_line_lock lock_table);
      cfg = config_handle;
      locks = lock_table;
    endfunction

    function void add_region(bit [33:0] base, int lines);
      region_base.push_back(base);
      region_lines.push_back(lines);
    endfunction

    function bit [33:0] pick_line();
      int r = $urandom_range(region_base.size() - 1);
      bit [33:0] line = region_base[r] + 34'($urandom_range(region_lines[r] - 1));
      bit [33:0] high = 34'($urandom_range(1, (1 << (34 - cfg.line_bits())) - 1));

      // beyond the capacity, aliasing onto a pool line in the low bits
      if ($urandom_range(99) < decerr_pct) line |= high << cfg.line_bits();
      return line;
    endfunction

    // a few lines of the pools that every port writes and reads, so writes to one line overlap
    function void pick_hot();
      hot_lines.delete();
      hot_regions = region_base.size();
      if (region_base.size() == 0) return;
      hot_first = region_base[0];
      while (hot_lines.size() < hot_count) begin
        int r = $urandom_range(region_base.size() - 1);
        bit [33:0] line = region_base[r] + 34'($urandom_range(region_lines[r] - 1));
        bit fresh = 1;
        foreach (hot_lines[i]) if (hot_lines[i] == line) fresh = 0;
        if (fresh) hot_lines.push_back(line);
      end
    endfunction

    // a full or narrow INCR burst inside one hot line
    function tb_axi_txn make_hot(int port);
      tb_axi_txn t = new();
      bit [33:0] line = hot_lines[$urandom_range(hot_lines.size() - 1)];
      int nb;
      int offset;
      t.port = port;
      t.is_write = ($urandom_range(99) < write_pct);
      t.id = 8'($urandom_range(id_count - 1));
      t.burst = BURST_INCR;
      t.size = ($urandom_range(99) < narrow_pct) ? 3'($urandom_range(2, 5)) : 3'd6;
      nb = 1 << t.size;
      offset = ($urandom_range(63) / nb) * nb;
      t.len = 8'($urandom_range((64 - offset) / nb - 1));
      t.addr = {line, 6'(offset)};
      t.fill(cfg, hot_partial_pct);
      return t;
    endfunction

    function tb_axi_txn make(int port);
      tb_axi_txn t = new();
      int nb;
      int pick = $urandom_range(99);
      bit [39:0] start;
      if (hot_pct > 0 && (hot_regions != region_base.size() || (hot_regions > 0 && hot_first != region_base[0])))
        pick_hot();

      // hot bursts stand in for bursts within the capacity
      if (hot_lines.size() > 0 && $urandom_range(9999) < hot_pct * (100 - decerr_pct)) return make_hot(port);
      t.port = port;
      t.is_write = ($urandom_range(99) < write_pct);
      t.id = 8'($urandom_range(id_count - 1));
      t.burst = (pick < fixed_pct) ? BURST_FIXED : (pick < fixed_pct + wrap_pct) ? BURST_WRAP : BURST_INCR;
      t.size = ($urandom_range(99) < narrow_pct) ? 3'($urandom_range(5)) : 3'd6;
      nb = 1 << t.size;
      case (t.burst)
        BURST_WRAP: t.len = 8'((2 << $urandom_range(3)) - 1);
        BURST_FIXED: t.len = 8'($urandom_range(max_len < 7 ? max_len : 7));
        default: t.len = ($urandom_range(99) < long_pct && nb <= 8) ? 8'd255 : 8'($urandom_range(max_len));
      endcase
      start = {pick_line(), 6'd0};
      if (t.burst == BURST_WRAP || $urandom_range(99) >= unaligned_pct) start += 40'($urandom_range(63) & ~(nb - 1));
      else start += 40'($urandom_range(63));
      t.addr = start;
      if (t.burst == BURST_INCR) begin
        bit [39:0] aligned = (start / nb) * nb;
        bit [39:0] room = 40'h1000 - (aligned % 40'h1000);
        if (aligned + 40'(nb * (int'(t.len) + 1)) > aligned - (aligned % 40'h1000) + 40'h1000) t.len = 8'(room / nb - 1);
      end
      // the reserved burst type 3 is served as INCR
      if (t.burst == BURST_INCR && $urandom_range(99) < 3) t.burst = 2'd3;
      t.fill(cfg, partial_pct);
      return t;
    endfunction

    function bit allowed(tb_axi_txn t);
      return t.is_write ? locks.can_write(t) : locks.can_read(t);
    endfunction

    task run_port(int port, int count);
      tb_axi_master m = masters[port];
      for (int i = 0; i < count && !stop; i++) begin
        tb_axi_txn t;
        int tries = 0;
        while (m.queued() >= queue_depth && !stop) @(posedge m.vif.clk);
        if (stop) break;

        // check and take the lock in one time step, because other ports take lines while this one waits for room
        forever begin
          t = make(port);
          if (allowed(t)) break;
          tries++;
          skipped++;
          if (tries % 16 == 0) @(posedge m.vif.clk);
        end
        locks.take(t);
        m.send(t);
        issued++;
        foreach (hot_lines[h]) if (t.groups.size() == 1 && t.groups[0].line == hot_lines[h]) hot_issued++;
      end
    endtask

    task run(int count, bit [3:0] ports = 4'hF);
      fork
        if (ports[0]) run_port(0, count);
        if (ports[1]) run_port(1, count);
        if (ports[2]) run_port(2, count);
        if (ports[3]) run_port(3, count);
      join
    endtask
  endclass

  function automatic void latency_stats(int samples[$], output int p50, output int p99, output int worst);
    int s[$] = samples;
    s.sort();
    if (s.size() == 0) begin
      p50 = 0;
      p99 = 0;
      worst = 0;
      return;
    end
    p50 = s[(s.size() - 1) / 2];
    p99 = s[((s.size() - 1) * 99) / 100];
    worst = s[$];
  endfunction

endpackage
