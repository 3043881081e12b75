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

  function automatic void tb_fail(string check, string expected, string seen);
    $display("FAIL seed=%0d test=%s cycle=%0d check=%s", tb_seed, tb_test_name, tb_cycle(), check);
    $display("  expected: %s", expected);
    $display("  seen:     %s", seen);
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
  endclass

  // a write or a fault taking effect somewhere in (lo, hi), times in half cycles
  class tb_line_rec;
    longint     lo;
    longint     hi;
    bit [511:0] data;
    bit [63:0]  strb;
    bit         corrupt;
  endclass

  class tb_line_hist;
    bit [511:0] base_data;
    bit [63:0]  base_known;
    bit         base_bad;
    tb_line_rec recs[$];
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

  // memory image with the serialization windows of the memory-ordering rules
  class tb_ref_model;
    tb_line_hist mem[bit [33:0]];
    longint      narrowed;
    longint      ambiguous;

    function void clear();
      mem.delete();
    endfunction

    function tb_line_hist hist(bit [33:0] line);
      if (!mem.exists(line)) begin
        tb_line_hist h = new();
        h.base_data = '0;
        h.base_known = '0;
        h.base_bad = 0;
        mem[line] = h;
      end
      return mem[line];
    endfunction

    function void preload(bit [33:0] line, bit [511:0] data);
      tb_line_hist h = hist(line);
      h.recs.delete();
      h.base_data = data;
      h.base_known = '1;
      h.base_bad = 0;
    endfunction

    function tb_line_rec add_write(bit [33:0] line, bit [511:0] data, bit [63:0] strb, longint t_aw);
      tb_line_hist h = hist(line);
      tb_line_rec r = new();
      r.lo = 2 * t_aw;
      r.hi = TIME_INF;
      r.data = data;
      r.strb = strb;
      r.corrupt = 0;
      h.recs.push_back(r);
      return r;
    endfunction

    // an injected fault that makes the line uncorrectable at cycle t
    function void add_fault(bit [33:0] line, longint t);
      tb_line_hist h = hist(line);
      tb_line_rec r = new();
      r.lo = 2 * t - 1;
      r.hi = 2 * t + 1;
      r.strb = '0;
      r.corrupt = 1;
      h.recs.push_back(r);
    endfunction

    function void complete(tb_line_rec r, longint t_b);
      if (2 * t_b < r.hi) r.hi = 2 * t_b;
      if (r.hi <= r.lo)
        tb_fail("write window", "a serialization point inside the write window",
                $sformatf("window (%0d, %0d) emptied by the reads that saw it", r.lo / 2, r.hi / 2));
    endfunction

    static function void apply(tb_line_rec r, ref bit [511:0] data, ref bit [63:0] known, ref bit bad);
      if (r.corrupt) begin
        bad = 1;
        return;
      end
      for (int b = 0; b < 64; b++)
        if (r.strb[b]) begin
          data[8*b+:8] = r.data[8*b+:8];
          known[b] = 1'b1;
        end
      if (&r.strb) bad = 0;
    endfunction

    // fold the states that no read still open or issued later can observe
    function void prune(tb_line_hist h, longint t_min);
      while (h.recs.size() > 0 && h.recs[0].hi < 2 * t_min) begin
        apply(h.recs[0], h.base_data, h.base_known, h.base_bad);
        void'(h.recs.pop_front());
      end
    endfunction

    function bit expected_now(bit [33:0] line, output bit [511:0] data, output bit bad);
      bit [63:0] known;
      tb_line_hist h;
      if (!mem.exists(line)) return 0;
      h = mem[line];
      data = h.base_data;
      known = h.base_known;
      bad = h.base_bad;
      foreach (h.recs[i]) apply(h.recs[i], data, known, bad);
      return 1;
    endfunction

    // empty string when a state allowed by the windows matches what was seen
    function string check_read(bit [33:0] line, longint t_ar, longint t_r, bit [511:0] seen, bit [1:0] resp,
                               bit ruser, longint t_min_open);
      tb_line_hist h;
      bit [511:0] d;
      bit [63:0] known;
      bit bad;
      int n;
      int match_count = 0;
      int match_k = -1;
      string expect_text = "no state in the window";
      longint ar2 = 2 * t_ar;
      longint r2 = 2 * t_r;
      if (!mem.exists(line)) begin
        if (resp == RESP_OKAY || resp == RESP_SLVERR) return "";
        return $sformatf("OKAY or SLVERR for a line never written, seen RRESP %0d", resp);
      end
      h = mem[line];
      prune(h, t_min_open);
      n = h.recs.size();
      d = h.base_data;
      known = h.base_known;
      bad = h.base_bad;
      for (int k = 0; k <= n; k++) begin
        longint lower = (k == 0) ? -TIME_INF : h.recs[k-1].lo;
        longint upper = (k == n) ? TIME_INF : h.recs[k].hi;
        if (k > 0) apply(h.recs[k-1], d, known, bad);
        if (((lower > ar2) ? lower : ar2) < ((upper < r2) ? upper : r2)) begin
          bit ok;
          if (known == '0 && !bad) ok = (resp == RESP_OKAY || resp == RESP_SLVERR);
          else if (bad) ok = (resp == RESP_SLVERR && ruser);
          else begin
            ok = (resp == RESP_OKAY && !ruser);
            for (int b = 0; b < 64; b++) if (known[b] && d[8*b+:8] != seen[8*b+:8]) ok = 0;
          end
          if (ok) begin
            match_count++;
            match_k = k;
          end
          expect_text = bad ? "SLVERR with RUSER" : $sformatf("OKAY data %0128h", d);
        end
      end
      if (match_count == 0)
        return $sformatf("line 0x%09h window (%0d, %0d) %0d states: %s; seen RRESP %0d RUSER %0d data %0128h", line,
                         t_ar, t_r, n + 1, expect_text, resp, ruser, seen);
      if (match_count == 1) begin
        if (match_k > 0 && h.recs[match_k-1].hi > r2) h.recs[match_k-1].hi = r2;
        if (match_k < n && h.recs[match_k].lo < ar2) h.recs[match_k].lo = ar2;
        narrowed++;
      end else begin
        ambiguous++;
      end
      return "";
    endfunction
  endclass

  // stimulus rules that keep every outcome decidable by the reference model
  class tb_line_lock;
    int unsigned wr_busy[bit [33:0]];
    int unsigned rd_busy[bit [33:0]];
    bit          split[bit [33:0]];
    bit          ready[bit [33:0]];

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

    // one write per line in flight, partial writes only over written lines
    function bit can_write(tb_axi_txn t);
      foreach (t.lines[i]) begin
        bit [33:0] l = t.lines[i].line;
        if (!t.lines[i].in_range) continue;
        if (wr_busy.exists(l)) return 0;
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
      end
      return 1;
    endfunction

    function void take(tb_axi_txn t);
      if (t.is_write) begin
        foreach (t.lines[i])
          if (t.lines[i].in_range) begin
            if (wr_busy.exists(t.lines[i].line))
              tb_fail("line lock", "one write in flight per line",
                      $sformatf("line 0x%09h taken again by %s", t.lines[i].line, t.describe()));
            wr_busy[t.lines[i].line] = 1;
            if (t.split) split[t.lines[i].line] = 1;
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
          if (t.lines[i].in_range) begin
            wr_busy.delete(t.lines[i].line);
            split.delete(t.lines[i].line);
            if (&t.lines[i].strb) ready[t.lines[i].line] = 1;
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

  typedef class tb_axi_master;
  tb_axi_master tb_masters[$];

  function automatic longint tb_oldest_open_read();
    longint t = tb_cycle();
    foreach (tb_masters[i]) begin
      longint m = tb_masters[i].oldest_open_read();
      if (m < t) t = m;
    end
    return t;
  endfunction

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

    function longint oldest_open_read();
      longint t = TIME_INF;
      foreach (r_exp[id]) foreach (r_exp[id][i]) if (r_exp[id][i].t_addr < t) t = r_exp[id][i].t_addr;
      return t;
    endfunction

    function void aw_accepted(tb_axi_txn t, longint now);
      t.t_addr = now;
      b_exp.push_back(t);
      foreach (t.lines[i])
        if (t.lines[i].in_range)
          t.recs.push_back(ref_model.add_write(t.lines[i].line, t.lines[i].data, t.lines[i].strb, now));
    endfunction

    function void ar_accepted(tb_axi_txn t, longint now);
      t.t_addr = now;
      r_exp[t.id].push_back(t);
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
      foreach (t.recs[i]) ref_model.complete(t.recs[i], now);
      if (locks != null) locks.release_txn(t);
      wr_bytes += (int'(t.len) + 1) * t.nbytes();
      foreach (t.lines[i]) if (t.lines[i].in_range) wr_lines++;
      resp_count[resp]++;
      b_count++;
    endfunction

    function void r_seen(bit [7:0] id, bit [511:0] data, bit [1:0] resp, bit last, bit user, longint first_seen,
                         longint now);
      tb_axi_txn t;
      tb_line_acc g;
      int beat;
      string err;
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
        end else begin
          err = ref_model.check_read(g.line, t.t_addr, first_seen, data, resp, user, tb_oldest_open_read());
          if (err != "") tb_fail($sformatf("port %0d R data", port), t.describe(), err);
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
      tb_masters.push_back(this);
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

    function longint oldest_open_read();
      longint t = sb.oldest_open_read();
      if (ar_cur != null || ar_q.size() > 0) t = (t < tb_cycle()) ? t : tb_cycle();
      return t;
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
    endtask

    task aw_loop();
      forever begin
        @(posedge vif.clk);
        if (aw_cur != null && vif.awvalid && vif.awready) begin
          sb.aw_accepted(aw_cur, tb_cycle());
          aw_cur = null;
          vif.awvalid <= 1'b0;
        end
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

    function tb_axi_txn make(int port);
      tb_axi_txn t = new();
      int nb;
      int pick = $urandom_range(99);
      bit [39:0] start;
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
