package qs_tb_pkg;
  import qs_pkg::*;

  // what the device model needs to know of the programmed configuration
  typedef struct packed {
    logic           rank2;
    qs_density_e    density;
    qs_ref_mode_e   ref_mode;
    qs_timing_cfg_t timing;
    logic [3:0]     postpone_max;
    logic [3:0]     pullin_max;
    logic [9:0]     raaimt;
    logic [9:0]     raammt;
    logic [9:0]     raa_ref_dec;
    logic [15:0]    row_threshold;
  } tb_dram_cfg_t;

  // performance timing set of the design description, 2 ranks of 16 Gb x4
  function automatic qs_timing_cfg_t tb_perf_timing();
    qs_timing_cfg_t t;
    t = '0;
    t.cl = 48;
    t.cwl = 46;
    t.rcd = 47;
    t.rp = 47;
    t.ras = 93;
    t.rc = 140;
    t.rrd_s = 8;
    t.rrd_l = 15;
    t.faw = 32;
    t.ccd_s = 8;
    t.ccd_l = 15;
    t.ccd_l_wr = 58;
    t.wtr_s = 8;
    t.wtr_l = 29;
    t.rtp = 22;
    t.wr = 87;
    t.rfc1 = 850;
    t.rfc2 = 461;
    t.rfcsb = 375;
    t.refi1 = 11232;
    t.refi2 = 5616;
    t.rtw = 14;
    t.rtrs = 2;
    t.mrd = 34;
    t.mrr = 34;
    t.refsbrd = 87;
    t.rfmab = 850;
    t.rfmsb = 375;
    t.xs = 870;
    t.xp = 22;
    t.pd = 22;
    t.zqcal = 2880;
    t.zqlat = 87;
    t.phy_wrlat = 8;
    t.phy_rdlat = 16;
    return t;
  endfunction

  // stress sets, each moving one family of constraints away from the performance set

  function automatic qs_timing_cfg_t tb_stress_small_rtp_rcd();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.rcd = 8;
    t.rtp = 2;
    return t;
  endfunction

  function automatic qs_timing_cfg_t tb_stress_ccd8();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.ccd_l = 8;
    t.ccd_l_wr = 16;
    return t;
  endfunction

  // tRC of two controller cycles, so a bank can be activated every other cycle
  function automatic qs_timing_cfg_t tb_stress_tight_rc();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.rcd = 4;
    t.ras = 7;
    t.rp = 9;
    t.rc = 16;
    t.rtp = 2;
    t.wr = 4;
    return t;
  endfunction

  function automatic qs_timing_cfg_t tb_stress_short_refi();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.refi1 = 640;
    t.refi2 = 320;
    t.xs = 192;
    t.rfc1 = 160;
    t.rfc2 = 96;
    t.rfcsb = 64;
    t.refsbrd = 16;
    t.rfmab = 160;
    t.rfmsb = 64;
    return t;
  endfunction

  function automatic qs_timing_cfg_t tb_stress_faw();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.faw = 128;
    return t;
  endfunction

  function automatic qs_timing_cfg_t tb_stress_turnaround();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.rtw = 40;
    t.wtr_s = 32;
    t.wtr_l = 64;
    t.rtrs = 8;
    return t;
  endfunction

  // the controller's own start-time checks on a timing set, which read only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit tb_timing_ok(qs_timing_cfg_t t);
    if (int'(t.cwl) + int'(t.phy_wrlat) < 32) return 1'b0;
    if (t.rcd == 0 || t.rp == 0 || t.ras == 0 || t.rc == 0) return 1'b0;
    if (t.rp <= 8) return 1'b0;
    if (t.ccd_s == 0 || t.ccd_l == 0 || t.rfc1 == 0 || t.refi1 == 0) return 1'b0;
    if (t.rtrs > 8) return 1'b0;
    if (t.rrd_l < t.rrd_s || t.ccd_l < t.ccd_s || t.wtr_l < t.wtr_s) return 1'b0;
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // register defaults for everything but the timing
  function automatic tb_dram_cfg_t tb_default_dram_cfg(qs_timing_cfg_t timing);
    tb_dram_cfg_t c;
    c = '0;
    c.rank2 = 1'b1;
    c.density = DENS_16GB;
    c.ref_mode = REF_1X_AB;
    c.timing = timing;
    c.postpone_max = 4'd4;
    c.pullin_max = 4'd4;
    c.raaimt = 10'h020;
    c.raammt = 10'h060;
    c.raa_ref_dec = 10'h020;
    c.row_threshold = 16'h0400;
    return c;
  endfunction

  // RAA count of one bank across an RFM that covered it
  typedef struct packed {
    longint      ck;
    int unsigned bank;
    int unsigned count_in;
    int unsigned count_out;
  } tb_rfm_entry_t;

  // one stored burst: sixteen 40-bit beats, beat b at bits 40b+39:40b
  typedef logic [BURST_BEATS*BEAT_W-1:0] tb_burst_t;

  // device d drives the nibble at bit 4d of every beat, CB included
  function automatic int unsigned tb_dev_bit(int unsigned beat, int unsigned dev,
                                             int unsigned nibble_bit);
    return beat * BEAT_W + dev * 4 + nibble_bit;
  endfunction

  // device and PHY model of one subchannel, wrapped by the tb_ddr5_subch module. It sits in this
  // package so that every testbench compiling the package has it.
  /* verilator lint_off DECLFILENAME */
  // api arguments are plain ints narrowed to the field widths on use
  /* verilator lint_off UNUSEDSIGNAL */
  class tb_ddr5_device;

    localparam longint NEVER = -(64'sd1 <<< 40);
    localparam int unsigned INIT_DELAY = 4;
    localparam int unsigned NUM_BG_TOTAL = NUM_RANKS * NUM_BG;

    typedef logic [RANK_W+BG_W+BA_W+ROW_W+COL_W-1:0] burst_key_t;

    typedef struct packed {
      qs_dfi_cmd_t cmd;
      longint      ck;
    } event_t;

    typedef struct {
      burst_key_t key;
      tb_burst_t  data;
      logic [7:0] got;
      bit         missing_flagged;
      event_t     source;
    } wr_burst_t;

    typedef struct {
      burst_key_t key;
      tb_burst_t  data;
      bit         deferred;
      bit         is_mrr;
      int         rank;
    } rd_burst_t;

    // inputs and outputs of the current cycle
    tb_dram_cfg_t cfg;
    int unsigned sc_id;
    int unsigned violations;
    bit violations_expected;
    bit init_complete;
    bit ready;
    qs_dfi_cmd_t [NUM_SLOTS-1:0] cmd_in;
    logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] wrdata;
    logic [NUM_SLOTS-1:0] wrdata_en;
    logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] rddata;
    logic [NUM_SLOTS-1:0] rddata_valid;

    // rule families
    bit check_timing;
    bit check_refresh;
    bit check_hammer;

    // violation bookkeeping
    int unsigned rule_count[string];
    string last_rule;

    // statistics, cleared by stats_clear()
    longint unsigned stat_cmd_count[32];
    longint unsigned stat_rd_phases;
    longint unsigned stat_wr_phases;
    longint unsigned stat_total_phases;
    longint unsigned stat_refab_count[NUM_RANKS];
    longint unsigned stat_refsb_count[NUM_RANKS];
    longint unsigned stat_rfm_count[NUM_RANKS];
    int unsigned stat_max_row_acts;
    int unsigned stat_max_raa;
    longint unsigned stat_rfm_above_imt;
    longint unsigned stat_rfm_at_mmt;
    longint stat_max_credit;
    longint stat_min_credit;

    // RAA counts across every RFM, kept only while rfm_log_on is set
    bit rfm_log_on;
    tb_rfm_entry_t rfm_log[$];

    longint cycle;
    int unsigned init_countdown;
    bit reset_seen_high;
    bit second_slot_pending;
    event_t second_slot_owner;
    bit extra_run;

    // bank state
    bit bank_open[NUM_BANKS];
    int unsigned bank_row[NUM_BANKS];
    event_t bank_act[NUM_BANKS];
    event_t bank_pre[NUM_BANKS];
    event_t bank_rd[NUM_BANKS];
    event_t bank_wr[NUM_BANKS];
    int unsigned bank_raa[NUM_BANKS];
    int unsigned sweep_row[NUM_BANKS];

    // activations of a row since each neighbour was last refreshed
    int unsigned acts_since_lower[NUM_BANKS][int unsigned];
    int unsigned acts_since_upper[NUM_BANKS][int unsigned];

    // bank-group and rank history
    event_t group_act[NUM_BG_TOTAL];
    event_t group_rd[NUM_BG_TOTAL];
    event_t group_wr[NUM_BG_TOTAL];
    event_t faw_window[NUM_RANKS][4];
    event_t rank_rd[NUM_RANKS];
    event_t rank_wr[NUM_RANKS];
    event_t rank_act[NUM_RANKS];
    event_t rank_pre[NUM_RANKS];
    event_t rank_sb_maint[NUM_RANKS];
    event_t rank_refab[NUM_RANKS];
    event_t rank_rfmab[NUM_RANKS];
    event_t rank_mrw[NUM_RANKS];
    event_t rank_mrr[NUM_RANKS];
    event_t rank_zq_start[NUM_RANKS];
    event_t rank_zq_latch[NUM_RANKS];
    event_t rank_pde[NUM_RANKS];
    event_t rank_pdx[NUM_RANKS];
    event_t rank_sre[NUM_RANKS];
    event_t rank_srx[NUM_RANKS];
    event_t rank_refsb[NUM_RANKS][NUM_BA];
    event_t rank_rfmsb[NUM_RANKS][NUM_BA];
    bit rank_power_down[NUM_RANKS];
    bit rank_self_refresh[NUM_RANKS];
    logic [MR_DATA_W-1:0] mode_reg[NUM_RANKS][256];

    // refresh credit
    longint refresh_origin[NUM_RANKS];
    longint refresh_done[NUM_RANKS][NUM_BA];
    bit refresh_over[NUM_RANKS];
    bit refresh_after_srx[NUM_RANKS];
    longint refresh_frozen[NUM_RANKS][NUM_BA];

    // worst credit of the rank at each SRE, read by the tests
    longint sre_credit[NUM_RANKS][$];

    // contents and faults
    tb_burst_t memory[burst_key_t];
    tb_burst_t flip_mask[burst_key_t];
    tb_burst_t stuck_mask[burst_key_t];
    tb_burst_t stuck_value[burst_key_t];
    int fail_mode[NUM_RANKS][NUM_DEV];
    longint fail_from[NUM_RANKS][NUM_DEV];

    // data in flight
    longint wr_expect[longint];
    wr_burst_t wr_pending[longint];
    int unsigned wr_pending_keys[burst_key_t];
    longint rd_phase_start[longint];
    rd_burst_t rd_pending[longint];

    // helpers

    function int bank_of(int rank, int bg, int ba);
      return (rank * NUM_BG + bg) * NUM_BA + ba;
    endfunction

    function int group_of(int rank, int bg);
      return rank * NUM_BG + bg;
    endfunction

    function burst_key_t key_of(int rank, int bg, int ba, int row, int col);
      return {rank[RANK_W-1:0], bg[BG_W-1:0], ba[BA_W-1:0], row[ROW_W-1:0], col[COL_W-1:0]};
    endfunction

    function int unsigned num_rows();
      return 32'd1 << qs_row_bits(cfg.density);
    endfunction

    function int unsigned num_ba();
      return 32'd1 << qs_ba_bits(cfg.density);
    endfunction

    function bit two_slot(qs_cmd_e c);
      return c inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MRW, CMD_MRR};
    endfunction

    function string cmd_text(qs_dfi_cmd_t c);
      string name;
      name = c.cmd.name();
      if (name == "") name = $sformatf("CMD%0d", c.cmd);
      else name = name.substr(4, name.len() - 1);
      if (c.cmd inside {CMD_RD, CMD_WR} && c.ap) name = {name, "A"};
      case (c.cmd)
        CMD_ACT: return $sformatf("ACT r%0d bg%0d ba%0d row 0x%0h", c.rank, c.bg, c.ba, c.row);
        CMD_RD, CMD_WR:
        return $sformatf("%s r%0d bg%0d ba%0d col %0d", name, c.rank, c.bg, c.ba, c.col);
        CMD_PRE, CMD_REFSB, CMD_RFMSB, CMD_PRESB:
        return $sformatf("%s r%0d bg%0d ba%0d", name, c.rank, c.bg, c.ba);
        CMD_MRW, CMD_MRR:
        return $sformatf("%s r%0d mr%0d 0x%02h", name, c.rank, c.mr_addr, c.mr_data);
        CMD_MPC: return $sformatf("MPC r%0d op 0x%02h", c.rank, c.mpc_op);
        default: return $sformatf("%s r%0d", name, c.rank);
      endcase
    endfunction

    function void flag(string rule, qs_dfi_cmd_t c, longint t, event_t earlier);
      string text;
      if (earlier.ck == NEVER) text = "";
      else text = $sformatf(", after %s at nCK %0d", cmd_text(earlier.cmd), earlier.ck);
      violations++;
      if (rule_count.exists(rule)) rule_count[rule]++;
      else rule_count[rule] = 1;
      last_rule = rule;
      // a testbench that breaks the rules on purpose counts the flags itself, and %Error fails any run
      if (violations_expected)
        $display("VIOLATION sc%0d cycle %0d nCK %0d: %s broken by %s%s", sc_id, t / 8, t, rule, cmd_text(c), text);
      else
        $error("sc%0d cycle %0d nCK %0d: %s broken by %s%s", sc_id, t / 8, t, rule, cmd_text(c), text);
    endfunction

    function event_t no_event();
      event_t e;
      e = '0;
      e.ck = NEVER;
      return e;
    endfunction

    function event_t make_event(qs_dfi_cmd_t c, longint t);
      event_t e;
      e.cmd = c;
      e.ck  = t;
      return e;
    endfunction

    // flags rule when c at t comes less than gap nCK after earlier
    function void need_gap(bit enabled, string rule, qs_dfi_cmd_t c, longint t, event_t earlier,
                           longint gap);
      if (!enabled || earlier.ck == NEVER) return;
      if (t - earlier.ck < gap) flag(rule, c, t, earlier);
    endfunction

    function event_t later_of(event_t a, event_t b);
      return (b.ck > a.ck) ? b : a;
    endfunction

    function tb_burst_t stored_burst(burst_key_t key);
      tb_burst_t data;
      data = memory.exists(key) ? memory[key] : '0;
      if (flip_mask.exists(key)) data ^= flip_mask[key];
      if (stuck_mask.exists(key))
        data = (data & ~stuck_mask[key]) | (stuck_value[key] & stuck_mask[key]);
      return data;
    endfunction

    // earliest time a PRE to bank b would be legal
    function longint earliest_pre(int b);
      longint at;
      at = bank_act[b].ck + longint'(cfg.timing.ras);
      if (bank_rd[b].ck >= bank_act[b].ck && bank_rd[b].ck + longint'(cfg.timing.rtp) > at)
        at = bank_rd[b].ck + longint'(cfg.timing.rtp);
      if (bank_wr[b].ck >= bank_act[b].ck &&
          bank_wr[b].ck + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wr) > at)
        at = bank_wr[b].ck + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wr);
      return at;
    endfunction

    // state reset, also taken when the DRAM reset is asserted because the DRAM loses its contents
    function void clear_device();
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_open[b] = 1'b0;
        bank_row[b]  = 0;
        bank_act[b]  = no_event();
        bank_pre[b]  = no_event();
        bank_rd[b]   = no_event();
        bank_wr[b]   = no_event();
        bank_raa[b]  = 0;
        sweep_row[b] = 0;
        acts_since_lower[b].delete();
        acts_since_upper[b].delete();
      end
      for (int g = 0; g < NUM_BG_TOTAL; g++) begin
        group_act[g] = no_event();
        group_rd[g]  = no_event();
        group_wr[g]  = no_event();
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int i = 0; i < 4; i++) faw_window[r][i] = no_event();
        rank_rd[r] = no_event();
        rank_wr[r] = no_event();
        rank_act[r] = no_event();
        rank_pre[r] = no_event();
        rank_sb_maint[r] = no_event();
        rank_refab[r] = no_event();
        rank_rfmab[r] = no_event();
        rank_mrw[r] = no_event();
        rank_mrr[r] = no_event();
        rank_zq_start[r] = no_event();
        rank_zq_latch[r] = no_event();
        rank_pde[r] = no_event();
        rank_pdx[r] = no_event();
        rank_sre[r] = no_event();
        rank_srx[r] = no_event();
        for (int i = 0; i < NUM_BA; i++) begin
          rank_refsb[r][i]   = no_event();
          rank_rfmsb[r][i]   = no_event();
          refresh_done[r][i] = 0;
          refresh_frozen[r][i] = 0;
        end
        rank_power_down[r]   = 1'b0;
        rank_self_refresh[r] = 1'b0;
        for (int a = 0; a < 256; a++) mode_reg[r][a] = '0;
        refresh_origin[r] = NEVER;
        refresh_over[r] = 1'b0;
        refresh_after_srx[r] = 1'b0;
        sre_credit[r].delete();
      end
      memory.delete();
      flip_mask.delete();
      rfm_log.delete();
      wr_expect.delete();
      wr_pending.delete();
      wr_pending_keys.delete();
      rd_phase_start.delete();
      rd_pending.delete();
      second_slot_pending = 1'b0;
      extra_run = 1'b0;
    endfunction

    // api for the testbench

    function void check_enable(bit timing, bit refresh, bit hammer);
      check_timing  = timing;
      check_refresh = refresh;
      check_hammer  = hammer;
    endfunction

    function void inject_flip(int rank, int bg, int ba, int row, int col, int bit_index);
      burst_key_t key;
      tb_burst_t  mask;
      key = key_of(rank, bg, ba, row, col);
      mask = flip_mask.exists(key) ? flip_mask[key] : '0;
      mask[bit_index] = ~mask[bit_index];
      flip_mask[key] = mask;
    endfunction

    function void inject_stuck(int rank, int bg, int ba, int row, int col, int bit_index,
                               bit value);
      burst_key_t key;
      tb_burst_t  mask;
      tb_burst_t  level;
      key = key_of(rank, bg, ba, row, col);
      mask = stuck_mask.exists(key) ? stuck_mask[key] : '0;
      level = stuck_value.exists(key) ? stuck_value[key] : '0;
      mask[bit_index] = 1'b1;
      level[bit_index] = value;
      stuck_mask[key] = mask;
      stuck_value[key] = level;
    endfunction

    function void fail_device(int rank, int dev, int mode);
      fail_mode[rank][dev] = mode;
      fail_from[rank][dev] = NEVER;
    endfunction

    // the device fails from the middle of the next read burst of the rank still to be returned, and
    // the nCK of its first bad phase is returned (NEVER when no such burst is scheduled)
    function longint fail_device_mid_burst(int rank, int dev, int mode);
      longint start;
      start = NEVER;
      foreach (rd_pending[s])
        if (s >= 8 * (cycle + 1) && !rd_pending[s].is_mrr && rd_pending[s].rank == rank &&
            (start == NEVER || s < start))
          start = s;
      if (start == NEVER) return NEVER;
      fail_mode[rank][dev] = mode;
      fail_from[rank][dev] = start + 4;
      return start + 4;
    endfunction

    function void clear_faults();
      flip_mask.delete();
      stuck_mask.delete();
      stuck_value.delete();
      for (int r = 0; r < NUM_RANKS; r++)
      for (int d = 0; d < NUM_DEV; d++) begin
        fail_mode[r][d] = -1;
        fail_from[r][d] = NEVER;
      end
    endfunction

    function void backdoor_write(int rank, int bg, int ba, int row, int col, tb_burst_t burst);
      burst_key_t key;
      key = key_of(rank, bg, ba, row, col);
      memory[key] = burst;
      flip_mask.delete(key);
    endfunction

    // returns the cells as stored, flips and stuck bits included, without device failures
    function void backdoor_read(int rank, int bg, int ba, int row, int col,
                                output tb_burst_t burst);
      burst = stored_burst(key_of(rank, bg, ba, row, col));
    endfunction

    function int unsigned get_rule_count(string rule);
      return rule_count.exists(rule) ? rule_count[rule] : 0;
    endfunction

    function void stats_clear();
      for (int i = 0; i < 32; i++) stat_cmd_count[i] = 0;
      stat_rd_phases = 0;
      stat_wr_phases = 0;
      stat_total_phases = 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        stat_refab_count[r] = 0;
        stat_refsb_count[r] = 0;
        stat_rfm_count[r]   = 0;
      end
      stat_max_row_acts = 0;
      stat_max_raa = 0;
      stat_rfm_above_imt = 0;
      stat_rfm_at_mmt = 0;
      stat_max_credit = -(64'sd1 <<< 40);
      stat_min_credit = 64'sd1 <<< 40;
    endfunction

    function int unsigned get_raa(int rank, int bg, int ba);
      return bank_raa[bank_of(rank, bg, ba)];
    endfunction

    // refresh credit and row sweep

    function longint refresh_interval();
      return (cfg.ref_mode == REF_1X_AB) ? longint'(cfg.timing.refi1) : longint'(cfg.timing.refi2);
    endfunction

    // boundaries on CK 8T + k * tREFI for every rank, self-refresh included
    function longint intervals_at(int r, longint t);
      longint elapsed;
      if (refresh_interval() == 0) return 0;
      elapsed = t - refresh_origin[r];
      if (elapsed < 0) return 0;
      return elapsed / refresh_interval();
    endfunction

    // The refresh rules of every mode sit in the next three functions. The credit is kept per rank and
    // bank index; a REFab counts for every index, a REFsb for its own index only. In the 1x and 2x REFab
    // modes every index therefore holds the same credit, the rank's.
    function bit refresh_covers(qs_dfi_cmd_t c, int i);
      return (c.cmd == CMD_REFAB) || (c.cmd == CMD_REFSB && int'(c.ba) == i);
    endfunction

    // the credit is frozen from SRE to SRX, and SRX moves refresh_done so that it resumes at max(credit, 0)
    function longint refresh_credit(int r, int i, longint t);
      if (rank_self_refresh[r]) return refresh_frozen[r][i];
      return intervals_at(r, t) - refresh_done[r][i];
    endfunction

    // rows of every covered bank refreshed by one REFab or REFsb, the same in every mode
    function int unsigned rows_per_refresh();
      return num_rows() / 8192;
    endfunction

    function longint worst_credit(int r, longint t);
      longint credit;
      longint worst;
      worst = -(64'sd1 <<< 40);
      for (int i = 0; i < int'(num_ba()); i++) begin
        credit = refresh_credit(r, i, t);
        if (credit > worst) worst = credit;
      end
      return worst;
    endfunction

    // the victim rows refreshed lose the disturbance counted against them
    function void refresh_rows(int b, int unsigned count);
      int unsigned row;
      for (int unsigned i = 0; i < count; i++) begin
        row = (sweep_row[b] + i) % num_rows();
        if (row > 0) acts_since_upper[b].delete(row - 1);
        if (row + 1 < num_rows()) acts_since_lower[b].delete(row + 1);
      end
      sweep_row[b] = (sweep_row[b] + count) % num_rows();
    endfunction

    function void raa_decrease(int b, int unsigned amount);
      bank_raa[b] = (bank_raa[b] > amount) ? bank_raa[b] - amount : 0;
    endfunction

    function void count_activation(qs_dfi_cmd_t c, longint t, int b, int unsigned row);
      int unsigned lower;
      int unsigned upper;
      int unsigned worst;
      lower = 0;
      upper = 0;
      if (row > 0) begin
        lower = acts_since_lower[b].exists(row) ? acts_since_lower[b][row] + 1 : 1;
        acts_since_lower[b][row] = lower;
      end
      if (row + 1 < num_rows()) begin
        upper = acts_since_upper[b].exists(row) ? acts_since_upper[b][row] + 1 : 1;
        acts_since_upper[b][row] = upper;
      end
      worst = (lower > upper) ? lower : upper;
      if (worst > stat_max_row_acts) stat_max_row_acts = worst;
      if (check_hammer && cfg.row_threshold != 0 && worst == int'(cfg.row_threshold) + 1)
        flag("row_threshold", c, t, bank_pre[b]);

      if (check_hammer && cfg.raammt != 0 && bank_raa[b] + 1 > int'(cfg.raammt))
        flag("RAAMMT", c, t, bank_act[b]);
      bank_raa[b]++;
      if (bank_raa[b] > stat_max_raa) stat_max_raa = bank_raa[b];
    endfunction

    // rules shared by every command to a rank

    function void check_rank_rules(qs_dfi_cmd_t c, longint t, int r, logic [NUM_BA-1:0] covered);
      bit exit_cmd;
      need_gap(check_timing, (cfg.ref_mode == REF_1X_AB) ? "tRFC1" : "tRFC2", c, t, rank_refab[r],
               (cfg.ref_mode == REF_1X_AB) ? longint'(cfg.timing.rfc1) : longint'(cfg.timing.rfc2));
      need_gap(check_timing, "tRFMab", c, t, rank_rfmab[r], longint'(cfg.timing.rfmab));
      for (int i = 0; i < NUM_BA; i++)
      if (covered[i])
        need_gap(check_timing, "tRFMsb", c, t, rank_rfmsb[r][i], longint'(cfg.timing.rfmsb));
      need_gap(check_timing, "tMRD", c, t, rank_mrw[r], longint'(cfg.timing.mrd));
      need_gap(check_timing, "tMRR", c, t, rank_mrr[r], longint'(cfg.timing.mrr));
      need_gap(check_timing, "tZQLAT", c, t, rank_zq_latch[r], longint'(cfg.timing.zqlat));
      need_gap(check_timing, "tXP", c, t, rank_pdx[r], longint'(cfg.timing.xp));
      need_gap(check_timing, "tXS", c, t, rank_srx[r], longint'(cfg.timing.xs));

      exit_cmd = (c.cmd == CMD_PDX) || (c.cmd == CMD_SRX);
      if (check_timing && rank_power_down[r] && c.cmd != CMD_PDX)
        flag("power_state", c, t, rank_pde[r]);
      else if (check_timing && rank_self_refresh[r] && c.cmd != CMD_SRX)
        flag("power_state", c, t, rank_sre[r]);
      else if (check_timing && exit_cmd && !rank_power_down[r] && !rank_self_refresh[r])
        flag("power_state", c, t, no_event());
    endfunction

    // a precharge of one bank, explicit or as part of PREab and PREsb
    function void precharge_bank(qs_dfi_cmd_t c, longint t, int b);
      if (!bank_open[b]) return;
      need_gap(check_timing, "tRAS", c, t, bank_act[b], longint'(cfg.timing.ras));
      if (bank_rd[b].ck >= bank_act[b].ck)
        need_gap(check_timing, "tRTP", c, t, bank_rd[b], longint'(cfg.timing.rtp));
      if (bank_wr[b].ck >= bank_act[b].ck)
        need_gap(check_timing, "tWR", c, t, bank_wr[b],
                 longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wr));
      bank_open[b] = 1'b0;
      bank_pre[b]  = make_event(c, t);
    endfunction

    // every covered bank closed, and closed for tRP
    function void need_precharged(qs_dfi_cmd_t c, longint t, int r, logic [NUM_BA-1:0] covered);
      int b;
      for (int g = 0; g < NUM_BG; g++) begin
        for (int i = 0; i < NUM_BA; i++) begin
          if (!covered[i]) continue;
          b = bank_of(r, g, i);
          if (check_timing && bank_open[b]) flag("bank_state", c, t, bank_act[b]);
          else need_gap(check_timing, "tRP", c, t, bank_pre[b], longint'(cfg.timing.rp));
        end
      end
    endfunction

    // commands

    function void do_act(qs_dfi_cmd_t c, longint t);
      int r;
      int b;
      int g;
      r = int'(c.rank);
      b = bank_of(r, int'(c.bg), int'(c.ba));
      g = group_of(r, int'(c.bg));
      check_rank_rules(c, t, r, NUM_BA'(1) << c.ba);

      if (check_timing && bank_open[b]) flag("bank_state", c, t, bank_act[b]);
      else need_gap(check_timing, "tRP", c, t, bank_pre[b], longint'(cfg.timing.rp));
      need_gap(check_timing, "tRC", c, t, bank_act[b], longint'(cfg.timing.rc));
      need_gap(check_timing, "tRRD_L", c, t, group_act[g], longint'(cfg.timing.rrd_l));
      for (int o = 0; o < NUM_BG; o++)
      if (o != int'(c.bg))
        need_gap(check_timing, "tRRD_S", c, t, group_act[group_of(r, o)],
                 longint'(cfg.timing.rrd_s));
      need_gap(check_timing, "tFAW", c, t, faw_window[r][0], longint'(cfg.timing.faw));
      for (int i = 0; i < NUM_BA; i++) begin
        if (i == int'(c.ba))
          need_gap(check_timing, "tRFCsb", c, t, rank_refsb[r][i], longint'(cfg.timing.rfcsb));
        else
          need_gap(check_timing, "tREFSBRD", c, t, rank_refsb[r][i], longint'(cfg.timing.refsbrd));
      end

      count_activation(c, t, b, int'(c.row) % num_rows());

      bank_open[b] = 1'b1;
      bank_row[b]  = int'(c.row) % num_rows();
      bank_act[b]  = make_event(c, t);
      group_act[g] = bank_act[b];
      rank_act[r]  = bank_act[b];
      for (int i = 0; i < 3; i++) faw_window[r][i] = faw_window[r][i+1];
      faw_window[r][3] = bank_act[b];
    endfunction

    function void do_cas(qs_dfi_cmd_t c, longint t);
      int r;
      int b;
      int g;
      bit is_rd;
      longint start;
      longint wr_gap;
      event_t self;
      burst_key_t key;
      rd_burst_t rd;
      wr_burst_t wr;
      r = int'(c.rank);
      b = bank_of(r, int'(c.bg), int'(c.ba));
      g = group_of(r, int'(c.bg));
      is_rd = (c.cmd == CMD_RD);
      self = make_event(c, t);
      check_rank_rules(c, t, r, NUM_BA'(1) << c.ba);

      if (check_timing && !bank_open[b]) flag("bank_state", c, t, bank_pre[b]);
      need_gap(check_timing, "tRCD", c, t, bank_act[b], longint'(cfg.timing.rcd));

      // same direction
      if (is_rd) begin
        need_gap(check_timing, "tCCD_L", c, t, group_rd[g], longint'(cfg.timing.ccd_l));
        for (int o = 0; o < NUM_BG; o++)
        if (o != int'(c.bg))
          need_gap(check_timing, "tCCD_S", c, t, group_rd[group_of(r, o)],
                   longint'(cfg.timing.ccd_s));
        need_gap(check_timing, "tRTRS", c, t, rank_rd[1-r], 8 + longint'(cfg.timing.rtrs));
      end else begin
        // tCCD_L_WR governs write pairs in one group, unless tCCD_L is the larger
        if (cfg.timing.ccd_l_wr >= cfg.timing.ccd_l)
          need_gap(check_timing, "tCCD_L_WR", c, t, group_wr[g], longint'(cfg.timing.ccd_l_wr));
        else need_gap(check_timing, "tCCD_L", c, t, group_wr[g], longint'(cfg.timing.ccd_l));
        for (int o = 0; o < NUM_BG; o++)
        if (o != int'(c.bg))
          need_gap(check_timing, "tCCD_S", c, t, group_wr[group_of(r, o)],
                   longint'(cfg.timing.ccd_s));
        need_gap(check_timing, "tRTRS", c, t, rank_wr[1-r], 8 + longint'(cfg.timing.rtrs));
      end

      // turnarounds
      if (is_rd) begin
        wr_gap = longint'(cfg.timing.cwl) + 8;
        need_gap(check_timing, "tWTR_L", c, t, group_wr[g], wr_gap + longint'(cfg.timing.wtr_l));
        for (int o = 0; o < NUM_BG; o++)
        if (o != int'(c.bg))
          need_gap(check_timing, "tWTR_S", c, t, group_wr[group_of(r, o)],
                   wr_gap + longint'(cfg.timing.wtr_s));
        need_gap(check_timing, "tRTRS", c, t, rank_wr[1-r],
                 wr_gap + longint'(cfg.timing.rtrs) - longint'(cfg.timing.cl));
      end else begin
        need_gap(check_timing, "tRTW", c, t, later_of(rank_rd[0], rank_rd[1]),
                 longint'(cfg.timing.rtw));
      end

      key = key_of(r, int'(c.bg), int'(c.ba), bank_row[b], int'(c.col));

      if (is_rd) begin
        bank_rd[b] = self;
        group_rd[g] = self;
        rank_rd[r] = self;
        start = t + longint'(cfg.timing.cl) + longint'(cfg.timing.phy_rdlat);
        rd.key = key;
        rd.deferred = wr_pending_keys.exists(key);
        rd.data = rd.deferred ? '0 : stored_burst(key);
        rd.is_mrr = 1'b0;
        rd.rank = r;
        schedule_read(c, t, start, rd);
      end else begin
        bank_wr[b] = self;
        group_wr[g] = self;
        rank_wr[r] = self;
        start = t + longint'(cfg.timing.cwl) + longint'(cfg.timing.phy_wrlat);
        for (int j = 0; j < 8; j++) begin
          if (wr_expect.exists(start + longint'(j))) begin
            flag("wr_data", c, t, wr_pending[wr_expect[start+longint'(j)]].source);
            break;
          end
        end
        for (int j = 0; j < 8; j++) wr_expect[start+longint'(j)] = start;
        wr.key = key;
        wr.data = '0;
        wr.got = '0;
        wr.missing_flagged = 1'b0;
        wr.source = self;
        wr_pending[start] = wr;
        if (wr_pending_keys.exists(key)) wr_pending_keys[key]++;
        else wr_pending_keys[key] = 1;
      end

      // auto-precharge lands at the earliest legal PRE
      if (c.ap && bank_open[b]) begin
        bank_open[b] = 1'b0;
        bank_pre[b]  = make_event(c, earliest_pre(b));
      end
    endfunction

    function void schedule_read(qs_dfi_cmd_t c, longint t, longint start, rd_burst_t rd);
      bit clash;
      if (start < 8 * (cycle + 1)) begin
        flag("rd_latency", c, t, no_event());
        return;
      end
      clash = 1'b0;
      for (int j = 0; j < 8; j++) begin
        if (rd_phase_start.exists(start + longint'(j)) && !clash) begin
          clash = 1'b1;
          flag("rd_data_bus", c, t, no_event());
        end
        rd_phase_start[start+longint'(j)] = start;
      end
      rd_pending[start] = rd;
    endfunction

    function void do_maintenance(qs_dfi_cmd_t c, longint t);
      int r;
      int b;
      logic [NUM_BA-1:0] all_ba;
      logic [NUM_BA-1:0] one_ba;
      rd_burst_t rd;
      longint credit;
      bit pulled_in;
      event_t self;
      r = int'(c.rank);
      all_ba = '1;
      one_ba = NUM_BA'(1) << c.ba;
      self = make_event(c, t);

      case (c.cmd)
        CMD_PRE: begin
          check_rank_rules(c, t, r, one_ba);
          precharge_bank(c, t, bank_of(r, int'(c.bg), int'(c.ba)));
          rank_pre[r] = self;
        end

        CMD_PREAB: begin
          check_rank_rules(c, t, r, all_ba);
          for (int g = 0; g < NUM_BG; g++)
          for (int i = 0; i < NUM_BA; i++) precharge_bank(c, t, bank_of(r, g, i));
          rank_pre[r] = self;
        end

        CMD_PRESB: begin
          check_rank_rules(c, t, r, one_ba);
          for (int g = 0; g < NUM_BG; g++) precharge_bank(c, t, bank_of(r, g, int'(c.ba)));
          rank_pre[r] = self;
        end

        CMD_REFAB, CMD_REFSB: begin
          if (c.cmd == CMD_REFAB) begin
            check_rank_rules(c, t, r, all_ba);
            need_precharged(c, t, r, all_ba);
          end else begin
            check_rank_rules(c, t, r, one_ba);
            if (check_timing && cfg.ref_mode != REF_2X_SB) flag("ref_mode", c, t, no_event());
            need_precharged(c, t, r, one_ba);
            need_gap(check_timing, "tRFCsb", c, t, rank_refsb[r][c.ba], longint'(cfg.timing.rfcsb));
          end

          // refresh credit never falls below -PULLIN_MAX, one cycle of slack at the edge. The REFab
          // that follows SRX does not count.
          if (c.cmd == CMD_REFAB && refresh_after_srx[r]) begin
            refresh_after_srx[r] = 1'b0;
          end else if (refresh_origin[r] != NEVER) begin
            pulled_in = 1'b0;
            for (int i = 0; i < int'(num_ba()); i++) begin
              if (!refresh_covers(c, i)) continue;
              refresh_done[r][i]++;
              credit = refresh_credit(r, i, t + 8);
              if (credit < stat_min_credit) stat_min_credit = credit;
              if (credit < -longint'(cfg.pullin_max)) pulled_in = 1'b1;
            end
            if (check_refresh && pulled_in) flag("refresh_pullin", c, t, no_event());
          end

          for (int g = 0; g < NUM_BG; g++) begin
            for (int i = 0; i < NUM_BA; i++) begin
              if (!refresh_covers(c, i)) continue;
              b = bank_of(r, g, i);
              raa_decrease(b, int'(cfg.raa_ref_dec));
              refresh_rows(b, rows_per_refresh());
            end
          end

          if (c.cmd == CMD_REFAB) begin
            rank_refab[r] = self;
            stat_refab_count[r]++;
          end else begin
            rank_refsb[r][c.ba] = self;
            rank_sb_maint[r] = self;
            stat_refsb_count[r]++;
          end
        end

        CMD_RFMAB, CMD_RFMSB: begin
          bit above_imt;
          bit at_mmt;
          tb_rfm_entry_t entry;
          check_rank_rules(c, t, r, (c.cmd == CMD_RFMAB) ? all_ba : one_ba);
          need_precharged(c, t, r, (c.cmd == CMD_RFMAB) ? all_ba : one_ba);
          above_imt = 1'b0;
          at_mmt = 1'b0;
          for (int g = 0; g < NUM_BG; g++) begin
            for (int i = 0; i < NUM_BA; i++) begin
              if (c.cmd == CMD_RFMSB && i != int'(c.ba)) continue;
              b = bank_of(r, g, i);
              entry.ck = t;
              entry.bank = b;
              entry.count_in = bank_raa[b];
              if (bank_raa[b] > int'(cfg.raaimt)) above_imt = 1'b1;
              if (cfg.raammt != 0 && bank_raa[b] >= int'(cfg.raammt)) at_mmt = 1'b1;
              raa_decrease(b, int'(cfg.raaimt));
              entry.count_out = bank_raa[b];
              if (rfm_log_on) rfm_log.push_back(entry);
              acts_since_lower[b].delete();
              acts_since_upper[b].delete();
            end
          end
          if (above_imt) stat_rfm_above_imt++;
          if (at_mmt) stat_rfm_at_mmt++;
          if (c.cmd == CMD_RFMAB) rank_rfmab[r] = self;
          else begin
            rank_rfmsb[r][c.ba] = self;
            rank_sb_maint[r] = self;
          end
          stat_rfm_count[r]++;
        end

        CMD_MRW: begin
          check_rank_rules(c, t, r, all_ba);
          mode_reg[r][c.mr_addr] = c.mr_data;
          rank_mrw[r] = self;
        end

        // an MRR puts a read burst on the data bus, so the bus rules of a RD apply to it
        CMD_MRR: begin
          check_rank_rules(c, t, r, all_ba);
          need_gap(check_timing, "tRTRS", c, t, rank_rd[1-r], 8 + longint'(cfg.timing.rtrs));
          need_gap(check_timing, "tRTRS", c, t, rank_wr[1-r],
                   longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.rtrs) - longint'(cfg.timing.cl));
          rd.key = '0;
          rd.data = '0;
          rd.data[MR_DATA_W-1:0] = mode_reg[r][c.mr_addr];
          rd.deferred = 1'b0;
          rd.is_mrr = 1'b1;
          rd.rank = r;
          schedule_read(c, t, t + longint'(cfg.timing.cl) + longint'(cfg.timing.phy_rdlat), rd);
          rank_mrr[r] = self;
          rank_rd[r] = self;
        end

        CMD_MPC: begin
          check_rank_rules(c, t, r, all_ba);
          if (c.mpc_op == MPC_ZQCAL_START) begin
            rank_zq_start[r] = self;
          end else if (c.mpc_op == MPC_ZQCAL_LATCH) begin
            if (check_timing && rank_zq_start[r].ck == NEVER) flag("tZQCAL", c, t, no_event());
            else
              need_gap(check_timing, "tZQCAL", c, t, rank_zq_start[r], longint'(cfg.timing.zqcal));
            rank_zq_start[r] = no_event();
            rank_zq_latch[r] = self;

            // the interval timer starts in the DFI cycle of the first latch to the last configured rank
            if (refresh_origin[r] == NEVER && r == (cfg.rank2 ? 1 : 0))
              for (int k = 0; k < NUM_RANKS; k++) refresh_origin[k] = t - t % 8;
          end
        end

        // entry minimums of power-down after the other commands to the rank
        CMD_PDE: begin
          check_rank_rules(c, t, r, all_ba);
          need_gap(check_timing, "tRDPDEN", c, t, rank_rd[r], longint'(cfg.timing.cl) + 9);
          need_gap(check_timing, "tWRPDEN", c, t, rank_wr[r],
                   longint'(cfg.timing.cwl) + 9 + longint'(cfg.timing.wr));
          need_gap(check_timing, "tACTPDEN", c, t, rank_act[r], 9);
          need_gap(check_timing, "tPRPDEN", c, t, rank_pre[r], 9);
          need_gap(check_timing, "tREFPDEN", c, t, rank_sb_maint[r], 9);
          rank_power_down[r] = 1'b1;
          rank_pde[r] = self;
        end

        CMD_PDX: begin
          check_rank_rules(c, t, r, all_ba);
          if (rank_power_down[r])
            need_gap(check_timing, "tPD", c, t, rank_pde[r], longint'(cfg.timing.pd));
          rank_power_down[r] = 1'b0;
          rank_pdx[r] = self;
        end

        // Self-refresh skips the boundaries after CK 8E and up to CK 8X, E and X being the cycles
        // of the SRE and the SRX, whatever slot carries them. Postponed refreshes stay owed across
        // self-refresh, so the upper bound keeps applying to the frozen credit.
        CMD_SRE: begin
          check_rank_rules(c, t, r, all_ba);
          need_precharged(c, t, r, all_ba);
          if (!rank_self_refresh[r]) begin
            for (int i = 0; i < NUM_BA; i++)
              refresh_frozen[r][i] = (refresh_origin[r] == NEVER) ? 0 : refresh_credit(r, i, t - t % 8);
            if (refresh_origin[r] != NEVER) sre_credit[r].push_back(worst_credit(r, t - t % 8));
          end
          rank_self_refresh[r] = 1'b1;
          rank_sre[r] = self;
        end

        CMD_SRX: begin
          check_rank_rules(c, t, r, all_ba);
          if (rank_self_refresh[r]) begin
            for (int i = 0; i < NUM_BA; i++)
              refresh_done[r][i] = intervals_at(r, t - t % 8) -
                                   ((refresh_frozen[r][i] > 0) ? refresh_frozen[r][i] : 0);
            refresh_after_srx[r] = 1'b1;
          end
          rank_self_refresh[r] = 1'b0;
          rank_srx[r] = self;
        end

        default: flag("cmd_code", c, t, no_event());
      endcase
    endfunction

    function void do_command(qs_dfi_cmd_t c, longint t);
      stat_cmd_count[c.cmd]++;
      if (check_timing && c.rank == 1'b1 && !cfg.rank2) begin
        flag("bank_state", c, t, no_event());
        return;
      end
      if (check_refresh && refresh_after_srx[c.rank] && c.cmd != CMD_REFAB)
        flag("srx_refresh", c, t, rank_srx[c.rank]);
      case (c.cmd)
        CMD_ACT: do_act(c, t);
        CMD_RD, CMD_WR: do_cas(c, t);
        default: do_maintenance(c, t);
      endcase
    endfunction

    // one controller cycle

    function void take_write_data();
      longint p;
      longint start;
      int j;
      wr_burst_t wr;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        p = 8 * cycle + longint'(k);
        if (wrdata_en[k]) stat_wr_phases++;
        if (wr_expect.exists(p)) begin
          start = wr_expect[p];
          wr_expect.delete(p);
          wr = wr_pending[start];
          j  = int'(p - start);
          if (wrdata_en[k]) begin
            wr.data[j*PHASE_DATA_W+:PHASE_DATA_W] = wrdata[k];
            wr.got[j] = 1'b1;
          end else if (!wr.missing_flagged) begin
            flag("wr_data", wr.source.cmd, p, wr.source);
            wr.missing_flagged = 1'b1;
          end
          extra_run = 1'b0;
          if (j == 7) begin
            memory[wr.key] = wr.data;
            flip_mask.delete(wr.key);
            if (wr_pending_keys[wr.key] > 1) wr_pending_keys[wr.key]--;
            else wr_pending_keys.delete(wr.key);
            wr_pending.delete(start);
          end else begin
            wr_pending[start] = wr;
          end
        end else if (wrdata_en[k]) begin
          if (!extra_run) begin
            qs_dfi_cmd_t none;
            none = '0;
            flag("wr_data", none, p, no_event());
          end
          extra_run = 1'b1;
        end else begin
          extra_run = 1'b0;
        end
      end
    endfunction

    function void take_commands();
      qs_dfi_cmd_t c;
      longint t;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        c = cmd_in[k];
        t = 8 * cycle + longint'(k);
        if (second_slot_pending) begin
          second_slot_pending = 1'b0;
          if (c.valid) flag("two_slot", c, t, second_slot_owner);
          continue;
        end
        if (!c.valid) continue;
        if (!ready) begin
          flag("init", c, t, no_event());
          continue;
        end
        if (two_slot(c.cmd)) begin
          second_slot_pending = 1'b1;
          second_slot_owner   = make_event(c, t);
        end
        do_command(c, t);
      end
    endfunction

    // refresh credit never exceeds POSTPONE_MAX. The bound is checked one controller cycle late, so a
    // refresh issued in the cycle after an interval edge still counts in time.
    function void check_refresh_credit();
      longint credit;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (refresh_origin[r] == NEVER || (r == 1 && !cfg.rank2)) continue;
        credit = worst_credit(r, 8 * cycle - 1);
        if (credit > stat_max_credit) stat_max_credit = credit;
        if (credit > longint'(cfg.postpone_max)) begin
          if (check_refresh && !refresh_over[r]) begin
            qs_dfi_cmd_t none;
            none = '0;
            none.rank = RANK_W'(r);
            flag("refresh_postpone", none, 8 * cycle - 1, rank_refab[r]);
          end
          refresh_over[r] = 1'b1;
        end else begin
          refresh_over[r] = 1'b0;
        end
      end
    endfunction

    function logic [PHASE_DATA_W-1:0] read_phase(longint p);
      longint start;
      int j;
      rd_burst_t rd;
      tb_burst_t data;
      logic [PHASE_DATA_W-1:0] phase;
      start = rd_phase_start[p];
      rd_phase_start.delete(p);
      rd = rd_pending[start];
      j = int'(p - start);
      data = rd.deferred ? stored_burst(rd.key) : rd.data;
      phase = data[j*PHASE_DATA_W+:PHASE_DATA_W];

      // device failure, applied beat by beat
      if (!rd.is_mrr) begin
        for (int beat = 0; beat < BEATS_PER_PHASE; beat++) begin
          for (int d = 0; d < NUM_DEV; d++) begin
            case ((p >= fail_from[rd.rank][d]) ? fail_mode[rd.rank][d] : -1)
              0: phase[beat*BEAT_W+4*d+:4] = 4'($urandom);
              1: phase[beat*BEAT_W+4*d+:4] = 4'h0;
              2: phase[beat*BEAT_W+4*d+:4] = 4'hf;
              default: ;
            endcase
          end
        end
      end
      if (j == 7) rd_pending.delete(start);
      return phase;
    endfunction

    function new(int unsigned id);
      sc_id = id;
      violations = 0;
      stats_clear();
      clear_faults();
      reset();
    endfunction

    // faults stand for the hardware, so they survive resets
    function void reset();
      cycle = 0;
      rddata = '0;
      rddata_valid = '0;
      init_complete = 1'b0;
      init_countdown = 0;
      reset_seen_high = 1'b0;
      check_enable(1'b1, 1'b1, 1'b1);
      clear_device();
    endfunction

    function void step(tb_dram_cfg_t cfg_now, qs_dfi_cmd_t [NUM_SLOTS-1:0] cmd_now,
                       logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] wrdata_now,
                       logic [NUM_SLOTS-1:0] wrdata_en_now, logic reset_n, logic init_start);
      cfg = cfg_now;
      cmd_in = cmd_now;
      wrdata = wrdata_now;
      wrdata_en = wrdata_en_now;
      ready = init_complete && reset_n;
      stat_total_phases += longint'(NUM_SLOTS);

      // power-up handshake
      if (!reset_n) begin
        if (reset_seen_high) clear_device();
        reset_seen_high = 1'b0;
        init_countdown  = 0;
        init_complete   = 1'b0;
      end else begin
        reset_seen_high = 1'b1;
        if (init_countdown == 0 && init_start && !init_complete) init_countdown = INIT_DELAY;
        else if (init_countdown > 1) init_countdown--;
        else if (init_countdown == 1) begin
          init_countdown = 0;
          init_complete  = 1'b1;
        end
      end

      take_write_data();
      take_commands();
      check_refresh_credit();

      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (rd_phase_start.exists(8 * (cycle + 1) + longint'(k))) begin
          rddata[k] = read_phase(8 * (cycle + 1) + longint'(k));
          rddata_valid[k] = 1'b1;
          stat_rd_phases++;
        end else begin
          rddata[k] = '0;
          rddata_valid[k] = 1'b0;
        end
      end
      cycle++;
    endfunction

  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
