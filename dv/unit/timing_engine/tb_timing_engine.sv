package tb_timing_engine_pkg;
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
  import tb_te_ref_pkg::*;

  localparam int SET_CYCLES = 4000;
  localparam int MAX_CYCLES = 200000;
  localparam int QUIESCE_LIMIT = 20000;
  localparam int PLAN_LIMIT = 3000;
  localparam int MAX_REPORTS = 200;
  localparam longint IDLE_NCK = 4800;

  // issued command tallies, index of each kind
  localparam int C_ACT = 0;
  localparam int C_RD = 1;
  localparam int C_RDA = 2;
  localparam int C_WR = 3;
  localparam int C_WRA = 4;
  localparam int C_PRE = 5;
  localparam int C_MAINT = 6;
  localparam int C_ZQ_START = C_MAINT + NUM_MAINT;
  localparam int C_ZQ_LATCH = C_ZQ_START + 1;
  localparam int NUM_COUNTS = C_ZQ_LATCH + 1;

  class tb_te_env;
    tb_te_model model;

    // engine outputs of the current cycle
    logic [NUM_BANKS-1:0] act_legal;
    logic [NUM_BANKS-1:0] rd_legal;
    logic [NUM_BANKS-1:0] wr_legal;
    logic [NUM_BANKS-1:0] pre_legal;
    qs_te_maint_legal_t [NUM_RANKS-1:0] maint_legal;
    logic [NUM_BANKS-1:0] act_rdy;
    logic [NUM_BANKS-1:0] rd_rdy;
    logic [NUM_BANKS-1:0] wr_rdy;
    logic [NUM_BANKS-1:0] pre_rdy;
    logic [NUM_BANKS-1:0] bank_open;
    logic [NUM_BANKS-1:0][ROW_W-1:0] open_row;
    logic all_idle;

    // picks of the current cycle
    qs_te_cas_pick_t cas_pick;
    qs_te_act_pick_t act_pick;
    qs_te_pre_pick_t pre_pick;
    qs_dfi_cmd_t maint;
    logic maint_issue;

    int unsigned seed;
    longint unsigned rng_state;
    longint cycle;
    string set_name;
    int set_cycle;

    // results
    int failures;
    int reports;
    string first_failure;
    int fail_by_kind[string];
    int counts[NUM_COUNTS];
    int edge_counts[NUM_COUNTS];
    int resets_in_traffic;
    int plans_dropped;

    // verdicts of the current cycle, and of the previous one for edge bias
    bit ok_bank[NUM_KINDS][NUM_BANKS];
    bit was_legal[NUM_KINDS][NUM_BANKS];
    bit ok_maint[NUM_RANKS][NUM_MAINT][NUM_BA];
    bit was_maint_legal[NUM_RANKS][NUM_MAINT][NUM_BA];

    // driver state
    bit plan_valid;
    qs_dfi_cmd_t plan_cmd;
    int plan_kind;
    int plan_age;
    longint exit_at[NUM_RANKS];
    bit need_ref[NUM_RANKS];
    bit dir_wr;
    bit quiesce;
    int hold_quiet;
    longint last_cmd_nck;
    bit trace;
    longint dump_from;
    longint dump_to;

    function new(int unsigned seed_value);
      seed = seed_value;
      rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'h0000_0100_0000_01B3);
      void'(rnd(2));
      model = new();
      trace = $test$plusargs("trace");
      model.mpc_gates_zqcal = $test$plusargs("mpc_gates_zqcal");
      if (!$value$plusargs("lengthen_rule=%d", model.lengthened_rule)) model.lengthened_rule = -1;
      if (!$value$plusargs("dump_from=%d", dump_from)) dump_from = -1;
      if (!$value$plusargs("dump_to=%d", dump_to)) dump_to = -1;
      failures = 0;
      reports = 0;
      first_failure = "";
      cycle = 0;
      set_cycle = 0;
      set_name = "reset";
      resets_in_traffic = 0;
      plans_dropped = 0;
      dir_wr = 1'b0;
      for (int i = 0; i < NUM_COUNTS; i++) begin
        counts[i] = 0;
        edge_counts[i] = 0;
      end
      idle_inputs();
      driver_clear();
    endfunction

    // random numbers
    function int unsigned rnd(int unsigned n);
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      if (n == 0) return 0;
      return int'(rng_state % longint'(n));
    endfunction

    function bit chance(int unsigned percent);
      return rnd(100) < percent;
    endfunction

    function logic [NCK_W-1:0] n8(int v);
      if (v < 0) return '0;
      if (v > 255) return 8'd255;
      return v[NCK_W-1:0];
    endfunction

    function logic [NCK_LONG_W-1:0] n12(int v);
      if (v < 0) return '0;
      if (v > 4095) return 12'd4095;
      return v[NCK_LONG_W-1:0];
    endfunction

    function int edge_len(int k, int m, int offset);
      return 8 * k + m + offset;
    endfunction

    // timing sets

    function qs_timing_cfg_t perf_timing();
      qs_timing_cfg_t t;
      t = '0;
      t.cl = 8'd48;
      t.cwl = 8'd46;
      t.rcd = 8'd47;
      t.rp = 8'd47;
      t.ras = 8'd93;
      t.rtp = 8'd22;
      t.wr = 8'd87;
      t.faw = 8'd32;
      t.rc = 8'd140;
      t.rrd_s = 8'd8;
      t.rrd_l = 8'd15;
      t.ccd_s = 8'd8;
      t.ccd_l = 8'd15;
      t.ccd_l_wr = 8'd58;
      t.wtr_s = 8'd8;
      t.wtr_l = 8'd29;
      t.rtw = 8'd14;
      t.rtrs = 8'd2;
      t.mrd = 8'd34;
      t.mrr = 8'd34;
      t.rfc1 = 12'd850;
      t.rfc2 = 12'd461;
      t.rfcsb = 12'd375;
      t.refsbrd = 8'd87;
      t.refi1 = 16'd11232;
      t.refi2 = 16'd5616;
      t.rfmab = 12'd850;
      t.rfmsb = 12'd375;
      t.xs = 12'd870;
      t.xp = 8'd22;
      t.pd = 8'd22;
      t.zqcal = 16'd2880;
      t.zqlat = 8'd87;
      t.phy_wrlat = 6'd8;
      t.phy_rdlat = 8'd16;
      return t;
    endfunction

    // every rule lands at 8k + m nCK after its slot distance, m = -1, 0 or 1
    function qs_timing_cfg_t edge_timing(int m);
      qs_timing_cfg_t t;
      int cwl;
      int k;
      int k_ras;
      t = perf_timing();
      cwl = 20 + int'(rnd(40));
      t.cwl = n8(cwl);
      t.cl = n8(edge_len(5 + int'(rnd(4)), m, -7));
      t.rcd = n8(edge_len(2 + int'(rnd(5)), m, -6));
      k = 1 + int'(rnd(5));
      k_ras = 2 + int'(rnd(8));
      t.rp = n8(edge_len(k, m, 1));
      t.ras = n8(edge_len(k_ras, m, -1));
      // tRC above tRAS + tRP, so that it binds after an early PRE
      t.rc = n8(edge_len(k + k_ras + 1 + int'(rnd(6)), m, 0));
      t.rtp = n8(edge_len(int'(rnd(4)), m, 5));
      k = (cwl + 8 + 7) / 8 + int'(rnd(6));
      t.wr = n8(edge_len(k, m, 5 - cwl - 8));
      k = (cwl + 9 + 7) / 8 + int'(rnd(2));
      t.wtr_s = n8(edge_len(k, m, -cwl - 8));
      t.wtr_l = n8(int'(t.wtr_s) + 8 * int'(rnd(3)));
      t.rrd_s = n8(edge_len(1 + int'(rnd(2)), m, 0));
      t.rrd_l = n8(int'(t.rrd_s) + 8 * int'(rnd(2)));
      t.faw = n8(edge_len(2 + int'(rnd(5)), m, 0));
      t.ccd_s = n8(edge_len(1 + int'(rnd(2)), m, 0));
      t.ccd_l = n8(int'(t.ccd_s) + 8 * int'(rnd(2)));
      t.ccd_l_wr = n8(int'(t.ccd_l) + 8 * int'(rnd(6)));
      t.rtw = n8(edge_len(1 + int'(rnd(3)), m, 0));
      t.rtrs = n8(edge_len((m < 0) ? 2 : 1 + int'(rnd(2)), m, -8));
      t.mrd = n8(edge_len(2 + int'(rnd(4)), m, 0));
      t.mrr = n8(edge_len(2 + int'(rnd(4)), m, 6));
      t.rfc1 = n12(edge_len(10 + int'(rnd(40)), m, 4));
      t.rfc2 = n12(edge_len(5 + int'(rnd(30)), m, 4));
      if (t.rfc2 == t.rfc1) t.rfc2 = t.rfc1 - 12'd8;
      t.rfcsb = n12(edge_len(5 + int'(rnd(20)), m, 4));
      t.refsbrd = n8(edge_len(1 + int'(rnd(4)), m, 4));
      t.rfmab = n12(edge_len(10 + int'(rnd(30)), m, 4));
      t.rfmsb = n12(edge_len(5 + int'(rnd(20)), m, 4));
      t.xs = n12(edge_len(10 + int'(rnd(40)), m, 0));
      t.xp = n8(edge_len(1 + int'(rnd(4)), m, 4));
      t.pd = n8(edge_len(1 + int'(rnd(4)), m, 0));
      t.zqlat = n8(edge_len(2 + int'(rnd(8)), m, 4));
      t.zqcal = 16'(8 * (10 + int'(rnd(100))));
      return t;
    endfunction

    // rules at or below the slot distance of their commands
    function qs_timing_cfg_t low_timing();
      qs_timing_cfg_t t;
      t = perf_timing();
      t.cl = n8(60 + int'(rnd(20)));
      t.cwl = n8(20 + int'(rnd(10)));
      t.rcd = n8(1 + int'(rnd(6)));
      t.rp = n8(int'(rnd(2)));
      t.ras = n8(1 + int'(rnd(6)));
      t.rc = n8(1 + int'(rnd(12)));
      t.rtp = n8(int'(rnd(6)));
      t.wr = n8(int'(rnd(8)));
      t.faw = n8(int'(rnd(9)));
      t.rrd_s = n8(int'(rnd(2)));
      t.rrd_l = n8(int'(t.rrd_s) + int'(rnd(3)));
      t.ccd_s = 8'd1;
      t.ccd_l = n8(1 + int'(rnd(8)));
      t.ccd_l_wr = n8(int'(t.ccd_l) + int'(rnd(8)));
      t.wtr_s = n8(int'(rnd(4)));
      t.wtr_l = n8(int'(t.wtr_s) + int'(rnd(4)));
      t.rtw = n8(int'(rnd(9)));
      t.rtrs = n8(int'(rnd(3)));
      t.mrd = n8(int'(rnd(5)));
      t.mrr = n8(int'(rnd(6)));
      t.rfc1 = n12(1 + int'(rnd(4)));
      t.rfc2 = n12(1 + int'(rnd(4)));
      t.rfcsb = n12(int'(rnd(5)));
      t.refsbrd = n8(int'(t.rfcsb) - int'(rnd(2)));
      t.rfmab = n12(int'(rnd(5)));
      t.rfmsb = n12(int'(rnd(5)));
      t.xs = n12(int'(rnd(5)));
      t.xp = n8(int'(rnd(5)));
      t.pd = n8(int'(rnd(3)));
      t.zqlat = n8(int'(rnd(5)));
      t.zqcal = 16'(rnd(64));
      return t;
    endfunction

    // long refresh and exit times
    function qs_timing_cfg_t long_timing();
      qs_timing_cfg_t t;
      t = perf_timing();
      t.rfc1 = 12'd4095;
      t.rfc2 = 12'd3001;
      t.rfcsb = 12'd2047;
      t.refsbrd = 8'd255;
      t.rfmab = 12'd4095;
      t.rfmsb = 12'd2047;
      t.xs = 12'd4095;
      t.xp = 8'd255;
      t.pd = 8'd255;
      t.zqlat = 8'd255;
      t.zqcal = 16'd4095;
      t.mrd = 8'd255;
      t.mrr = 8'd255;
      return t;
    endfunction

    function qs_timing_cfg_t random_timing();
      qs_timing_cfg_t t;
      t = perf_timing();
      t.cl = n8(10 + int'(rnd(80)));
      t.cwl = n8(10 + int'(rnd(80)));
      t.rcd = n8(1 + int'(rnd(70)));
      t.rp = n8(1 + int'(rnd(70)));
      t.ras = n8(1 + int'(rnd(120)));
      t.rc = n8(1 + int'(rnd(220)));
      t.rtp = n8(int'(rnd(40)));
      t.wr = n8(int'(rnd(120)));
      t.faw = n8(int'(rnd(64)));
      t.rrd_s = n8(int'(rnd(20)));
      t.rrd_l = n8(int'(t.rrd_s) + int'(rnd(20)));
      t.ccd_s = n8(1 + int'(rnd(16)));
      t.ccd_l = n8(int'(t.ccd_s) + int'(rnd(20)));
      t.ccd_l_wr = n8(int'(t.ccd_l) + int'(rnd(60)));
      t.wtr_s = n8(int'(rnd(20)));
      t.wtr_l = n8(int'(t.wtr_s) + int'(rnd(30)));
      t.rtw = n8(int'(rnd(30)));
      t.rtrs = n8(int'(rnd(10)));
      t.mrd = n8(int'(rnd(60)));
      t.mrr = n8(int'(rnd(60)));
      t.rfc1 = n12(1 + int'(rnd(1200)));
      t.rfc2 = n12(1 + int'(rnd(700)));
      t.rfcsb = n12(int'(rnd(500)));
      t.refsbrd = n8(int'(rnd(int'(t.rfcsb) + 1)));
      t.rfmab = n12(int'(rnd(1000)));
      t.rfmsb = n12(int'(rnd(500)));
      t.xs = n12(int'(rnd(1000)));
      t.xp = n8(int'(rnd(60)));
      t.pd = n8(int'(rnd(60)));
      t.zqlat = n8(int'(rnd(120)));
      t.zqcal = 16'(rnd(3000));
      return t;
    endfunction

    // configuration bundle around a timing set
    function qs_cfg_t make_cfg(qs_timing_cfg_t timing, qs_ref_mode_e mode, bit two_ranks);
      qs_cfg_t c;
      c = '0;
      c.start = 1'b1;
      c.rank2 = two_ranks;
      c.density = DENS_16GB;
      c.ecc_mode = ECC_CORRECT;
      c.timing = timing;
      c.rh.ref_mode = mode;
      c.rh.postpone_max = 4'd4;
      c.rh.pullin_max = 4'd4;
      return c;
    endfunction

    // failure records

    function void fail(string what, int bank, string kind, bit expected, bit seen,
                                 string detail);
      string line;
      string key;
      key = {what, " ", kind};
      failures++;
      if (fail_by_kind.exists(key)) fail_by_kind[key]++;
      else fail_by_kind[key] = 1;
      line = $sformatf("seed=%0d set=%s cycle=%0d (set cycle %0d) %s bank=%0d kind=%s expected=%0b seen=%0b %s",
                       seed, set_name, cycle, set_cycle, what, bank, kind, expected, seen, detail);
      if (failures == 1) first_failure = line;
      if ((reports < MAX_REPORTS && fail_by_kind[key] <= 3) || (cycle >= dump_from && cycle <= dump_to)) begin
        reports++;
        $display("MISMATCH %s", line);
      end
    endfunction

    function bit dut_maint_bit(int r, int kind, int ba);
      case (kind)
        M_REFAB: return maint_legal[r].refab;
        M_RFMAB: return maint_legal[r].rfmab;
        M_REFSB: return maint_legal[r].refsb[ba];
        M_RFMSB: return maint_legal[r].rfmsb[ba];
        M_PREAB: return maint_legal[r].preab;
        M_MRW:   return maint_legal[r].mrw;
        M_MRR:   return maint_legal[r].mrr;
        M_MPC:   return maint_legal[r].mpc;
        M_PDE:   return maint_legal[r].pde;
        M_PDX:   return maint_legal[r].pdx;
        M_SRE:   return maint_legal[r].sre;
        default: return maint_legal[r].srx;
      endcase
    endfunction

    function bit dut_bank_bit(int kind, int b, bit soon);
      case (kind)
        K_ACT:   return soon ? act_rdy[b] : act_legal[b];
        K_RD:    return soon ? rd_rdy[b] : rd_legal[b];
        K_WR:    return soon ? wr_rdy[b] : wr_legal[b];
        default: return soon ? pre_rdy[b] : pre_legal[b];
      endcase
    endfunction

    // checks of one cycle; after a reset release only bits the model forbids are failures
    function void check(bit settle);
      longint now;
      longint earliest;
      bit state_ok;
      bit expected;
      bit seen;
      bit exp_soon;
      bit seen_soon;
      int slot;
      int num_index;
      now = 8 * cycle;
      for (int k = 0; k < NUM_KINDS; k++) begin
        slot = model.bank_slot(k);
        for (int b = 0; b < NUM_BANKS; b++) begin
          earliest = model.earliest_bank(k, b);
          state_ok = model.bank_state_ok(k, b);
          expected = state_ok && (earliest <= now + slot);
          exp_soon = state_ok && (earliest <= now + 8 + slot);
          seen = dut_bank_bit(k, b, 1'b0);
          seen_soon = dut_bank_bit(k, b, 1'b1);
          if (settle ? (seen && !expected) : (seen != expected))
            fail("legal", b, kind_name(k), expected, seen,
                 $sformatf("rule=%s earliest_nck=%0d slot_nck=%0d state_ok=%0b", model.rule_text(),
                           earliest, now + slot, state_ok));
          if (settle ? (seen_soon && !exp_soon) : (seen_soon != exp_soon))
            fail("soon", b, kind_name(k), exp_soon, seen_soon,
                 $sformatf("rule=%s earliest_nck=%0d slot_nck=%0d state_ok=%0b", model.rule_text(),
                           earliest, now + 8 + slot, state_ok));
          ok_bank[k][b] = expected && seen;
        end
      end

      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int k = 0; k < NUM_MAINT; k++) begin
          slot = model.maint_slot(k);
          num_index = (k == M_REFSB || k == M_RFMSB) ? NUM_BA : 1;
          for (int i = 0; i < num_index; i++) begin
            earliest = model.earliest_maint(k, r, i);
            state_ok = model.maint_state_ok(k, r, i);
            expected = state_ok && (earliest <= now + slot);
            seen = dut_maint_bit(r, k, i);
            if (settle ? (seen && !expected) : (seen != expected))
              fail("maint", r, maint_name(k), expected, seen,
                   $sformatf("rank=%0d ba=%0d rule=%s earliest_nck=%0d slot_nck=%0d state_ok=%0b", r,
                             i, model.rule_text(), earliest, now + slot, state_ok));
            ok_maint[r][k][i] = expected && seen;
          end
        end
      end

      if (!settle) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (bank_open[b] != model.open[b]) fail("table", b, "open", model.open[b], bank_open[b], "");
          else if (model.open[b] && open_row[b] != model.row[b])
            fail("table", b, "row", 1'b1, 1'b0,
                 $sformatf("row expected=%0h seen=%0h", model.row[b], open_row[b]));
        end
        expected = model.all_idle(cycle);
        if (all_idle != expected) fail("idle", 0, "all_idle", expected, all_idle, "");
      end
    endfunction

    function void note_issue(int index, bit at_edge);
      counts[index]++;
      if (at_edge) edge_counts[index]++;
    endfunction

    // banks that a maintenance command needs closed
    function bit in_scope(int kind, int r, int ba, int b);
      if (model.rank_of(b) != r) return 1'b0;
      case (kind)
        M_REFAB, M_RFMAB, M_SRE: return 1'b1;
        M_REFSB, M_RFMSB:        return model.ba_of(b) == ba;
        default:                 return 1'b0;
      endcase
    endfunction

    function qs_dfi_cmd_t random_record();
      qs_dfi_cmd_t c;
      c.valid = 1'(rnd(2));
      c.cmd = qs_cmd_e'(5'(rnd(17)));
      c.rank = 1'(rnd(2));
      c.bg = 3'(rnd(8));
      c.ba = 2'(rnd(4));
      c.row = 18'(rnd(1 << 18));
      c.col = 7'(rnd(128));
      c.ap = 1'(rnd(2));
      c.mr_addr = 8'(rnd(256));
      c.mr_data = 8'(rnd(256));
      c.mpc_op = 8'(rnd(256));
      return c;
    endfunction

    function qs_dfi_cmd_t maint_record(int kind, int r, int ba, logic [7:0] op);
      qs_dfi_cmd_t c;
      c = random_record();
      c.valid = 1'b1;
      c.rank = 1'(r);
      c.ba = 2'(ba);
      c.mpc_op = op;
      case (kind)
        M_REFAB: c.cmd = CMD_REFAB;
        M_RFMAB: c.cmd = CMD_RFMAB;
        M_REFSB: c.cmd = CMD_REFSB;
        M_RFMSB: c.cmd = CMD_RFMSB;
        M_PREAB: c.cmd = CMD_PREAB;
        M_MRW:   c.cmd = CMD_MRW;
        M_MRR:   c.cmd = CMD_MRR;
        M_MPC:   c.cmd = CMD_MPC;
        M_PDE:   c.cmd = CMD_PDE;
        M_PDX:   c.cmd = CMD_PDX;
        M_SRE:   c.cmd = CMD_SRE;
        default: c.cmd = CMD_SRX;
      endcase
      return c;
    endfunction

    function void set_plan(int kind, int r, int ba, logic [7:0] op);
      plan_valid = 1'b1;
      plan_kind = kind;
      plan_cmd = maint_record(kind, r, ba, op);
      plan_age = 0;
    endfunction

    // next maintenance command, chosen like the refresh and power units would
    function void choose_plan();
      int r;
      int pick;
      for (int q = 0; q < NUM_RANKS; q++) begin
        if (!model.present(q)) continue;
        if (model.pwr[q] == PWR_DOWN && cycle >= exit_at[q]) begin
          set_plan(M_PDX, q, 0, 8'h00);
          return;
        end
        if (model.pwr[q] == PWR_SELF_REFRESH && cycle >= exit_at[q]) begin
          set_plan(M_SRX, q, 0, 8'h00);
          return;
        end
        if (need_ref[q]) begin
          set_plan(M_REFAB, q, 0, 8'h00);
          return;
        end
        if (model.zq_pending[q] &&
            8 * cycle + 2 >= model.zq_start_t[q] + longint'(model.tm.zqcal) && chance(50)) begin
          set_plan(M_MPC, q, 0, MPC_ZQCAL_LATCH);
          return;
        end
      end
      if (quiesce) begin
        for (int q = 0; q < NUM_RANKS; q++) begin
          for (int b = q * BANKS_PER_RANK; b < (q + 1) * BANKS_PER_RANK; b++) begin
            if (model.open[b] && model.awake(q)) begin
              set_plan(M_PREAB, q, 0, 8'h00);
              return;
            end
          end
        end
        return;
      end
      if (!chance(8)) return;
      r = model.rank2 ? int'(rnd(2)) : 0;
      if (!model.awake(r)) return;
      pick = int'(rnd(26));
      if (pick < 3) begin
        set_plan((model.ref_mode == REF_2X_SB && chance(70)) ? M_REFSB : M_REFAB, r, int'(rnd(NUM_BA)),
                 8'h00);
      end else if (pick < 6) begin
        set_plan((model.ref_mode == REF_2X_SB) ? M_REFSB : M_REFAB, r, int'(rnd(NUM_BA)), 8'h00);
      end else if (pick < 7) set_plan(M_RFMAB, r, 0, 8'h00);
      else if (pick < 9) set_plan(M_RFMSB, r, int'(rnd(NUM_BA)), 8'h00);
      else if (pick < 12) set_plan(M_PREAB, r, 0, 8'h00);
      else if (pick < 14) set_plan(M_MRW, r, 0, 8'h00);
      else if (pick < 18) set_plan(M_MRR, r, 0, 8'h00);
      else if (pick < 20) begin
        if (!model.zq_pending[r]) set_plan(M_MPC, r, 0, MPC_ZQCAL_START);
      end else if (pick < 24) begin
        if (!model.zq_pending[r]) set_plan(M_PDE, r, 0, 8'h00);
      end else begin
        if (!model.zq_pending[r]) set_plan(M_SRE, r, 0, 8'h00);
      end
    endfunction

    function int pick_one(ref int cand[$], ref int fresh[$]);
      if (fresh.size() > 0 && chance(65)) return fresh[rnd(fresh.size())];
      return cand[rnd(cand.size())];
    endfunction

    // picks of one cycle, from commands legal by both the model and the engine
    function void drive();
      bit m_issue = 1'b0;
      int m_kind = -1;
      int m_rank = -1;
      qs_dfi_cmd_t m_cmd;
      int cas_bank = -1;
      int act_bank = -1;
      int pre_bank = -1;
      bit cas_wr = 1'b0;
      bit cas_ap = 1'b0;
      int cand[$];
      int fresh[$];
      int plan_ba;
      bit excl_cas_all;

      m_cmd = random_record();

      // maintenance
      if (!plan_valid && hold_quiet == 0) choose_plan();
      if (plan_valid && hold_quiet == 0) begin
        int pr = int'(plan_cmd.rank);
        int pb = int'(plan_cmd.ba);
        int mi = (plan_kind == M_REFSB || plan_kind == M_RFMSB) ? pb : 0;
        plan_age++;
        if (ok_maint[pr][plan_kind][mi]) begin
          if (!was_maint_legal[pr][plan_kind][mi] ? chance(85) : chance(50)) begin
            m_issue = 1'b1;
            m_kind = plan_kind;
            m_cmd = plan_cmd;
          end
        end else if ((plan_kind == M_REFAB || plan_kind == M_RFMAB || plan_kind == M_SRE) &&
                     ok_maint[pr][M_PREAB][0] && chance(20)) begin
          bit any_open = 1'b0;
          for (int b = pr * BANKS_PER_RANK; b < (pr + 1) * BANKS_PER_RANK; b++)
            any_open |= model.open[b];
          if (any_open) begin
            m_issue = 1'b1;
            m_kind = M_PREAB;
            m_cmd = maint_record(M_PREAB, pr, 0, 8'h00);
          end
        end
        if (!m_issue) begin
          m_cmd = plan_cmd;
          if (plan_age > PLAN_LIMIT) begin
            plans_dropped++;
            plan_valid = 1'b0;
          end
        end
      end
      if (m_issue) m_rank = int'(m_cmd.rank);
      excl_cas_all = m_issue && m_kind == M_MRR;

      // cas
      if (!excl_cas_all && hold_quiet == 0 && chance(85)) begin
        if (chance(10)) dir_wr = !dir_wr;
        for (int pass = 0; pass < 2 && cand.size() == 0; pass++) begin
          bit wr;
          int k;
          wr = (pass == 0) ? dir_wr : !dir_wr;
          k = wr ? K_WR : K_RD;
          if (pass == 1 && chance(50)) break;
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (!ok_bank[k][b]) continue;
            if (m_issue && m_rank == model.rank_of(b) && m_kind != M_REFAB && m_kind != M_RFMAB &&
                m_kind != M_REFSB && m_kind != M_RFMSB)
              continue;
            cand.push_back(b);
            if (!was_legal[k][b]) fresh.push_back(b);
          end
          cas_wr = wr;
        end
        if (cand.size() > 0) begin
          cas_bank = pick_one(cand, fresh);
          cas_ap = (plan_valid && in_scope(plan_kind, int'(plan_cmd.rank), int'(plan_cmd.ba), cas_bank))
                   || quiesce ? chance(70) : chance(20);
        end
      end

      // act
      cand.delete();
      fresh.delete();
      if (!quiesce && hold_quiet == 0 && chance(55)) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (!ok_bank[K_ACT][b]) continue;
          if (m_issue && m_rank == model.rank_of(b)) continue;
          if (plan_valid && in_scope(plan_kind, int'(plan_cmd.rank), int'(plan_cmd.ba), b)) continue;
          cand.push_back(b);
          if (!was_legal[K_ACT][b]) fresh.push_back(b);
        end
        if (cand.size() > 0) act_bank = pick_one(cand, fresh);
      end

      // pre, forced for banks that a waiting maintenance command needs closed
      cand.delete();
      fresh.delete();
      if (hold_quiet == 0) begin
        int forced[$];
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (!ok_bank[K_PRE][b] || b == cas_bank) continue;
          if (m_issue && m_rank == model.rank_of(b) && m_kind != M_REFAB && m_kind != M_RFMAB &&
              m_kind != M_REFSB && m_kind != M_RFMSB)
            continue;
          cand.push_back(b);
          if (!was_legal[K_PRE][b]) fresh.push_back(b);
          if (quiesce || (plan_valid && in_scope(plan_kind, int'(plan_cmd.rank), int'(plan_cmd.ba), b)))
            forced.push_back(b);
        end
        if (forced.size() > 0 && chance(80)) pre_bank = forced[rnd(forced.size())];
        else if (cand.size() > 0 && chance(25)) pre_bank = pick_one(cand, fresh);
      end

      // drive the picks and enter them into the model
      cas_pick = qs_te_cas_pick_t'({1'b0, 6'(rnd(64)), 1'(rnd(2)), 1'(rnd(2))});
      act_pick = qs_te_act_pick_t'({1'b0, 6'(rnd(64)), 18'(rnd(1 << 18))});
      pre_pick = qs_te_pre_pick_t'({1'b0, 6'(rnd(64))});
      maint = m_cmd;
      maint_issue = m_issue;
      if (!m_issue && !plan_valid && chance(50)) maint.valid = 1'b0;

      if (cas_bank >= 0) begin
        cas_pick.valid = 1'b1;
        cas_pick.bank = 6'(cas_bank);
        cas_pick.is_wr = cas_wr;
        cas_pick.ap = cas_ap;
        note_issue(cas_wr ? (cas_ap ? C_WRA : C_WR) : (cas_ap ? C_RDA : C_RD),
                   !was_legal[cas_wr ? K_WR : K_RD][cas_bank]);
        model.issue_cas(cycle, cas_bank, cas_wr, cas_ap);
      end
      if (act_bank >= 0) begin
        act_pick.valid = 1'b1;
        act_pick.bank = 6'(act_bank);
        note_issue(C_ACT, !was_legal[K_ACT][act_bank]);
        model.issue_act(cycle, act_bank, act_pick.row);
      end
      if (pre_bank >= 0) begin
        pre_pick.valid = 1'b1;
        pre_pick.bank = 6'(pre_bank);
        note_issue(C_PRE, !was_legal[K_PRE][pre_bank]);
        model.issue_pre(cycle, pre_bank);
      end
      if (m_issue) begin
        int mi = (m_kind == M_REFSB || m_kind == M_RFMSB) ? int'(m_cmd.ba) : 0;
        bit at_edge = !was_maint_legal[m_rank][m_kind][mi];
        if (m_kind == M_MPC) note_issue(m_cmd.mpc_op == MPC_ZQCAL_START ? C_ZQ_START : C_ZQ_LATCH, at_edge);
        else note_issue(C_MAINT + m_kind, at_edge);
        model.issue_maint(cycle, m_cmd);
        if (m_kind == plan_kind && m_cmd.cmd == plan_cmd.cmd) plan_valid = 1'b0;
        case (m_kind)
          M_PDE, M_SRE: exit_at[m_rank] = cycle + (chance(50) ? 0 : longint'(rnd(60)));
          M_SRX:        need_ref[m_rank] = 1'b1;
          M_REFAB:      need_ref[m_rank] = 1'b0;
          default: ;
        endcase
      end
      if (trace) begin
      if (cas_bank >= 0)
        $display("TRACE cycle=%0d %s%s bank=%0d", cycle, cas_wr ? "WR" : "RD", cas_ap ? "A" : "",
                 cas_bank);
      if (act_bank >= 0) $display("TRACE cycle=%0d ACT bank=%0d", cycle, act_bank);
      if (pre_bank >= 0) $display("TRACE cycle=%0d PRE bank=%0d", cycle, pre_bank);
      if (m_issue)
        $display("TRACE cycle=%0d %s rank=%0d ba=%0d op=%0h", cycle, m_cmd.cmd.name(), m_cmd.rank,
                 m_cmd.ba, m_cmd.mpc_op);
    end
    if (cas_bank >= 0 || act_bank >= 0 || pre_bank >= 0 || m_issue) last_cmd_nck = 8 * cycle;
      if (hold_quiet > 0) hold_quiet--;

      for (int k = 0; k < NUM_KINDS; k++)
        for (int b = 0; b < NUM_BANKS; b++) was_legal[k][b] = ok_bank[k][b];
      was_maint_legal = ok_maint;
    endfunction

    function void idle_inputs();
      cas_pick = '0;
      act_pick = '0;
      pre_pick = '0;
      maint = '0;
      maint_issue = 1'b0;
    endfunction

    function void driver_clear();
      plan_valid = 1'b0;
      plan_age = 0;
      quiesce = 1'b0;
      hold_quiet = 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        exit_at[r] = 0;
        need_ref[r] = 1'b0;
      end
      for (int k = 0; k < NUM_KINDS; k++)
        for (int b = 0; b < NUM_BANKS; b++) was_legal[k][b] = 1'b0;
      for (int r = 0; r < NUM_RANKS; r++)
        for (int k = 0; k < NUM_MAINT; k++)
          for (int i = 0; i < NUM_BA; i++) was_maint_legal[r][k][i] = 1'b0;
      last_cmd_nck = NEVER;
    endfunction

    function bit quiet();
      if (plan_valid) return 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) if (model.open[b]) return 1'b0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (model.pwr[r] != PWR_ACTIVE || model.zq_pending[r] || need_ref[r]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function qs_ref_mode_e any_mode();
      return qs_ref_mode_e'(2'(rnd(3)));
    endfunction

    // the sets of one seed, each entered by a reset or by a change while quiescent
    function void plan_sets(ref string names[$], ref qs_cfg_t sets[$], ref bit by_reset[$]);
      names = '{"perf_1x", "edge_minus", "edge_zero", "edge_plus", "low", "long_2x", "perf_sb",
                "random_a", "random_b"};
      sets.push_back(make_cfg(perf_timing(), REF_1X_AB, 1'b1));
      sets.push_back(make_cfg(edge_timing(-1), any_mode(), 1'b1));
      sets.push_back(make_cfg(edge_timing(0), any_mode(), 1'b1));
      sets.push_back(make_cfg(edge_timing(1), any_mode(), 1'b1));
      sets.push_back(make_cfg(low_timing(), any_mode(), 1'(rnd(2))));
      sets.push_back(make_cfg(long_timing(), REF_2X_AB, 1'b1));
      sets.push_back(make_cfg(perf_timing(), REF_2X_SB, 1'b1));
      sets.push_back(make_cfg(random_timing(), any_mode(), 1'b1));
      sets.push_back(make_cfg(random_timing(), any_mode(), 1'(rnd(4) != 0)));
      foreach (names[i]) by_reset.push_back(i == 0 || chance(40));
    endfunction

    function void summary();
      string name;
      $display("SUMMARY seed=%0d cycles=%0d resets_in_traffic=%0d plans_dropped=%0d", seed, cycle,
               resets_in_traffic, plans_dropped);
      for (int i = 0; i < NUM_COUNTS; i++) begin
        if (i == C_ACT) name = "ACT";
        else if (i == C_RD) name = "RD";
        else if (i == C_RDA) name = "RDA";
        else if (i == C_WR) name = "WR";
        else if (i == C_WRA) name = "WRA";
        else if (i == C_PRE) name = "PRE";
        else if (i == C_ZQ_START) name = "ZQ_START";
        else if (i == C_ZQ_LATCH) name = "ZQ_LATCH";
        else name = maint_name(i - C_MAINT);
        $display("ISSUED %s %0d at_edge %0d", name, counts[i], edge_counts[i]);
        if (counts[i] == 0 && i != C_MAINT + M_MPC) begin
          failures++;
          if (first_failure == "") first_failure = $sformatf("seed=%0d no %s issued", seed, name);
          $display("COVERAGE seed=%0d no %s was issued", seed, name);
        end
      end
      foreach (fail_by_kind[k]) $display("FAILURES %s %0d", k, fail_by_kind[k]);
      if (resets_in_traffic == 0) begin
        failures++;
        if (first_failure == "") first_failure = $sformatf("seed=%0d no reset in traffic", seed);
        $display("COVERAGE seed=%0d no reset in traffic", seed);
      end
      if (failures == 0) $display("TEST PASSED seed=%0d", seed);
      else $display("TEST FAILED seed=%0d failures=%0d first: %s", seed, failures, first_failure);
    endfunction

  endclass

endpackage

module tb_timing_engine;
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
  import tb_te_ref_pkg::*;
  import tb_timing_engine_pkg::*;

  logic clk;
  logic rst_n;
  qs_cfg_t cfg;

  qs_te_cas_pick_t cas_pick;
  qs_te_act_pick_t act_pick;
  qs_te_pre_pick_t pre_pick;
  qs_dfi_cmd_t maint;
  logic maint_issue;

  logic [NUM_BANKS-1:0] act_legal;
  logic [NUM_BANKS-1:0] rd_legal;
  logic [NUM_BANKS-1:0] wr_legal;
  logic [NUM_BANKS-1:0] pre_legal;
  qs_te_maint_legal_t [NUM_RANKS-1:0] maint_legal;
  logic [NUM_BANKS-1:0] act_rdy;
  logic [NUM_BANKS-1:0] rd_rdy;
  logic [NUM_BANKS-1:0] wr_rdy;
  logic [NUM_BANKS-1:0] pre_rdy;
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] open_row;
  logic all_idle;

  qs_timing_engine u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .il_te_cas_pick   (cas_pick),
      .il_te_act_pick   (act_pick),
      .il_te_pre_pick   (pre_pick),
      .il_te_maint      (maint),
      .il_te_maint_issue(maint_issue),
      .te_il_act_legal  (act_legal),
      .te_il_rd_legal   (rd_legal),
      .te_il_wr_legal   (wr_legal),
      .te_il_pre_legal  (pre_legal),
      .te_il_maint_legal(maint_legal),
      .te_sch_act_rdy   (act_rdy),
      .te_sch_rd_rdy    (rd_rdy),
      .te_sch_wr_rdy    (wr_rdy),
      .te_sch_pre_rdy   (pre_rdy),
      .te_cq_bank_open  (bank_open),
      .te_cq_open_row   (open_row),
      .te_all_idle      (all_idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_te_env env;

  // one cycle: sample the registered outputs, check them, drive the picks
  task automatic body(bit settle);
    env.cycle++;
    env.set_cycle++;
    if (env.cycle > MAX_CYCLES) begin
      $display("TEST FAILED seed=%0d watchdog at cycle %0d in set %s", env.seed, env.cycle,
               env.set_name);
      $finish;
    end
    env.act_legal = act_legal;
    env.rd_legal = rd_legal;
    env.wr_legal = wr_legal;
    env.pre_legal = pre_legal;
    env.maint_legal = maint_legal;
    env.act_rdy = act_rdy;
    env.rd_rdy = rd_rdy;
    env.wr_rdy = wr_rdy;
    env.pre_rdy = pre_rdy;
    env.bank_open = bank_open;
    env.open_row = open_row;
    env.all_idle = all_idle;
    env.check(settle);
    env.drive();
    cas_pick = env.cas_pick;
    act_pick = env.act_pick;
    pre_pick = env.pre_pick;
    maint = env.maint;
    maint_issue = env.maint_issue;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    body(1'b0);
  endtask

  // reset in mid-traffic or between sets; the cycle of the release is checked for safety only
  task automatic reset_pulse(int hold, qs_cfg_t next_cfg);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    env.idle_inputs();
    cas_pick = env.cas_pick;
    act_pick = env.act_pick;
    pre_pick = env.pre_pick;
    maint = env.maint;
    maint_issue = env.maint_issue;
    env.model.clear();
    env.driver_clear();
    repeat (hold) begin
      @(posedge clk);
      env.cycle++;
      env.set_cycle++;
    end
    #1;
    cfg = next_cfg;
    env.model.set_cfg(cfg);
    rst_n = 1'b1;
    body(1'b1);
  endtask

  // close every bank, wake every rank and let every rule run out, then change the set
  task automatic quiet_change(qs_cfg_t next_cfg);
    int waited;
    waited = 0;
    env.quiesce = 1'b1;
    while (!env.quiet()) begin
      step();
      waited++;
      if (waited > QUIESCE_LIMIT) begin
        $display("TEST FAILED seed=%0d set %s did not quiesce within %0d cycles", env.seed,
                 env.set_name, QUIESCE_LIMIT);
        $finish;
      end
    end
    env.hold_quiet = 1 << 30;
    while (8 * env.cycle - env.last_cmd_nck < IDLE_NCK) step();
    @(posedge clk);
    #1;
    cfg = next_cfg;
    env.model.set_cfg(cfg);
    env.hold_quiet = 3;
    env.quiesce = 1'b0;
    body(1'b0);
  endtask

  // CTRL.START cleared with rows open and a rank asleep
  // The reference model does not follow a stop, so it is checked here against the reset state and
  // a reset puts the model and the engine back in step afterwards.
  localparam int STOP_SEARCH = 40000;
  localparam int STOP_CYCLES = 5;
  localparam int MRW_WAIT = 2000;
  int stops_checked[2];

  function automatic bit rank_in(qs_pwr_state_e state);
    for (int r = 0; r < NUM_RANKS; r++) if (env.model.present(r) && env.model.pwr[r] == state) return 1'b1;
    return 1'b0;
  endfunction

  task automatic stop_pulse(qs_pwr_state_e state);
    int waited;
    qs_cfg_t run_cfg;
    string detail;
    waited = 0;
    while (!(bank_open != '0 && rank_in(state))) begin
      step();
      waited++;
      if (waited > STOP_SEARCH) begin
        env.fail("stop", -1, state.name(), 1'b1, 1'b0, "no cycle with an open bank and a rank in that state");
        return;
      end
    end
    @(posedge clk);
    #1;
    env.idle_inputs();
    cas_pick = env.cas_pick;
    act_pick = env.act_pick;
    pre_pick = env.pre_pick;
    maint = env.maint;
    maint_issue = env.maint_issue;
    run_cfg = cfg;
    cfg.start = 1'b0;
    repeat (STOP_CYCLES) @(posedge clk);
    #1;
    detail = $sformatf("open %h power-down %b self-refresh %b", bank_open, u_dut.rank_power_down,
                       u_dut.rank_self_refresh);
    if (bank_open != '0 || u_dut.rank_power_down != '0 || u_dut.rank_self_refresh != '0)
      env.fail("stop", -1, state.name(), 1'b1, 1'b0, {"reset state after the stop, ", detail});
    cfg = run_cfg;
    waited = 0;
    while (!(maint_legal[0].mrw && maint_legal[1].mrw)) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > MRW_WAIT) begin
        env.fail("stop", -1, state.name(), 1'b1, 1'b0, $sformatf("MRW legal on both ranks within %0d cycles",
                                                                  MRW_WAIT));
        break;
      end
    end
    $display("STOP %s at cycle %0d, MRW legal on both ranks %0d cycles after START", state.name(), env.cycle,
             waited);
    stops_checked[state == PWR_SELF_REFRESH]++;
    reset_pulse(2, cfg);
  endtask

  task automatic run_set(string name, qs_cfg_t next_cfg, bit by_reset, bit reset_inside);
    int reset_at;
    reset_at = reset_inside ? 200 + int'(env.rnd(SET_CYCLES - 400)) : -1;
    if (by_reset || next_cfg.rank2 != cfg.rank2) reset_pulse(1 + int'(env.rnd(4)), next_cfg);
    else quiet_change(next_cfg);
    env.set_name = name;
    env.set_cycle = 0;
    $display("SET %s ref_mode=%0d rank2=%0b tRCD=%0d tRP=%0d tRAS=%0d tRC=%0d tFAW=%0d tRFC1=%0d tRFC2=%0d",
             name, cfg.rh.ref_mode, cfg.rank2, cfg.timing.rcd, cfg.timing.rp, cfg.timing.ras,
             cfg.timing.rc, cfg.timing.faw, cfg.timing.rfc1, cfg.timing.rfc2);
    while (env.set_cycle < SET_CYCLES) begin
      if (env.set_cycle == reset_at) begin
        env.resets_in_traffic++;
        reset_pulse(1 + int'(env.rnd(3)), cfg);
      end else begin
        step();
      end
    end
  endtask

  initial begin
    int unsigned seed;
    string names[$];
    qs_cfg_t sets[$];
    bit by_reset[$];
    int reset_set;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env = new(seed);
    rst_n = 1'b0;
    cas_pick = '0;
    act_pick = '0;
    pre_pick = '0;
    maint = '0;
    maint_issue = 1'b0;
    cfg = env.make_cfg(env.perf_timing(), REF_1X_AB, 1'b1);
    env.model.set_cfg(cfg);
    repeat (3) @(posedge clk);

    env.plan_sets(names, sets, by_reset);
    reset_set = int'(env.rnd(names.size()));
    foreach (names[i]) run_set(names[i], sets[i], by_reset[i], i == reset_set || env.chance(25));

    reset_pulse(2, env.make_cfg(env.perf_timing(), REF_1X_AB, 1'b1));
    env.set_name = "stop";
    stop_pulse(PWR_DOWN);
    stop_pulse(PWR_SELF_REFRESH);
    if (stops_checked[0] == 0 || stops_checked[1] == 0)
      env.fail("stop", -1, "coverage", 1'b1, 1'b0, "a stop in power-down and one in self-refresh");

    env.summary();
    $finish;
  end

endmodule
