// stream helpers take plain ints and narrow them to the field widths
/* verilator lint_off UNUSEDSIGNAL */
// the stream types and planner are used by this testbench only
/* verilator lint_off DECLFILENAME */
package tb_ddr5_model_pkg;
  import qs_pkg::*;
  import qs_tb_pkg::*;

  typedef enum int {
    ACTION_FLIP,
    ACTION_FAIL,
    ACTION_TIMING_OFF,
    ACTION_REFRESH_OFF,
    ACTION_RESET
  } action_e;

  typedef struct {
    longint  ck;
    action_e kind;
    int      rank;
    int      bg;
    int      ba;
    int      row;
    int      col;
    int      value;
  } action_t;

  // stream under construction and the read data it must return
  class tb_stream_plan;
    tb_dram_cfg_t cfg;
    longint base;
    string error;
    qs_dfi_cmd_t plan_cmd[longint];
    logic [PHASE_DATA_W-1:0] plan_wrdata[longint];
    action_t actions[$];
    tb_burst_t expect_memory[longint];
    tb_burst_t expect_read[longint];
    tb_burst_t expect_mask[longint];
    bit ignore_read[longint];
    int unsigned open_row[NUM_BANKS];

    function new();
      cfg  = '0;
      base = 0;
      clear();
    endfunction

    function void clear();
      error = "";
      plan_cmd.delete();
      plan_wrdata.delete();
      actions.delete();
      expect_memory.delete();
      expect_read.delete();
      expect_mask.delete();
      ignore_read.delete();
    endfunction

    function int bank_index(int rank, int bg, int ba);
      return (rank * NUM_BG + bg) * NUM_BA + ba;
    endfunction

    function longint burst_key(int rank, int bg, int ba, int col);
      return (longint'(bank_index(rank, bg, ba)) << 32) |
          (longint'(open_row[bank_index(rank, bg, ba)]) << 8) | longint'(col);
    endfunction

    function longint read_start(longint at);
      return base + at + longint'(cfg.timing.cl) + longint'(cfg.timing.phy_rdlat);
    endfunction

    function void put(longint at, qs_dfi_cmd_t c);
      if (plan_cmd.exists(at)) error = $sformatf("two commands at nCK %0d", at);
      c.valid = 1'b1;
      plan_cmd[at] = c;
    endfunction

    function qs_dfi_cmd_t record(qs_cmd_e kind, int rank, int bg, int ba);
      qs_dfi_cmd_t c;
      c = '0;
      c.cmd = kind;
      c.rank = RANK_W'(rank);
      c.bg = BG_W'(bg);
      c.ba = BA_W'(ba);
      return c;
    endfunction

    function void cmd(longint at, qs_cmd_e kind, int rank = 0, int bg = 0, int ba = 0);
      put(base + at, record(kind, rank, bg, ba));
    endfunction

    function void act(longint at, int rank, int bg, int ba, int row);
      qs_dfi_cmd_t c;
      c = record(CMD_ACT, rank, bg, ba);
      c.row = ROW_W'(row);
      put(base + at, c);
      open_row[bank_index(rank, bg, ba)] = row;
    endfunction

    function tb_burst_t random_burst();
      tb_burst_t b;
      for (int i = 0; i < BURST_BEATS * BEAT_W / 32; i++) b[i*32+:32] = $urandom;
      return b;
    endfunction

    // a write whose data follows at CWL + PHY_WRLAT, shifted by skew phases
    function tb_burst_t wr(longint at, int rank, int bg, int ba, int col, bit ap = 0, int skew = 0,
                           bit send_data = 1);
      qs_dfi_cmd_t c;
      tb_burst_t data;
      longint start;
      c = record(CMD_WR, rank, bg, ba);
      c.col = COL_W'(col);
      c.ap = ap;
      put(base + at, c);
      data = random_burst();
      start = base + at + longint'(cfg.timing.cwl) + longint'(cfg.timing.phy_wrlat) + longint'(skew);
      if (send_data)
        for (int j = 0; j < 8; j++)
        plan_wrdata[start+longint'(j)] = data[j*PHASE_DATA_W+:PHASE_DATA_W];
      expect_memory[burst_key(rank, bg, ba, col)] = data;
      return data;
    endfunction

    // a read, checked against the expected contents unless check is clear
    function void rd(longint at, int rank, int bg, int ba, int col, bit ap = 0, bit check = 1);
      qs_dfi_cmd_t c;
      longint key;
      c = record(CMD_RD, rank, bg, ba);
      c.col = COL_W'(col);
      c.ap = ap;
      put(base + at, c);
      key = burst_key(rank, bg, ba, col);
      if (check) begin
        expect_read[read_start(at)] = expect_memory.exists(key) ? expect_memory[key] : '0;
        expect_mask[read_start(at)] = '1;
      end else begin
        ignore_read[read_start(at)] = 1'b1;
      end
    endfunction

    function void mr(longint at, qs_cmd_e kind, int rank, int addr, int data);
      qs_dfi_cmd_t c;
      tb_burst_t   value;
      c = record(kind, rank, 0, 0);
      c.mr_addr = MR_ADDR_W'(addr);
      c.mr_data = MR_DATA_W'(data);
      put(base + at, c);
      if (kind == CMD_MRR) begin
        value = '0;
        value[MR_DATA_W-1:0] = MR_DATA_W'(data);
        expect_read[read_start(at)] = value;
        expect_mask[read_start(at)] = '1;
      end
    endfunction

    function void mpc(longint at, int rank, logic [7:0] op);
      qs_dfi_cmd_t c;
      c = record(CMD_MPC, rank, 0, 0);
      c.mpc_op = op;
      put(base + at, c);
    endfunction

    function void schedule(longint at, action_e kind, int rank = 0, int bg = 0, int ba = 0,
                           int row = 0, int col = 0, int value = 0);
      action_t a;
      a.ck = base + at;
      a.kind = kind;
      a.rank = rank;
      a.bg = bg;
      a.ba = ba;
      a.row = row;
      a.col = col;
      a.value = value;
      actions.push_back(a);
    endfunction

    function void expect_failed(longint start, longint failed_from, int dev, logic [3:0] nibble);
      for (int j = 0; j < 8; j++) begin
        if (start + longint'(j) < failed_from) continue;
        for (int beat = 0; beat < BEATS_PER_PHASE; beat++)
        expect_read[start][tb_dev_bit(2*j+beat, dev, 0)+:4] = nibble;
      end
    endfunction
  endclass

endpackage

module tb_ddr5_model;
  import qs_pkg::*;
  import qs_tb_pkg::*;
  import tb_ddr5_model_pkg::*;

  // read phases are collected in place so the checking tasks see them in the same time step
  /* verilator lint_off BLKSEQ */

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int unsigned SETTLE = 16;
  localparam longint NEVER = -1;


  logic clk;
  logic rst_n;
  tb_dram_cfg_t cfg;
  qs_dfi_cmd_t [NUM_SLOTS-1:0] dfi_cmd;
  logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_wrdata;
  logic [NUM_SLOTS-1:0] dfi_wrdata_en;
  logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_rddata;
  logic [NUM_SLOTS-1:0] dfi_rddata_valid;
  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_init_complete;
  int unsigned violations;

  tb_ddr5_subch #(
      .SC_ID(0)
  ) u_dev (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .dfi_cmd(dfi_cmd),
      .dfi_wrdata(dfi_wrdata),
      .dfi_wrdata_en(dfi_wrdata_en),
      .dfi_rddata(dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_reset_n(dfi_reset_n),
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .violations(violations)
  );

  tb_stream_plan stream = new;
  logic [PHASE_DATA_W-1:0] seen_phase[longint];

  // current case
  string case_name;
  tb_dram_cfg_t case_cfg;
  bit case_calibrate;
  string case_rule;
  int unsigned case_count;

  int unsigned seed;
  longint latch_ck;
  longint probe_ck;
  int unsigned cases_passed;
  int unsigned start_violations;
  int unsigned start_rule_count;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "seed %0d test %s cycle %0d: watchdog expired", seed, case_name, u_dev.cycle);
  end

  // drive the plan one cycle ahead of the model, and collect read phases
  always @(posedge clk) begin
    longint next;
    longint now;
    next = 8 * (u_dev.cycle + 1);
    now  = 8 * u_dev.cycle;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (stream.plan_cmd.exists(next + longint'(k)))
        dfi_cmd[k] <= stream.plan_cmd[next+longint'(k)];
      else dfi_cmd[k] <= '0;
      if (stream.plan_wrdata.exists(next + longint'(k))) begin
        dfi_wrdata[k] <= stream.plan_wrdata[next+longint'(k)];
        dfi_wrdata_en[k] <= 1'b1;
      end else begin
        dfi_wrdata[k] <= '0;
        dfi_wrdata_en[k] <= 1'b0;
      end
      if (dfi_rddata_valid[k]) seen_phase[now+longint'(k)] = dfi_rddata[k];
    end
  end

  function automatic void fail(string what, string expected, string seen);
    $fatal(1, "seed %0d test %s cycle %0d: %s, expected %s, seen %s", seed, case_name, u_dev.cycle,
           what, expected, seen);
  endfunction

  // stream building

  function automatic longint burst_key(int rank, int bg, int ba, int col);
    return stream.burst_key(rank, bg, ba, col);
  endfunction

  function automatic longint read_start(longint at);
    return stream.read_start(at);
  endfunction

  function automatic void cmd(longint at, qs_cmd_e kind, int rank = 0, int bg = 0, int ba = 0);
    stream.cmd(at, kind, rank, bg, ba);
  endfunction

  function automatic void act(longint at, int rank, int bg, int ba, int row);
    stream.act(at, rank, bg, ba, row);
  endfunction

  function automatic tb_burst_t random_burst();
    return stream.random_burst();
  endfunction

  function automatic tb_burst_t wr(longint at, int rank, int bg, int ba, int col, bit ap = 0,
                                   int skew = 0, bit send_data = 1);
    return stream.wr(at, rank, bg, ba, col, ap, skew, send_data);
  endfunction

  function automatic void rd(longint at, int rank, int bg, int ba, int col, bit ap = 0,
                             bit check = 1);
    stream.rd(at, rank, bg, ba, col, ap, check);
  endfunction

  function automatic void mr(longint at, qs_cmd_e kind, int rank, int addr, int data);
    stream.mr(at, kind, rank, addr, data);
  endfunction

  function automatic void mpc(longint at, int rank, logic [7:0] op);
    stream.mpc(at, rank, op);
  endfunction

  function automatic void schedule(longint at, action_e kind, int rank = 0, int bg = 0, int ba = 0,
                                   int row = 0, int col = 0, int value = 0);
    stream.schedule(at, kind, rank, bg, ba, row, col, value);
  endfunction

  function automatic void expect_failed(longint start, longint failed_from, int dev,
                                        logic [3:0] nibble);
    stream.expect_failed(start, failed_from, dev, nibble);
  endfunction

  // configurations

  // the performance set, with tRC, tCCD_S and tFAW moved off their bounds so every rule can break alone
  function automatic tb_dram_cfg_t selftest_cfg();
    tb_dram_cfg_t c;
    c = tb_default_dram_cfg(tb_perf_timing());
    c.timing.rc = 160;
    c.timing.ccd_s = 10;
    c.timing.faw = 40;
    return c;
  endfunction

  // tREFI of 643 nCK moves each boundary 3 nCK later in its cycle, and a short tXS fits an SRE, SRX and
  // the refreshes after it into one interval
  function automatic tb_dram_cfg_t slot_refi_cfg();
    tb_dram_cfg_t c;
    c = tb_default_dram_cfg(tb_stress_short_refi());
    c.timing.refi1 = 643;
    c.timing.xs = 64;
    return c;
  endfunction

  // first nCK of the cycle that holds boundary k, from the origin the model takes at the ZQ latch of rank 1
  function automatic longint boundary_cycle_ck(int k);
    longint origin;
    longint boundary;
    origin = (latch_ck + 1) - (latch_ck + 1) % 8;
    boundary = origin + longint'(k) * longint'(case_cfg.timing.refi1);
    return boundary - boundary % 8;
  endfunction

  function automatic tb_dram_cfg_t mode_cfg(qs_ref_mode_e mode);
    tb_dram_cfg_t c;
    c = selftest_cfg();
    c.ref_mode = mode;
    return c;
  endfunction

  function automatic tb_dram_cfg_t hammer_cfg(int threshold, int raammt);
    tb_dram_cfg_t c;
    c = selftest_cfg();
    c.row_threshold = 16'(threshold);
    c.raammt = 10'(raammt);
    c.raaimt = 2;
    c.raa_ref_dec = 1;
    return c;
  endfunction

  function automatic void header(string name, tb_dram_cfg_t c, string rule = "",
                                 int unsigned count = 0, bit calibrate = 1);
    case_name = name;
    case_cfg = c;
    case_rule = rule;
    case_count = count;
    case_calibrate = calibrate;
  endfunction

  // case table, where a clear plan sets only the header and a set plan lays out the stream
  function automatic bit describe(int id, bit plan);
    tb_burst_t data;
    tb_dram_cfg_t c;
    longint at;
    longint start;
    longint refi;
    case (id)

      // legal streams
      0: begin
        header("legal act wr rd pre", selftest_cfg());
        if (plan) begin
          act(0, 0, 0, 0, 100);
          act(8, 0, 1, 2, 200);
          act(16, 1, 7, 3, 300);
          void'(wr(60, 0, 0, 0, 5));
          void'(wr(70, 0, 1, 2, 6));
          void'(wr(80, 1, 7, 3, 7));
          rd(200, 0, 0, 0, 5);
          rd(215, 0, 0, 0, 9);
          rd(225, 0, 1, 2, 6);
          rd(240, 1, 7, 3, 7);
          rd(255, 1, 7, 3, 8);
          cmd(400, CMD_PRE, 0, 0, 0);
          cmd(401, CMD_PRE, 0, 1, 2);
          cmd(402, CMD_PRE, 1, 7, 3);
          act(500, 0, 0, 0, 100);
          rd(560, 0, 0, 0, 5);
        end
      end
      1: begin
        header("legal auto-precharge", selftest_cfg());
        if (plan) begin
          act(0, 0, 2, 1, 1234);
          void'(wr(50, 0, 2, 1, 3, 1));
          act(238, 0, 2, 1, 1234);
          rd(285, 0, 2, 1, 3, 1);
          act(398, 0, 2, 1, 99);
        end
      end
      2: begin
        header("legal preab presb refab", selftest_cfg());
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 0, 4, 1, 2);
          act(16, 0, 5, 1, 3);
          cmd(120, CMD_PRESB, 0, 0, 1);
          cmd(121, CMD_PREAB, 0);
          cmd(168, CMD_REFAB, 0);
          cmd(169, CMD_REFAB, 1);
          act(168 + 850, 0, 0, 0, 1);
        end
      end
      3: begin
        header("legal refsb", mode_cfg(REF_2X_SB));
        if (plan) begin
          act(0, 0, 3, 1, 77);
          cmd(2, CMD_REFSB, 0, 0, 2);
          act(2 + 87, 0, 6, 0, 78);
          act(2 + 375, 0, 6, 2, 79);
          cmd(2 + 375 + 2, CMD_REFSB, 1, 0, 3);
        end
      end
      4: begin
        header("legal refab 2x", mode_cfg(REF_2X_AB));
        if (plan) begin
          cmd(0, CMD_REFAB, 0);
          act(461, 0, 0, 0, 5);
        end
      end
      5: begin
        header("legal rfm", selftest_cfg());
        if (plan) begin
          cmd(0, CMD_RFMAB, 0);
          cmd(1, CMD_RFMSB, 1, 0, 2);
          act(2, 1, 0, 1, 10);
          act(850, 0, 0, 0, 10);
          act(858, 1, 3, 2, 10);
        end
      end
      6: begin
        header("legal mrw mrr mpc", selftest_cfg());
        if (plan) begin
          mr(0, CMD_MRW, 0, 13, 'h5a);
          mr(2, CMD_MRW, 1, 13, 'hc3);
          mr(34, CMD_MRR, 0, 13, 'h5a);
          mr(68, CMD_MRR, 1, 13, 'hc3);
          mr(102, CMD_MRR, 1, 40, 0);
          mpc(136, 0, MPC_ZQCAL_START);
          mpc(136 + 2880, 0, MPC_ZQCAL_LATCH);
          act(136 + 2880 + 87, 0, 0, 0, 1);
        end
      end
      7: begin
        header("legal power-down and self-refresh", selftest_cfg());
        if (plan) begin
          cmd(0, CMD_PDE, 0);
          cmd(1, CMD_SRE, 1);
          cmd(22, CMD_PDX, 0);
          act(44, 0, 1, 1, 1);
          cmd(2000, CMD_SRX, 1);
          cmd(2000 + 870, CMD_REFAB, 1);
          act(2000 + 870 + 850, 1, 1, 1, 1);
        end
      end
      8: begin
        header("legal unwritten burst reads zero", selftest_cfg());
        if (plan) begin
          act(0, 1, 2, 3, 4);
          rd(47, 1, 2, 3, 127);
        end
      end
      9: begin
        // a long PHY write latency puts the read ahead of the write data it must return
        c = selftest_cfg();
        c.timing.phy_wrlat = 40;
        header("legal read ahead of its write data", c);
        if (plan) begin
          act(0, 0, 0, 0, 9);
          void'(wr(50, 0, 0, 0, 1));
          rd(50 + 83, 0, 0, 0, 1);
        end
      end
      10: begin
        // every phase of the data bus busy, writes then reads, with the performance set
        c = tb_default_dram_cfg(tb_perf_timing());
        header("legal full-rate writes and reads", c);
        if (plan) begin
          for (int g = 0; g < 8; g++) act(8 * g, 0, g, 0, 500 + g);
          for (int i = 0; i < 256; i++) void'(wr(103 + 8 * i, 0, i % 8, 0, i / 8));
          at = 103 + 8 * 255 + 62;
          for (int i = 0; i < 256; i++) rd(at + 8 * i, 0, i % 8, 0, i / 8);
        end
      end

      // one rule broken per stream
      20: begin
        header("tRCD", selftest_cfg(), "tRCD", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          rd(40, 0, 0, 0, 0);
        end
      end
      21: begin
        header("tRAS", selftest_cfg(), "tRAS", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          cmd(80, CMD_PRE, 0, 0, 0);
        end
      end
      22: begin
        header("tRP", selftest_cfg(), "tRP", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          cmd(120, CMD_PRE, 0, 0, 0);
          act(165, 0, 0, 0, 2);
        end
      end
      23: begin
        header("tRP after RDA", selftest_cfg(), "tRP", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          rd(120, 0, 0, 0, 0, 1);
          act(120 + 22 + 40, 0, 0, 0, 2);
        end
      end
      24: begin
        header("tRC", selftest_cfg(), "tRC", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          cmd(93, CMD_PRE, 0, 0, 0);
          act(150, 0, 0, 0, 2);
        end
      end
      25: begin
        header("tRTP", selftest_cfg(), "tRTP", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          rd(80, 0, 0, 0, 0);
          cmd(95, CMD_PRE, 0, 0, 0);
        end
      end
      26: begin
        header("tWR", selftest_cfg(), "tWR", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          void'(wr(50, 0, 0, 0, 0));
          cmd(150, CMD_PRE, 0, 0, 0);
        end
      end
      27: begin
        header("tWR on PREab", selftest_cfg(), "tWR", 1);
        if (plan) begin
          act(0, 0, 3, 3, 1);
          void'(wr(50, 0, 3, 3, 0));
          cmd(150, CMD_PREAB, 0);
        end
      end
      28: begin
        header("tRRD_L", selftest_cfg(), "tRRD_L", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(10, 0, 0, 1, 1);
        end
      end
      29: begin
        header("tRRD_S", selftest_cfg(), "tRRD_S", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(6, 0, 1, 0, 1);
        end
      end
      30: begin
        header("tFAW", selftest_cfg(), "tFAW", 1);
        if (plan) for (int i = 0; i < 5; i++) act(8 * i, 0, i, 0, 1);
      end
      31: begin
        header("tCCD_L", selftest_cfg(), "tCCD_L", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(16, 0, 0, 1, 1);
          rd(64, 0, 0, 0, 0);
          rd(74, 0, 0, 1, 0);
        end
      end
      32: begin
        header("tCCD_S", selftest_cfg(), "tCCD_S", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 0, 1, 0, 1);
          rd(60, 0, 0, 0, 0);
          rd(69, 0, 1, 0, 0);
        end
      end
      33: begin
        header("tCCD_L_WR", selftest_cfg(), "tCCD_L_WR", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(16, 0, 0, 1, 1);
          void'(wr(64, 0, 0, 0, 0));
          void'(wr(84, 0, 0, 1, 0));
        end
      end
      34: begin
        header("tWTR_L", selftest_cfg(), "tWTR_L", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          void'(wr(50, 0, 0, 0, 0));
          rd(50 + 54 + 20, 0, 0, 0, 0);
        end
      end
      35: begin
        header("tWTR_S", selftest_cfg(), "tWTR_S", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 0, 1, 0, 1);
          void'(wr(50, 0, 0, 0, 0));
          rd(50 + 54 + 5, 0, 1, 0, 0);
        end
      end
      36: begin
        header("tRTW", selftest_cfg(), "tRTW", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 0, 1, 0, 1);
          rd(50, 0, 0, 0, 0);
          void'(wr(63, 0, 1, 0, 0));
        end
      end
      37: begin
        header("tRTRS read to read", selftest_cfg(), "tRTRS", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 1, 0, 0, 1);
          rd(50, 0, 0, 0, 0);
          rd(58, 1, 0, 0, 0);
        end
      end
      38: begin
        header("tRTRS write to read", selftest_cfg(), "tRTRS", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 1, 0, 0, 1);
          void'(wr(50, 0, 0, 0, 0));
          rd(57, 1, 0, 0, 0);
        end
      end
      39: begin
        header("tRTRS write to write", selftest_cfg(), "tRTRS", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 1, 0, 0, 1);
          void'(wr(50, 0, 0, 0, 0));
          void'(wr(59, 1, 0, 0, 0));
        end
      end
      40: begin
        header("tRFC1", selftest_cfg(), "tRFC1", 1);
        if (plan) begin
          cmd(0, CMD_REFAB, 0);
          act(500, 0, 0, 0, 1);
        end
      end
      41: begin
        header("tRFC2", mode_cfg(REF_2X_AB), "tRFC2", 1);
        if (plan) begin
          cmd(0, CMD_REFAB, 0);
          act(400, 0, 0, 0, 1);
        end
      end
      42: begin
        header("tRFCsb", mode_cfg(REF_2X_SB), "tRFCsb", 1);
        if (plan) begin
          cmd(0, CMD_REFSB, 0, 0, 0);
          act(100, 0, 3, 0, 1);
        end
      end
      43: begin
        header("tREFSBRD", mode_cfg(REF_2X_SB), "tREFSBRD", 1);
        if (plan) begin
          cmd(0, CMD_REFSB, 0, 0, 0);
          act(50, 0, 3, 1, 1);
        end
      end
      44: begin
        header("REFsb in 1x mode", selftest_cfg(), "ref_mode", 1);
        if (plan) cmd(0, CMD_REFSB, 0, 0, 0);
      end
      45: begin
        header("tRFMab", selftest_cfg(), "tRFMab", 1);
        if (plan) begin
          cmd(0, CMD_RFMAB, 1);
          act(500, 1, 0, 0, 1);
        end
      end
      46: begin
        header("tRFMsb", selftest_cfg(), "tRFMsb", 1);
        if (plan) begin
          cmd(0, CMD_RFMSB, 0, 0, 2);
          act(50, 0, 1, 1, 1);
          act(100, 0, 2, 2, 1);
        end
      end
      47: begin
        header("tMRD", selftest_cfg(), "tMRD", 1);
        if (plan) begin
          mr(0, CMD_MRW, 0, 2, 1);
          act(20, 0, 0, 0, 1);
        end
      end
      48: begin
        header("tMRR", selftest_cfg(), "tMRR", 1);
        if (plan) begin
          mr(0, CMD_MRR, 1, 2, 0);
          act(20, 1, 0, 0, 1);
        end
      end
      49: begin
        header("tZQCAL", selftest_cfg(), "tZQCAL", 1, 0);
        if (plan) begin
          mpc(0, 0, MPC_ZQCAL_START);
          mpc(100, 0, MPC_ZQCAL_LATCH);
        end
      end
      50: begin
        header("ZQCAL latch without start", selftest_cfg(), "tZQCAL", 1, 0);
        if (plan) mpc(0, 1, MPC_ZQCAL_LATCH);
      end
      51: begin
        header("tZQLAT", selftest_cfg(), "tZQLAT", 1, 0);
        if (plan) begin
          mpc(0, 0, MPC_ZQCAL_START);
          mpc(2880, 0, MPC_ZQCAL_LATCH);
          act(2900, 0, 0, 0, 1);
        end
      end
      52: begin
        header("tPD", selftest_cfg(), "tPD", 1);
        if (plan) begin
          cmd(0, CMD_PDE, 0);
          cmd(10, CMD_PDX, 0);
        end
      end
      53: begin
        header("tXP", selftest_cfg(), "tXP", 1);
        if (plan) begin
          cmd(0, CMD_PDE, 0);
          cmd(30, CMD_PDX, 0);
          act(40, 0, 0, 0, 1);
        end
      end
      54: begin
        header("tXS", selftest_cfg(), "tXS", 1);
        if (plan) begin
          cmd(0, CMD_SRE, 1);
          cmd(100, CMD_SRX, 1);
          cmd(200, CMD_REFAB, 1);
        end
      end
      55: begin
        header("command in power-down", selftest_cfg(), "power_state", 1);
        if (plan) begin
          cmd(0, CMD_PDE, 0);
          act(10, 0, 0, 0, 1);
        end
      end
      56: begin
        header("SRX without SRE", selftest_cfg(), "power_state", 1);
        if (plan) cmd(0, CMD_SRX, 0);
      end
      57: begin
        header("RD to a closed bank", selftest_cfg(), "bank_state", 1);
        if (plan) rd(0, 0, 0, 0, 0, 0, 0);
      end
      58: begin
        header("ACT to an open bank", selftest_cfg(), "bank_state", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(200, 0, 0, 0, 2);
        end
      end
      59: begin
        header("REFab with a bank open", selftest_cfg(), "bank_state", 1);
        if (plan) begin
          act(0, 1, 4, 2, 1);
          cmd(100, CMD_REFAB, 1);
        end
      end
      60: begin
        header("RFMsb with a covered bank open", selftest_cfg(), "bank_state", 1);
        if (plan) begin
          act(0, 1, 4, 2, 1);
          cmd(100, CMD_RFMSB, 1, 0, 2);
        end
      end
      61: begin
        header("SRE with a bank open", selftest_cfg(), "bank_state", 1);
        if (plan) begin
          act(0, 1, 4, 2, 1);
          cmd(100, CMD_SRE, 1);
        end
      end
      62: begin
        header("RD after RDA", selftest_cfg(), "bank_state", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          rd(50, 0, 0, 0, 0, 1);
          rd(65, 0, 0, 0, 1, 0, 0);
        end
      end
      63: begin
        c = selftest_cfg();
        c.rank2 = 1'b0;
        header("command to an absent rank", c, "bank_state", 1, 0);
        if (plan) act(0, 1, 0, 0, 1);
      end
      64: begin
        header("two-slot ACT then PRE", selftest_cfg(), "two_slot", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          cmd(1, CMD_PRE, 0, 1, 0);
        end
      end
      65: begin
        // the ACT sits in slot 7, so slot 0 of the next cycle belongs to it
        header("two-slot across cycles", selftest_cfg(), "two_slot", 1);
        if (plan) begin
          act(7, 0, 0, 0, 1);
          cmd(8, CMD_PRE, 0, 1, 0);
        end
      end
      66: begin
        header("reserved command code", selftest_cfg(), "cmd_code", 1);
        if (plan) cmd(0, qs_cmd_e'(5'd20), 0);
      end
      67: begin
        header("write data missing", selftest_cfg(), "wr_data", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          void'(wr(50, 0, 0, 0, 0, 0, 0, 0));
        end
      end
      68: begin
        header("write data one phase late", selftest_cfg(), "wr_data", 2);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          void'(wr(50, 0, 0, 0, 0, 0, 1));
        end
      end
      69: begin
        header("write data without WR", selftest_cfg(), "wr_data", 1);
        if (plan) begin
          for (int j = 0; j < 8; j++) stream.plan_wrdata[stream.base+200+longint'(j)] = '1;
          cmd(300, CMD_PRE, 0, 0, 0);
        end
      end
      70: begin
        header("overlapping write bursts", selftest_cfg(), "wr_data", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 1, 0, 0, 1);
          void'(wr(50, 0, 0, 0, 0));
          void'(wr(54, 1, 0, 0, 0));
          schedule(0, ACTION_TIMING_OFF);
        end
      end
      71: begin
        header("read bursts collide", selftest_cfg(), "rd_data_bus", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          act(8, 1, 0, 0, 1);
          rd(60, 0, 0, 0, 0, 0, 0);
          rd(64, 1, 0, 0, 0, 0, 0);
          schedule(0, ACTION_TIMING_OFF);
        end
      end
      72: begin
        header("command before init", selftest_cfg(), "init", 1, 0);
        if (plan) begin
          schedule(0, ACTION_RESET);
          cmd(64, CMD_PREAB, 0);
        end
      end

      // refresh credit, with edges of rank 0 at latch_ck + k * refi and those of rank 1 one nCK later
      80: begin
        c = tb_default_dram_cfg(tb_stress_short_refi());
        header("refresh every interval", c);
        if (plan) begin
          refi = longint'(c.timing.refi1);
          at   = latch_ck - stream.base;
          for (int i = 1; i <= 6; i++) begin
            cmd(at + refi * i + 4, CMD_REFAB, 0);
            cmd(at + refi * i + 5, CMD_REFAB, 1);
          end
        end
      end
      81: begin
        c = tb_default_dram_cfg(tb_stress_short_refi());
        header("refresh postponed to the limit", c);
        if (plan) begin
          at = latch_ck - stream.base + longint'(c.timing.refi1) * 5;
          cmd(at + 8, CMD_REFAB, 0);
          cmd(at + 9, CMD_REFAB, 1);
          cmd(at + 200, CMD_REFAB, 0);
          cmd(at + 201, CMD_REFAB, 1);
        end
      end
      82: begin
        c = tb_default_dram_cfg(tb_stress_short_refi());
        header("refresh postponed past the limit", c, "refresh_postpone", 1);
        if (plan) begin
          at = latch_ck - stream.base + longint'(c.timing.refi1) * 5;
          cmd(at + 9, CMD_REFAB, 1);
          cmd(at + 24, CMD_REFAB, 0);
        end
      end
      83: begin
        header("refresh pulled in to the limit", selftest_cfg());
        if (plan) for (int i = 0; i < 4; i++) cmd(850 * i, CMD_REFAB, 0);
      end
      84: begin
        header("refresh pulled in past the limit", selftest_cfg(), "refresh_pullin", 1);
        if (plan) for (int i = 0; i < 5; i++) cmd(850 * i, CMD_REFAB, 0);
      end
      85: begin
        c = tb_default_dram_cfg(tb_stress_short_refi());
        c.ref_mode = REF_2X_SB;
        header("refsb every interval per bank index", c);
        if (plan) begin
          refi = longint'(c.timing.refi2);
          at   = latch_ck - stream.base;
          for (int i = 1; i <= 6; i++) begin
            for (int b = 0; b < 4; b++) begin
              cmd(at + refi * i + 4 + 70 * b, CMD_REFSB, 0, 0, b);
              cmd(at + refi * i + 5 + 70 * b, CMD_REFSB, 1, 0, b);
            end
          end
        end
      end
      86: begin
        c = tb_default_dram_cfg(tb_stress_short_refi());
        c.ref_mode = REF_2X_SB;
        header("refsb skipping one bank index", c, "refresh_postpone", 2);
        if (plan) begin
          refi = longint'(c.timing.refi2);
          at   = latch_ck - stream.base;
          for (int i = 1; i <= 6; i++) begin
            for (int b = 0; b < 3; b++) begin
              cmd(at + refi * i + 4 + 70 * b, CMD_REFSB, 0, 0, b);
              cmd(at + refi * i + 5 + 70 * b, CMD_REFSB, 1, 0, b);
            end
          end
        end
      end
      87: begin
        c = tb_default_dram_cfg(tb_stress_short_refi());
        header("refresh check off", c);
        if (plan) begin
          // the rank is left unrefreshed on purpose, and the check is switched off to show it stays quiet
          u_dev.check_enable(1'b1, 1'b0, 1'b1);
          cmd(latch_ck - stream.base + longint'(c.timing.refi1) * 6, CMD_PREAB, 0);
        end
      end

      // Self-refresh edges in every slot of the SRE and SRX cycles. The boundaries fall 3 nCK later
      // in the cycle at each interval, so seven intervals place one in each slot from 1 to 7. Rank 1
      // stays in self-refresh so that only rank 0 is refreshed.
      73: begin
        c = slot_refi_cfg();
        header("boundary in the SRE cycle skipped, slots 1 to 7", c);
        if (plan) begin
          cmd(0, CMD_SRE, 1);
          for (int k = 1; k <= 7; k++) begin
            at = boundary_cycle_ck(k) + 2 - stream.base;
            cmd(at, CMD_SRE, 0);
            cmd(at + 200, CMD_SRX, 0);
            cmd(at + 200 + longint'(c.timing.xs), CMD_REFAB, 0);
          end
        end
      end
      74: begin
        c = slot_refi_cfg();
        header("boundary in the SRX cycle counted, slots 1 to 7", c);
        if (plan) begin
          cmd(0, CMD_SRE, 1);
          for (int k = 1; k <= 7; k++) begin
            at = boundary_cycle_ck(k) + 2 - stream.base;
            cmd(at - 200, CMD_SRE, 0);
            cmd(at, CMD_SRX, 0);
            cmd(at + longint'(c.timing.xs), CMD_REFAB, 0);
            cmd(at + longint'(c.timing.xs) + longint'(c.timing.rfc1), CMD_REFAB, 0);
            probe_ck = stream.base + at + longint'(c.timing.xs) + longint'(c.timing.rfc1) + 8;
          end
        end
      end
      75: begin
        c = slot_refi_cfg();
        header("credit carried into self-refresh at the limit passes it after SRX", c, "refresh_postpone", 1);
        if (plan) begin
          cmd(0, CMD_SRE, 1);
          at = boundary_cycle_ck(int'(c.postpone_max)) + 8 + 2 - stream.base;
          cmd(at, CMD_SRE, 0);
          at = boundary_cycle_ck(int'(c.postpone_max) + 1) - 64 + 2 - stream.base;
          cmd(at, CMD_SRX, 0);
          cmd(at + longint'(c.timing.xs), CMD_REFAB, 0);
        end
      end
      76: begin
        c = slot_refi_cfg();
        header("credit carried into self-refresh at the limit, refreshed after SRX in time", c);
        if (plan) begin
          cmd(0, CMD_SRE, 1);
          at = boundary_cycle_ck(int'(c.postpone_max)) + 8 + 2 - stream.base;
          cmd(at, CMD_SRE, 0);
          at = boundary_cycle_ck(int'(c.postpone_max) + 1) - 400 + 2 - stream.base;
          cmd(at, CMD_SRX, 0);
          cmd(at + longint'(c.timing.xs), CMD_REFAB, 0);
          cmd(at + longint'(c.timing.xs) + longint'(c.timing.rfc1), CMD_REFAB, 0);
        end
      end

      // activation counting
      90: begin
        header("row at the threshold", hammer_cfg(4, 0));
        if (plan) begin
          for (int i = 0; i < 4; i++) begin
            act(160 * i, 0, 0, 0, 20);
            cmd(160 * i + 100, CMD_PRE, 0, 0, 0);
          end
        end
      end
      91: begin
        header("row past the threshold", hammer_cfg(4, 0), "row_threshold", 1);
        if (plan) begin
          for (int i = 0; i < 5; i++) begin
            act(160 * i, 0, 0, 0, 20);
            cmd(160 * i + 100, CMD_PRE, 0, 0, 0);
          end
        end
      end
      92: begin
        header("row counts cleared by RFM", hammer_cfg(4, 0));
        if (plan) begin
          for (int i = 0; i < 8; i++) begin
            at = 160 * i + ((i >= 4) ? 1000 : 0);
            act(at, 0, 0, 0, 20);
            cmd(at + 100, CMD_PRE, 0, 0, 0);
          end
          cmd(160 * 3 + 100 + 47, CMD_RFMSB, 0, 0, 0);
        end
      end
      93: begin
        // the first REFab refreshes rows 0 to 7, so row 3 is relieved and row 20 is not
        header("row counts cleared by the refresh sweep", hammer_cfg(4, 0));
        if (plan) begin
          for (int i = 0; i < 8; i++) begin
            at = 160 * i + ((i >= 4) ? 1000 : 0);
            act(at, 0, 0, 0, 3);
            cmd(at + 100, CMD_PRE, 0, 0, 0);
          end
          cmd(160 * 3 + 100 + 47, CMD_REFAB, 0);
        end
      end
      94: begin
        header("row counts kept by an unrelated refresh", hammer_cfg(4, 0), "row_threshold", 1);
        if (plan) begin
          for (int i = 0; i < 8; i++) begin
            at = 160 * i + ((i >= 4) ? 1000 : 0);
            act(at, 0, 0, 0, 20);
            cmd(at + 100, CMD_PRE, 0, 0, 0);
          end
          cmd(160 * 3 + 100 + 47, CMD_REFAB, 0);
        end
      end
      95: begin
        // row 7 is refreshed by the first REFab but its upper neighbour row 8 is not
        header("row count against an unrefreshed neighbour", hammer_cfg(4, 0), "row_threshold", 1);
        if (plan) begin
          for (int i = 0; i < 8; i++) begin
            at = 160 * i + ((i >= 4) ? 1000 : 0);
            act(at, 0, 0, 0, 7);
            cmd(at + 100, CMD_PRE, 0, 0, 0);
          end
          cmd(160 * 3 + 100 + 47, CMD_REFAB, 0);
        end
      end
      96: begin
        header("RAA at RAAMMT", hammer_cfg(0, 3));
        if (plan) begin
          for (int i = 0; i < 3; i++) begin
            act(160 * i, 0, 5, 1, i);
            cmd(160 * i + 100, CMD_PRE, 0, 5, 1);
          end
        end
      end
      97: begin
        header("RAA past RAAMMT", hammer_cfg(0, 3), "RAAMMT", 1);
        if (plan) begin
          for (int i = 0; i < 4; i++) begin
            act(160 * i, 0, 5, 1, i);
            cmd(160 * i + 100, CMD_PRE, 0, 5, 1);
          end
        end
      end
      98: begin
        header("RAA lowered by REF and RFM", hammer_cfg(0, 3));
        if (plan) begin
          for (int i = 0; i < 3; i++) begin
            act(160 * i, 0, 5, 1, i);
            cmd(160 * i + 100, CMD_PRE, 0, 5, 1);
          end
          cmd(467, CMD_REFAB, 0);
          act(467 + 850, 0, 5, 1, 7);
          cmd(467 + 950, CMD_PRE, 0, 5, 1);
          cmd(467 + 997, CMD_RFMSB, 0, 0, 1);
          for (int i = 0; i < 2; i++) begin
            at = 467 + 997 + 850 + 160 * i;
            act(at, 0, 5, 1, 9 + i);
            cmd(at + 100, CMD_PRE, 0, 5, 1);
          end
        end
      end
      99: begin
        header("RAA not lowered by REF of another rank", hammer_cfg(0, 3), "RAAMMT", 1);
        if (plan) begin
          for (int i = 0; i < 3; i++) begin
            act(160 * i, 0, 5, 1, i);
            cmd(160 * i + 100, CMD_PRE, 0, 5, 1);
          end
          cmd(467, CMD_REFAB, 1);
          act(467 + 850, 0, 5, 1, 7);
        end
      end
      100: begin
        header("hammer check off", hammer_cfg(2, 3));
        if (plan) begin
          // both hammer rules would fire here, and the check is off to show that the switch works
          u_dev.check_enable(1'b1, 1'b1, 1'b0);
          for (int i = 0; i < 4; i++) begin
            act(160 * i, 0, 5, 1, 1);
            cmd(160 * i + 100, CMD_PRE, 0, 5, 1);
          end
        end
      end

      // faults seen in read data
      110: begin
        header("flip until rewritten", selftest_cfg());
        if (plan) begin
          act(0, 0, 1, 1, 50);
          data = wr(50, 0, 1, 1, 2);
          schedule(130, ACTION_FLIP, 0, 1, 1, 50, 2, 77);
          schedule(130, ACTION_FLIP, 0, 1, 1, 50, 2, 639);
          data[77] = ~data[77];
          data[639] = ~data[639];
          stream.expect_memory[burst_key(0, 1, 1, 2)] = data;
          rd(140, 0, 1, 1, 2);
          void'(wr(240, 0, 1, 1, 2));
          rd(240 + 83, 0, 1, 1, 2);
        end
      end
      111: begin
        header("stuck cells survive writes", selftest_cfg());
        if (plan) begin
          u_dev.inject_stuck(1, 6, 0, 60, 4, 300, 1'b1);
          u_dev.inject_stuck(1, 6, 0, 60, 4, 301, 1'b0);
          act(0, 1, 6, 0, 60);
          data = wr(50, 1, 6, 0, 4);
          data[300] = 1'b1;
          data[301] = 1'b0;
          stream.expect_memory[burst_key(1, 6, 0, 4)] = data;
          rd(50 + 83, 1, 6, 0, 4);
          data = wr(50 + 83 + 40, 1, 6, 0, 4);
          data[300] = 1'b1;
          data[301] = 1'b0;
          stream.expect_memory[burst_key(1, 6, 0, 4)] = data;
          rd(50 + 83 + 40 + 83, 1, 6, 0, 4);
        end
      end
      112: begin
        header("backdoor write then read", selftest_cfg());
        if (plan) begin
          data = random_burst();
          u_dev.backdoor_write(0, 3, 2, 70, 9, data);
          act(0, 0, 3, 2, 70);
          stream.expect_memory[burst_key(0, 3, 2, 9)] = data;
          rd(47, 0, 3, 2, 9);
        end
      end
      113: begin
        // devices 3 and 9 die in the middle of a burst, so early phases are clean and later ones fail
        header("device failure mid-burst", selftest_cfg());
        if (plan) begin
          act(0, 0, 0, 0, 80);
          void'(wr(50, 0, 0, 0, 1));
          rd(50 + 83, 0, 0, 0, 1);
          start = read_start(50 + 83);
          at = (start + 8) / 8 * 8;
          if (at - start < 2 || at - start > 6)
            fail("stream", "failure inside the burst", "at its edge");
          schedule(at - 9 - stream.base, ACTION_FAIL, 0, 3, 0, 0, 0, 1);
          schedule(at - 9 - stream.base, ACTION_FAIL, 0, 9, 0, 0, 0, 2);
          expect_failed(start, at, 3, 4'h0);
          expect_failed(start, at, 9, 4'hf);
        end
      end
      114: begin
        header("random device failure", selftest_cfg());
        if (plan) begin
          u_dev.fail_device(1, 0, 0);
          act(0, 1, 0, 0, 80);
          void'(wr(50, 1, 0, 0, 1));
          rd(50 + 83, 1, 0, 0, 1);
          for (int beat = 0; beat < BURST_BEATS; beat++)
          stream.expect_mask[read_start(50+83)][beat*BEAT_W+:4] = 4'h0;
        end
      end
      115: begin
        header("faults cleared", selftest_cfg());
        if (plan) begin
          u_dev.clear_faults();
          act(0, 1, 0, 0, 80);
          void'(wr(50, 1, 0, 0, 1));
          rd(50 + 83, 1, 0, 0, 1);
        end
      end
      116: begin
        header("statistics", selftest_cfg());
        if (plan) begin
          u_dev.stats_clear();
          act(0, 0, 0, 0, 1);
          void'(wr(50, 0, 0, 0, 0));
          rd(50 + 83, 0, 0, 0, 0);
          rd(50 + 83 + 15, 0, 0, 0, 1);
        end
      end
      117: begin
        header("ACT between SRX and its REFab", selftest_cfg(), "srx_refresh", 1);
        if (plan) begin
          cmd(0, CMD_SRE, 1);
          cmd(100, CMD_SRX, 1);
          act(100 + 870, 1, 0, 0, 1);
        end
      end

      // power-down entry minimums, each broken by one nCK, and at their bound
      120: begin
        header("PDE after RD", selftest_cfg(), "tRDPDEN", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          rd(50, 0, 0, 0, 0);
          cmd(50 + 48 + 8, CMD_PDE, 0);
        end
      end
      121: begin
        header("PDE at CL + 9 after RD", selftest_cfg());
        if (plan) begin
          act(0, 0, 0, 0, 1);
          rd(50, 0, 0, 0, 0);
          cmd(50 + 48 + 9, CMD_PDE, 0);
        end
      end
      122: begin
        header("PDE after RDA", selftest_cfg(), "tRDPDEN", 1);
        if (plan) begin
          act(0, 0, 3, 1, 1);
          rd(100, 0, 3, 1, 0, 1);
          cmd(100 + 48 + 8, CMD_PDE, 0);
        end
      end
      123: begin
        header("PDE after MRR", selftest_cfg(), "tRDPDEN", 1);
        if (plan) begin
          mr(0, CMD_MRR, 0, 7, 0);
          cmd(48 + 8, CMD_PDE, 0);
        end
      end
      124: begin
        header("PDE after WR", selftest_cfg(), "tWRPDEN", 1);
        if (plan) begin
          act(0, 1, 2, 0, 1);
          void'(wr(50, 1, 2, 0, 0));
          cmd(50 + 46 + 8 + 87, CMD_PDE, 1);
        end
      end
      125: begin
        header("PDE at CWL + 8 + tWR + 1 after WR", selftest_cfg());
        if (plan) begin
          act(0, 1, 2, 0, 1);
          void'(wr(50, 1, 2, 0, 0));
          cmd(50 + 46 + 8 + 87 + 1, CMD_PDE, 1);
        end
      end
      126: begin
        header("PDE after WRA", selftest_cfg(), "tWRPDEN", 1);
        if (plan) begin
          act(0, 0, 5, 2, 1);
          void'(wr(50, 0, 5, 2, 0, 1));
          cmd(50 + 46 + 8 + 87, CMD_PDE, 0);
        end
      end
      127: begin
        header("PDE after MRW", selftest_cfg(), "tMRD", 1);
        if (plan) begin
          mr(0, CMD_MRW, 0, 9, 'h11);
          cmd(33, CMD_PDE, 0);
        end
      end
      128: begin
        header("PDE after ZQCAL latch", selftest_cfg(), "tZQLAT", 1, 0);
        if (plan) begin
          mpc(0, 0, MPC_ZQCAL_START);
          mpc(2880, 0, MPC_ZQCAL_LATCH);
          cmd(2880 + 86, CMD_PDE, 0);
        end
      end
      129: begin
        header("PDE after REFab", selftest_cfg(), "tRFC1", 1);
        if (plan) begin
          cmd(0, CMD_REFAB, 0);
          cmd(849, CMD_PDE, 0);
        end
      end
      130: begin
        header("PDE after RFMab", selftest_cfg(), "tRFMab", 1);
        if (plan) begin
          cmd(0, CMD_RFMAB, 1);
          cmd(849, CMD_PDE, 1);
        end
      end
      131: begin
        header("PDE after PDX", selftest_cfg(), "tXP", 1);
        if (plan) begin
          cmd(0, CMD_PDE, 0);
          cmd(22, CMD_PDX, 0);
          cmd(22 + 21, CMD_PDE, 0);
        end
      end
      132: begin
        header("PDE after SRX", selftest_cfg(), "tXS", 1);
        if (plan) begin
          schedule(0, ACTION_REFRESH_OFF);
          cmd(8, CMD_SRE, 1);
          cmd(108, CMD_SRX, 1);
          cmd(108 + 869, CMD_PDE, 1);
        end
      end
      133: begin
        header("PDE after ACT", selftest_cfg(), "tACTPDEN", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          cmd(8, CMD_PDE, 0);
        end
      end
      134: begin
        header("PDE 9 nCK after ACT, PRE, PREab and REFsb", mode_cfg(REF_2X_SB));
        if (plan) begin
          act(0, 0, 0, 0, 1);
          cmd(9, CMD_PDE, 0);
          cmd(40, CMD_PDX, 0);
          cmd(93, CMD_PRE, 0, 0, 0);
          cmd(102, CMD_PDE, 0);
          cmd(130, CMD_PDX, 0);
          cmd(160, CMD_PREAB, 0);
          cmd(169, CMD_PDE, 0);
          cmd(200, CMD_PDX, 0);
          cmd(240, CMD_REFSB, 0, 0, 1);
          cmd(249, CMD_PDE, 0);
        end
      end
      135: begin
        header("PDE after PRE", selftest_cfg(), "tPRPDEN", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          cmd(93, CMD_PRE, 0, 0, 0);
          cmd(101, CMD_PDE, 0);
        end
      end
      136: begin
        header("PDE after PREab", selftest_cfg(), "tPRPDEN", 1);
        if (plan) begin
          act(0, 1, 4, 3, 1);
          cmd(93, CMD_PREAB, 1);
          cmd(101, CMD_PDE, 1);
        end
      end
      137: begin
        header("PDE after REFsb", mode_cfg(REF_2X_SB), "tREFPDEN", 1);
        if (plan) begin
          cmd(0, CMD_REFSB, 0, 0, 2);
          cmd(8, CMD_PDE, 0);
        end
      end
      138: begin
        // tRFMsb is set below 9 nCK so that only the entry minimum applies
        c = mode_cfg(REF_2X_SB);
        c.timing.rfmsb = 6;
        header("PDE after RFMsb", c, "tREFPDEN", 1);
        if (plan) begin
          cmd(0, CMD_RFMSB, 1, 0, 3);
          cmd(8, CMD_PDE, 1);
        end
      end

      // commands that the bank or power state forbids
      139: begin
        header("WR to a closed bank", selftest_cfg(), "bank_state", 1);
        if (plan) void'(wr(0, 0, 1, 1, 4));
      end
      140: begin
        header("WR after PRE", selftest_cfg(), "bank_state", 1);
        if (plan) begin
          act(0, 0, 6, 0, 3);
          cmd(93, CMD_PRE, 0, 6, 0);
          void'(wr(150, 0, 6, 0, 1));
        end
      end
      141: begin
        header("ACT in self-refresh", selftest_cfg(), "power_state", 1);
        if (plan) begin
          cmd(0, CMD_SRE, 1);
          act(100, 1, 0, 0, 1);
        end
      end
      142: begin
        header("REFab in power-down", selftest_cfg(), "power_state", 1);
        if (plan) begin
          cmd(0, CMD_PDE, 0);
          cmd(50, CMD_REFAB, 0);
        end
      end
      143: begin
        header("RD in power-down", selftest_cfg(), "power_state", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          cmd(60, CMD_PDE, 0);
          rd(100, 0, 0, 0, 0, 0, 0);
        end
      end

      // an MRR takes the data bus like a RD
      144: begin
        header("MRR close behind a RD of the other rank", selftest_cfg(), "tRTRS", 1);
        if (plan) begin
          act(0, 0, 0, 0, 1);
          rd(50, 0, 0, 0, 0);
          mr(59, CMD_MRR, 1, 3, 0);
        end
      end
      145: begin
        header("WR close behind an MRR", selftest_cfg(), "tRTW", 1);
        if (plan) begin
          act(0, 1, 0, 0, 1);
          mr(60, CMD_MRR, 0, 3, 0);
          void'(wr(60 + 13, 1, 0, 0, 0));
        end
      end
      146: begin
        header("legal MRR between reads of both ranks", selftest_cfg());
        if (plan) begin
          act(0, 0, 0, 0, 1);
          mr(20, CMD_MRW, 1, 3, 'h3c);
          rd(60, 0, 0, 0, 0);
          mr(70, CMD_MRR, 1, 3, 'h3c);
          rd(80, 0, 0, 0, 1);
        end
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // checks that need the model's state after the stream
  function automatic void after_case(int id);
    tb_burst_t stored;
    longint unsigned busy;
    longint credit;
    case (id)
      73: begin
        if (u_dev.device.sre_credit[0].size() != 7)
          fail("SREs to rank 0", "7", $sformatf("%0d", u_dev.device.sre_credit[0].size()));
        foreach (u_dev.device.sre_credit[0][k])
          if (u_dev.device.sre_credit[0][k] != 0)
            fail($sformatf("credit frozen by the SRE with the boundary in slot %0d", 3 * (k + 1) % 8), "0",
                 $sformatf("%0d", u_dev.device.sre_credit[0][k]));
      end
      74: begin
        // each SRE shows the credit left by the previous exit, before SRX raises a negative one to zero
        foreach (u_dev.device.sre_credit[0][k])
          if (u_dev.device.sre_credit[0][k] != 0)
            fail($sformatf("credit at SRE %0d, after an SRX with the boundary in slot %0d", k + 1, 3 * k % 8), "0",
                 $sformatf("%0d", u_dev.device.sre_credit[0][k]));
        credit = u_dev.device.worst_credit(0, probe_ck);
        if (credit != 0) fail("rank 0 credit after seven SRX cycles holding a boundary", "0", $sformatf("%0d", credit));
      end
      111: begin
        u_dev.backdoor_read(1, 6, 0, 60, 4, stored);
        if (stored !== stream.expect_memory[burst_key(1, 6, 0, 4)])
          fail("backdoor read of a stuck burst", $sformatf(
               "%h", stream.expect_memory[burst_key(1, 6, 0, 4)]), $sformatf("%h", stored));
        u_dev.clear_faults();
      end
      116: begin
        busy = u_dev.stat_rd_phases + u_dev.stat_wr_phases;
        if (u_dev.stat_cmd_count[CMD_ACT] != 1 || u_dev.stat_cmd_count[CMD_RD] != 2 ||
            u_dev.stat_cmd_count[CMD_WR] != 1)
          fail("command counts", "1 ACT, 2 RD, 1 WR", $sformatf(
               "%0d ACT, %0d RD, %0d WR",
               u_dev.stat_cmd_count[CMD_ACT],
               u_dev.stat_cmd_count[CMD_RD],
               u_dev.stat_cmd_count[CMD_WR]
               ));
        if (busy != 24) fail("busy data phases", "24", $sformatf("%0d", busy));
        if (u_dev.stat_total_phases == 0 || u_dev.stat_total_phases % 8 != 0)
          fail("total phases", "a nonzero multiple of 8", $sformatf("%0d", u_dev.stat_total_phases
               ));
        if (u_dev.stat_max_row_acts != 1)
          fail("largest row count", "1", $sformatf("%0d", u_dev.stat_max_row_acts));
      end
      default: ;
    endcase
  endfunction

  function automatic void perform(action_t a);
    case (a.kind)
      ACTION_FLIP: u_dev.inject_flip(a.rank, a.bg, a.ba, a.row, a.col, a.value);
      ACTION_FAIL: u_dev.fail_device(a.rank, a.bg, a.value);
      // bursts collide only when a CAS spacing rule breaks too, so timing is off to isolate the data check
      ACTION_TIMING_OFF: u_dev.check_enable(1'b0, 1'b1, 1'b1);
      // the refresh family is turned off where a case must break a timing rule that only a missing
      // refresh could otherwise break
      ACTION_REFRESH_OFF: u_dev.check_enable(1'b1, 1'b0, 1'b1);
      default: ;
    endcase
  endfunction

  // case control

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until(longint ck);
    while (8 * u_dev.cycle <= ck) @(negedge clk);
  endtask

  // reset, power-up handshake and, unless the case says otherwise, ZQ calibration of both ranks
  task automatic begin_case();
    cfg = case_cfg;
    stream.clear();
    stream.cfg = case_cfg;
    seen_phase.delete();
    rst_n = 1'b0;
    dfi_reset_n = 1'b0;
    dfi_init_start = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(4);
    dfi_reset_n = 1'b1;
    wait_cycles(2);
    dfi_init_start = 1'b1;
    while (!dfi_init_complete) @(negedge clk);
    dfi_init_start = 1'b0;
    wait_cycles(2);
    start_violations = violations;
    start_rule_count = (case_rule == "") ? 0 : u_dev.get_rule_count(case_rule);
    stream.base = 8 * (u_dev.cycle + 2);
    latch_ck = NEVER;
    if (case_calibrate) begin
      mpc(0, 0, MPC_ZQCAL_START);
      mpc(1, 1, MPC_ZQCAL_START);
      mpc(longint'(cfg.timing.zqcal) + 8, 0, MPC_ZQCAL_LATCH);
      mpc(longint'(cfg.timing.zqcal) + 9, 1, MPC_ZQCAL_LATCH);
      latch_ck = stream.base + longint'(cfg.timing.zqcal) + 8;
      stream.base += longint'(cfg.timing.zqcal) + longint'(cfg.timing.zqlat) + 16;
      stream.base = (stream.base + 7) / 8 * 8;
    end
  endtask

  task automatic run_actions();
    while (stream.actions.size() > 0) begin
      action_t a;
      a = stream.actions.pop_front();
      wait_until(a.ck);
      if (a.kind == ACTION_RESET) begin
        rst_n = 1'b0;
        dfi_reset_n = 1'b0;
        wait_cycles(2);
        rst_n = 1'b1;
      end else begin
        perform(a);
      end
    end
  endtask

  // run the stream to its end, then compare read data and violations
  task automatic end_case();
    longint stop;
    longint first;
    int unsigned total;
    int unsigned seen_rule;
    tb_burst_t mask;
    stop = stream.base;
    if (stream.plan_cmd.num() > 0) void'(stream.plan_cmd.last(stop));
    stop += longint'(cfg.timing.cl) + longint'(cfg.timing.phy_rdlat) + 16;
    foreach (stream.expect_read[s]) if (s + 8 > stop) stop = s + 8;
    wait_until(stop + 8 * SETTLE);

    foreach (stream.expect_read[s]) begin
      mask = stream.expect_mask[s];
      for (int j = 0; j < 8; j++) begin
        if (!seen_phase.exists(s + longint'(j)))
          fail($sformatf("read phase %0d of burst at nCK %0d", j, s), "valid", "missing");
        else if ((seen_phase[s+longint'(j)] & mask[j*PHASE_DATA_W+:PHASE_DATA_W]) !==
                 (stream.expect_read[s][j*PHASE_DATA_W+:PHASE_DATA_W] & mask[j*PHASE_DATA_W+:PHASE_DATA_W]))
          fail($sformatf("read phase %0d of burst at nCK %0d", j, s), $sformatf(
               "%h", stream.expect_read[s][j*PHASE_DATA_W+:PHASE_DATA_W]), $sformatf(
               "%h", seen_phase[s+longint'(j)]));
        seen_phase.delete(s + longint'(j));
      end
    end
    foreach (stream.ignore_read[s]) for (int j = 0; j < 8; j++) seen_phase.delete(s + longint'(j));
    if (seen_phase.first(first) != 0)
      fail("read data", "no phase outside the expected bursts", $sformatf(
           "valid phase at nCK %0d", first));

    total = violations - start_violations;
    if (case_rule == "") begin
      if (total != 0) fail("violations", "none", $sformatf("%0d, last %s", total, u_dev.last_rule));
    end else begin
      seen_rule = u_dev.get_rule_count(case_rule) - start_rule_count;
      if (seen_rule != case_count || total != case_count)
        fail("violations", $sformatf("%0d of %s", case_count, case_rule), $sformatf(
             "%0d of %s, %0d in all, last %s", seen_rule, case_rule, total, u_dev.last_rule));
    end
    cases_passed++;
  endtask

  task automatic check_timing_sets();
    qs_timing_cfg_t sets[7];
    sets[0] = tb_perf_timing();
    sets[1] = tb_stress_small_rtp_rcd();
    sets[2] = tb_stress_ccd8();
    sets[3] = tb_stress_tight_rc();
    sets[4] = tb_stress_short_refi();
    sets[5] = tb_stress_faw();
    sets[6] = tb_stress_turnaround();
    foreach (sets[i]) begin
      case_name = $sformatf("timing set %0d", i);
      if (!tb_timing_ok(sets[i])) fail("start-time checks", "pass", "fail");
      if (int'(sets[i].ras) + int'(sets[i].rp) > int'(sets[i].rc))
        fail("tRAS + tRP", "within tRC", "larger");
      if (int'(sets[i].ccd_s) < 8 || int'(sets[i].ccd_l) < 8)
        fail("tCCD", "a whole burst or more", "less");
    end
  endtask

  initial begin
    int only;
    rst_n = 1'b0;
    dfi_reset_n = 1'b0;
    dfi_init_start = 1'b0;
    cases_passed = 0;
    cfg = selftest_cfg();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%d", only)) only = -1;
    void'($urandom(seed));
    u_dev.expect_violations();

    check_timing_sets();
    for (int id = 0; id < 160; id++) begin
      bit known;
      if (only >= 0 && id != only) continue;

      // the first pass reads the case header, the second lays out its stream after the reset
      known = 1'b1;
      for (int pass = 0; pass < 2 && known; pass++) begin
        if (pass == 1) begin_case();
        known = describe(id, pass == 1);
      end
      if (!known) continue;
      if (stream.error != "") fail("stream", "one command per slot", stream.error);
      run_actions();
      end_case();
      after_case(id);
      u_dev.check_enable(1'b1, 1'b1, 1'b1);
    end

    $display("%0d cases passed, %0d violations raised on purpose", cases_passed, violations);
    $display("TEST PASSED");
    $finish;
  end

  /* verilator lint_on BLKSEQ */

endmodule

/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
