module tb_te_ref
  import qs_pkg::*;
  import qs_sch_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input qs_cfg_t                      cfg,
    input qs_dfi_cmd_t [TE_NUM_REQ-1:0] req,
    input logic        [TE_NUM_REQ-1:0] placed,
    input logic        [ NUM_BANKS-1:0] act_rdy,
    input logic        [ NUM_BANKS-1:0] rd_rdy,
    input logic        [ NUM_BANKS-1:0] wr_rdy,
    input logic        [ NUM_BANKS-1:0] pre_rdy,
    input qs_dfi_cmd_t [ NUM_SLOTS-1:0] slots
);

  localparam longint NEVER = -1000000;
  localparam int BANKS_PER_RANK = NUM_BG * NUM_BA;

  typedef struct {
    bit     open;
    int     row;
    longint act;
    longint rd;
    longint wr;
    longint closed_at;
    longint busy_until;
  } bank_t;

  bank_t  bank[NUM_BANKS];
  longint bg_act[NUM_RANKS][NUM_BG];
  longint bg_rd[NUM_RANKS][NUM_BG];
  longint bg_wr[NUM_RANKS][NUM_BG];
  longint rank_act[NUM_RANKS][4];
  longint rank_rd[NUM_RANKS];
  longint rank_wr[NUM_RANKS];
  longint rank_sb[NUM_RANKS];
  longint rank_block[NUM_RANKS];
  longint rank_sleep[NUM_RANKS];
  longint rank_pde[NUM_RANKS];
  bit     rank_pd[NUM_RANKS];
  bit     rank_sr[NUM_RANKS];
  longint cycle;
  bit     spill;

  int count_cmd[qs_cmd_e];
  int errors;

  // expected placement of the picks seen in the previous cycle
  qs_dfi_cmd_t expect_slots[NUM_SLOTS];
  bit expect_valid;

  // cases the random stimulus must reach
  int count_spill;
  int count_group_pair;
  int count_bank_veto;
  int count_refresh_veto;
  int count_preab_bound;
  int count_mrr_bound;
  int count_maint_early;
  int count_pde_bound;
  int count_sleep_refused;
  int count_hint_cycles;

  function automatic void clear();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank[b] = '{0, 0, NEVER, NEVER, NEVER, NEVER, NEVER};
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int g = 0; g < NUM_BG; g++) begin
        bg_act[r][g] = NEVER;
        bg_rd[r][g] = NEVER;
        bg_wr[r][g] = NEVER;
      end
      for (int i = 0; i < 4; i++) rank_act[r][i] = NEVER;
      rank_rd[r] = NEVER;
      rank_wr[r] = NEVER;
      rank_sb[r] = NEVER;
      rank_block[r] = NEVER;
      rank_sleep[r] = NEVER;
      rank_pde[r] = NEVER;
      rank_pd[r] = 0;
      rank_sr[r] = 0;
    end
    spill = 0;
    expect_valid = 0;
  endfunction

  function automatic void fail(string what, qs_dfi_cmd_t c, longint t);
    errors++;
    $display("TE-REF ERROR at slot time %0d (cycle %0d): %s [%s r%0d bg%0d ba%0d row %0h]",
             t, t / 8, what, c.cmd.name(), c.rank, c.bg, c.ba, c.row);
  endfunction

  function automatic void need(bit ok, string what, qs_dfi_cmd_t c, longint t);
    if (!ok) fail(what, c, t);
  endfunction

  function automatic bit is_two(qs_cmd_e cmd);
    return cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MRW, CMD_MRR};
  endfunction

  function automatic void check_pre(int b, qs_dfi_cmd_t c, longint t);
    need(t >= bank[b].act + longint'(cfg.timing.ras), "tRAS before PRE", c, t);
    need(t >= bank[b].rd + longint'(cfg.timing.rtp), "tRTP before PRE", c, t);
    need(t >= bank[b].wr + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wr), "tWR before PRE", c, t);
  endfunction

  function automatic void check_closed(int b, qs_dfi_cmd_t c, longint t);
    need(!bank[b].open, "bank not precharged", c, t);
    need(t >= bank[b].closed_at + longint'(cfg.timing.rp), "tRP", c, t);
    need(t >= bank[b].busy_until, "bank refreshing", c, t);
  endfunction

  // power-down entry after the read burst has been returned, or after write recovery
  function automatic longint read_to_pde();
    return longint'(cfg.timing.cl) + 8 + 1;
  endfunction

  function automatic longint write_to_pde();
    return longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wr) + 1;
  endfunction

  // a burst read from the rank, by RD or MRR, against the bursts before it
  function automatic void check_read_bus(qs_dfi_cmd_t c, longint t);
    int r;
    int o;
    r = c.rank;
    o = 1 - r;
    need(t >= rank_rd[r] + longint'(cfg.timing.ccd_s), "tCCD_S", c, t);
    need(t >= rank_wr[r] + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wtr_s), "tWTR_S", c, t);
    need(t >= rank_rd[o] + 8 + longint'(cfg.timing.rtrs), "rank to rank RD-RD", c, t);
    need(t >= rank_wr[o] + 8, "bus WR-RD other rank", c, t);
    need(t + longint'(cfg.timing.cl) >= rank_wr[o] + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.rtrs),
         "rank to rank WR-RD", c, t);
  endfunction

  function automatic void apply(qs_dfi_cmd_t c, longint t);
    int r;
    int g;
    int b;
    int o;
    longint rfc;
    r = c.rank;
    g = c.bg;
    b = r * BANKS_PER_RANK + g * NUM_BA + c.ba;
    o = 1 - r;
    rfc = (cfg.rh.ref_mode == REF_1X_AB) ? longint'(cfg.timing.rfc1) : longint'(cfg.timing.rfc2);
    count_cmd[c.cmd]++;

    need(r == 0 || cfg.rank2, "rank not configured", c, t);
    if (rank_pd[r]) need(c.cmd == CMD_PDX, "command in power-down", c, t);
    if (rank_sr[r]) need(c.cmd == CMD_SRX, "command in self-refresh", c, t);
    if (!(c.cmd inside {CMD_PDX, CMD_SRX})) begin
      need(t >= rank_block[r], "rank busy (tRFC, tRFM, tMRD, tMRR, tZQLAT, tXP, tXS)", c, t);
    end

    case (c.cmd)
      CMD_ACT: begin
        check_closed(b, c, t);
        need(t >= bank[b].act + longint'(cfg.timing.rc), "tRC", c, t);
        need(t >= bg_act[r][g] + longint'(cfg.timing.rrd_l), "tRRD_L", c, t);
        need(t >= rank_act[r][0] + longint'(cfg.timing.rrd_s), "tRRD_S", c, t);
        need(t >= rank_act[r][3] + longint'(cfg.timing.faw), "tFAW", c, t);
        need(t >= rank_sb[r] + longint'(cfg.timing.refsbrd), "tREFSBRD before ACT", c, t);
        bank[b].open = 1;
        bank[b].row = c.row;
        bank[b].act = t;
        bg_act[r][g] = t;
        for (int i = 3; i > 0; i--) rank_act[r][i] = rank_act[r][i-1];
        rank_act[r][0] = t;
      end
      CMD_RD, CMD_WR: begin
        need(bank[b].open && bank[b].row == c.row, "CAS to a bank not open on its row", c, t);
        need(t >= bank[b].act + longint'(cfg.timing.rcd), "tRCD", c, t);
        if (c.cmd == CMD_RD) begin
          need(t >= bg_rd[r][g] + longint'(cfg.timing.ccd_l), "tCCD_L", c, t);
          need(t >= bg_wr[r][g] + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wtr_l), "tWTR_L", c, t);
          check_read_bus(c, t);
        end else begin
          need(t >= bg_wr[r][g] + longint'(cfg.timing.ccd_l_wr), "tCCD_L_WR", c, t);
          need(t >= rank_wr[r] + longint'(cfg.timing.ccd_s), "tCCD_S_WR", c, t);
          need(t >= rank_rd[r] + longint'(cfg.timing.rtw), "tRTW", c, t);
          need(t >= rank_rd[o] + longint'(cfg.timing.rtw) + longint'(cfg.timing.rtrs), "rank to rank RD-WR", c, t);
          need(t >= rank_wr[o] + 8 + longint'(cfg.timing.rtrs), "rank to rank WR-WR", c, t);
        end
        if (c.cmd == CMD_RD) begin
          bank[b].rd = t;
          bg_rd[r][g] = t;
          rank_rd[r] = t;
          rank_pde[r] = lmax(rank_pde[r], t + read_to_pde());
        end else begin
          bank[b].wr = t;
          bg_wr[r][g] = t;
          rank_wr[r] = t;
          rank_pde[r] = lmax(rank_pde[r], t + write_to_pde());
        end
        // the internal precharge waits for every earlier access of the row, not only this one
        if (c.ap) begin
          bank[b].open = 0;
          bank[b].closed_at = bank_pre_ready(b);
        end
      end
      CMD_PRE: begin
        need(bank[b].open, "PRE to a closed bank", c, t);
        check_pre(b, c, t);
        bank[b].open = 0;
        bank[b].closed_at = t;
      end
      CMD_PREAB: begin
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          if (bank[r*BANKS_PER_RANK+i].open) begin
            check_pre(r * BANKS_PER_RANK + i, c, t);
            bank[r*BANKS_PER_RANK+i].open = 0;
            bank[r*BANKS_PER_RANK+i].closed_at = t;
          end
        end
      end
      CMD_REFAB, CMD_RFMAB, CMD_SRE: begin
        for (int i = 0; i < BANKS_PER_RANK; i++) check_closed(r * BANKS_PER_RANK + i, c, t);
        if (c.cmd == CMD_REFAB) rank_block[r] = t + rfc;
        else if (c.cmd == CMD_RFMAB) rank_block[r] = t + longint'(cfg.timing.rfmab);
        else begin
          rank_sr[r] = 1;
          rank_sleep[r] = t;
        end
      end
      CMD_REFSB, CMD_RFMSB: begin
        need(t >= rank_sb[r] + longint'(cfg.timing.refsbrd), "tREFSBRD between same-bank refreshes", c, t);
        for (int i = 0; i < NUM_BG; i++) begin
          int sb;
          sb = r * BANKS_PER_RANK + i * NUM_BA + c.ba;
          check_closed(sb, c, t);
          bank[sb].busy_until = t + ((c.cmd == CMD_REFSB) ? longint'(cfg.timing.rfcsb) : longint'(cfg.timing.rfmsb));
        end
        rank_sb[r] = t;
      end
      CMD_MRW: rank_block[r] = t + longint'(cfg.timing.mrd);
      CMD_MRR: begin
        check_read_bus(c, t);
        rank_block[r] = t + longint'(cfg.timing.mrr);
        rank_rd[r] = t;
        rank_pde[r] = lmax(rank_pde[r], t + read_to_pde());
      end
      CMD_MPC: if (c.mpc_op == MPC_ZQCAL_LATCH) rank_block[r] = t + longint'(cfg.timing.zqlat);
      CMD_PDE: begin
        need(t >= rank_pde[r], "power-down entry before read data or write recovery ends", c, t);
        rank_pd[r] = 1;
        rank_sleep[r] = t;
      end
      CMD_PDX: begin
        need(rank_pd[r], "PDX outside power-down", c, t);
        need(t >= rank_sleep[r] + longint'(cfg.timing.pd), "tPD", c, t);
        rank_pd[r] = 0;
        rank_block[r] = t + longint'(cfg.timing.xp);
      end
      CMD_SRX: begin
        need(rank_sr[r], "SRX outside self-refresh", c, t);
        need(t >= rank_sleep[r] + longint'(cfg.timing.pd), "minimum self-refresh time", c, t);
        rank_sr[r] = 0;
        rank_block[r] = t + longint'(cfg.timing.xs);
      end
      default: fail("unexpected command", c, t);
    endcase
  endfunction

  // one command of each kind per cycle, and the ca slots never overlap
  function automatic void check_cycle(qs_dfi_cmd_t [NUM_SLOTS-1:0] s);
    int cas;
    int act;
    int pre;
    int maint;
    cas = 0;
    act = 0;
    pre = 0;
    maint = 0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (!s[i].valid) continue;
      if (i == 0 && spill) fail("slot 0 reserved by a spilled command", s[i], cycle * 8);
      if (i > 0 && s[i-1].valid && is_two(s[i-1].cmd)) fail("second slot occupied", s[i], cycle * 8 + i);
      case (s[i].cmd)
        CMD_RD, CMD_WR: cas++;
        CMD_ACT: act++;
        CMD_PRE: pre++;
        default: maint++;
      endcase
    end
    if (cas > 1 || act > 1 || pre > 1 || maint > 1) begin
      errors++;
      $display("TE-REF ERROR cycle %0d: more than one command of a kind", cycle);
    end
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (s[i].valid) apply(s[i], cycle * 8 + i);
    end
    spill = s[NUM_SLOTS-1].valid && is_two(s[NUM_SLOTS-1].cmd);
    if (spill) count_spill++;
  endfunction


  function automatic longint lmax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic int bank_of(qs_dfi_cmd_t c);
    return c.rank * BANKS_PER_RANK + c.bg * NUM_BA + c.ba;
  endfunction

  function automatic longint wr_end();
    return longint'(cfg.timing.cwl) + 8;
  endfunction

  // earliest ACT to a bank by its own history (tRC, tRP, refresh of the bank)
  function automatic longint bank_act_ready(int b);
    longint e;
    e = lmax(bank[b].act + longint'(cfg.timing.rc), bank[b].closed_at + longint'(cfg.timing.rp));
    return lmax(e, bank[b].busy_until);
  endfunction

  function automatic longint bank_pre_ready(int b);
    longint e;
    e = lmax(bank[b].act + longint'(cfg.timing.ras), bank[b].rd + longint'(cfg.timing.rtp));
    return lmax(e, bank[b].wr + wr_end() + longint'(cfg.timing.wr));
  endfunction

  // earliest burst read from a rank by the data bus rules
  function automatic longint read_bus_ready(int r);
    longint e;
    int o;
    o = 1 - r;
    e = lmax(rank_rd[r] + longint'(cfg.timing.ccd_s), rank_wr[r] + wr_end() + longint'(cfg.timing.wtr_s));
    e = lmax(e, rank_rd[o] + 8 + longint'(cfg.timing.rtrs));
    return lmax(e, rank_wr[o] + lmax(8, wr_end() + longint'(cfg.timing.rtrs) - longint'(cfg.timing.cl)));
  endfunction

  // earliest slot time of a command by the history of earlier cycles
  function automatic longint earliest(qs_dfi_cmd_t c);
    int r;
    int g;
    int b;
    int o;
    longint e;
    r = c.rank;
    g = c.bg;
    b = bank_of(c);
    o = 1 - r;
    e = rank_block[r];
    case (c.cmd)
      CMD_ACT: begin
        e = lmax(e, bank_act_ready(b));
        e = lmax(e, bg_act[r][g] + longint'(cfg.timing.rrd_l));
        e = lmax(e, rank_act[r][0] + longint'(cfg.timing.rrd_s));
        e = lmax(e, rank_act[r][3] + longint'(cfg.timing.faw));
        e = lmax(e, rank_sb[r] + longint'(cfg.timing.refsbrd));
      end
      CMD_RD: begin
        e = lmax(e, bank[b].act + longint'(cfg.timing.rcd));
        e = lmax(e, bg_rd[r][g] + longint'(cfg.timing.ccd_l));
        e = lmax(e, bg_wr[r][g] + wr_end() + longint'(cfg.timing.wtr_l));
        e = lmax(e, read_bus_ready(r));
      end
      CMD_WR: begin
        e = lmax(e, bank[b].act + longint'(cfg.timing.rcd));
        e = lmax(e, bg_wr[r][g] + longint'(cfg.timing.ccd_l_wr));
        e = lmax(e, rank_wr[r] + longint'(cfg.timing.ccd_s));
        e = lmax(e, rank_rd[r] + longint'(cfg.timing.rtw));
        e = lmax(e, rank_rd[o] + longint'(cfg.timing.rtw) + longint'(cfg.timing.rtrs));
        e = lmax(e, rank_wr[o] + 8 + longint'(cfg.timing.rtrs));
      end
      CMD_PRE: e = lmax(e, bank_pre_ready(b));
      CMD_PREAB: begin
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          if (bank[r*BANKS_PER_RANK+i].open) e = lmax(e, bank_pre_ready(r * BANKS_PER_RANK + i));
        end
      end
      CMD_REFAB, CMD_RFMAB, CMD_SRE: begin
        for (int i = 0; i < BANKS_PER_RANK; i++) e = lmax(e, bank_act_ready(r * BANKS_PER_RANK + i));
      end
      CMD_REFSB, CMD_RFMSB: begin
        e = lmax(e, rank_sb[r] + longint'(cfg.timing.refsbrd));
        for (int i = 0; i < NUM_BG; i++) e = lmax(e, bank_act_ready(r * BANKS_PER_RANK + i * NUM_BA + c.ba));
      end
      CMD_MRR: e = lmax(e, read_bus_ready(r));
      CMD_PDE: e = lmax(e, rank_pde[r]);
      CMD_PDX, CMD_SRX: e = rank_sleep[r] + longint'(cfg.timing.pd);
      default: ;
    endcase
    return e;
  endfunction

  // the command kind each pick position carries
  function automatic bit kind_fits(int k, qs_cmd_e cmd);
    case (k)
      TE_REQ_CAS: return cmd inside {CMD_RD, CMD_WR};
      TE_REQ_ACT: return cmd == CMD_ACT;
      TE_REQ_PRE: return cmd == CMD_PRE;
      default:
      return cmd inside {CMD_PREAB, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, CMD_MRW, CMD_MRR,
                         CMD_MPC, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX};
    endcase
  endfunction

  // bank and power state allow the command
  function automatic bit state_allows(qs_dfi_cmd_t c);
    int r;
    int b;
    bit ok;
    r = c.rank;
    b = bank_of(c);
    if (r != 0 && !cfg.rank2) return 0;
    if (rank_pd[r] && c.cmd != CMD_PDX) return 0;
    if (rank_sr[r] && c.cmd != CMD_SRX) return 0;
    ok = 1;
    case (c.cmd)
      CMD_ACT: ok = !bank[b].open;
      CMD_RD, CMD_WR: ok = bank[b].open && bank[b].row == c.row;
      CMD_PRE: ok = bank[b].open;
      CMD_REFAB, CMD_RFMAB, CMD_SRE: begin
        for (int i = 0; i < BANKS_PER_RANK; i++) if (bank[r*BANKS_PER_RANK+i].open) ok = 0;
      end
      CMD_REFSB, CMD_RFMSB: begin
        for (int i = 0; i < NUM_BG; i++) if (bank[r*BANKS_PER_RANK+i*NUM_BA+c.ba].open) ok = 0;
      end
      CMD_PDX: ok = rank_pd[r];
      CMD_SRX: ok = rank_sr[r];
      default: ;
    endcase
    return ok;
  endfunction

  // place the picks in order, each at its earliest free slot, as the design description states
  function automatic void predict(qs_dfi_cmd_t p[TE_NUM_REQ], longint base, output bit ok[TE_NUM_REQ],
                                  output int at[TE_NUM_REQ]);
    bit busy[NUM_SLOTS+1];
    foreach (busy[s]) busy[s] = 0;
    busy[0] = spill;
    for (int k = 0; k < TE_NUM_REQ; k++) begin
      bit legal;
      bit two;
      int first;
      longint e;
      ok[k] = 0;
      at[k] = -1;
      legal = p[k].valid && kind_fits(k, p[k].cmd) && state_allows(p[k]);
      if (p[k].valid && !state_allows(p[k]) && (rank_pd[p[k].rank] || rank_sr[p[k].rank])) count_sleep_refused++;
      e = earliest(p[k]);
      two = is_two(p[k].cmd);
      first = 0;
      for (int j = 0; j < k; j++) begin
        if (!ok[j]) continue;
        if (k != TE_REQ_MAINT && bank_of(p[j]) == bank_of(p[k])) begin
          legal = 0;
          count_bank_veto++;
        end
        if (k != TE_REQ_MAINT && p[j].rank == p[k].rank && p[j].bg == p[k].bg) count_group_pair++;
        if (k == TE_REQ_MAINT && p[j].rank == p[k].rank) begin
          if (p[k].cmd inside {CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_REFSB, CMD_RFMSB} &&
              (p[j].cmd inside {CMD_ACT, CMD_PRE} || (p[j].cmd inside {CMD_RD, CMD_WR} && p[j].ap))) begin
            legal = 0;
            count_refresh_veto++;
          end
        end
        if (k == TE_REQ_MAINT && p[k].cmd == CMD_MRR && p[j].cmd inside {CMD_RD, CMD_WR}) begin
          longint gap;
          bit same;
          same = p[j].rank == p[k].rank;
          if (p[j].cmd == CMD_RD) gap = same ? longint'(cfg.timing.ccd_s) : 8 + longint'(cfg.timing.rtrs);
          else if (same) gap = wr_end() + longint'(cfg.timing.wtr_s);
          else gap = lmax(8, wr_end() + longint'(cfg.timing.rtrs) - longint'(cfg.timing.cl));
          e = lmax(e, base + at[j] + gap);
          count_mrr_bound++;
        end
        if (k == TE_REQ_MAINT && p[k].cmd == CMD_PDE && p[j].rank == p[k].rank &&
            p[j].cmd inside {CMD_RD, CMD_WR}) begin
          e = lmax(e, base + at[j] + ((p[j].cmd == CMD_RD) ? read_to_pde() : write_to_pde()));
          count_pde_bound++;
        end
        if (k == TE_REQ_MAINT && p[j].rank == p[k].rank) begin
          if (p[k].cmd == CMD_PREAB) begin
            longint gap;
            gap = 0;
            if (p[j].cmd == CMD_ACT) gap = longint'(cfg.timing.ras);
            if (p[j].cmd == CMD_RD) gap = longint'(cfg.timing.rtp);
            if (p[j].cmd == CMD_WR) gap = wr_end() + longint'(cfg.timing.wr);
            if (p[j].cmd inside {CMD_ACT, CMD_RD, CMD_WR}) begin
              e = lmax(e, base + at[j] + gap);
              count_preab_bound++;
            end
          end
        end
      end
      // maintenance follows the picks of its own rank, except a same-bank refresh
      if (k == TE_REQ_MAINT && !(p[k].cmd inside {CMD_REFSB, CMD_RFMSB})) begin
        for (int j = 0; j < k; j++) begin
          if (ok[j] && p[j].rank == p[k].rank && at[j] + (is_two(p[j].cmd) ? 2 : 1) > first) begin
            first = at[j] + (is_two(p[j].cmd) ? 2 : 1);
          end
        end
      end
      if (!legal) continue;
      for (int s = first; s < NUM_SLOTS; s++) begin
        if (base + s >= e && !busy[s] && !(two && busy[s+1])) begin
          ok[k] = 1;
          at[k] = s;
          busy[s] = 1;
          if (two) busy[s+1] = 1;
          if (k == TE_REQ_MAINT) begin
            for (int j = 0; j < k; j++) if (ok[j] && at[j] > s) count_maint_early++;
          end
          break;
        end
      end
    end
  endfunction

  // hints for the next cycle from the history seen so far
  function automatic void check_hints(longint base);
    for (int b = 0; b < NUM_BANKS; b++) begin
      qs_dfi_cmd_t c;
      bit awake;
      bit want[4];
      bit got[4];
      string names[4] = '{"act", "rd", "wr", "pre"};
      qs_cmd_e kinds[4] = '{CMD_ACT, CMD_RD, CMD_WR, CMD_PRE};
      c = '0;
      c.rank = RANK_W'(b / BANKS_PER_RANK);
      c.bg = BG_W'((b / NUM_BA) % NUM_BG);
      c.ba = BA_W'(b % NUM_BA);
      awake = !rank_pd[c.rank] && !rank_sr[c.rank];
      got = '{act_rdy[b], rd_rdy[b], wr_rdy[b], pre_rdy[b]};
      for (int i = 0; i < 4; i++) begin
        c.cmd = kinds[i];
        want[i] = awake && earliest(c) <= base + longint'(2 * NUM_SLOTS - 1);
        if (want[i] != got[i]) begin
          errors++;
          $display("TE-REF ERROR cycle %0d: %s hint of bank %0d is %0d, expected %0d", cycle, names[i], b,
                   got[i], want[i]);
        end
      end
    end
    count_hint_cycles++;
  endfunction

  // the picks of this cycle against what the model places
  function automatic void check_picks(longint base);
    qs_dfi_cmd_t p[TE_NUM_REQ];
    bit ok[TE_NUM_REQ];
    int at[TE_NUM_REQ];
    for (int k = 0; k < TE_NUM_REQ; k++) p[k] = req[k];
    predict(p, base, ok, at);
    for (int k = 0; k < TE_NUM_REQ; k++) begin
      if (ok[k] != placed[k]) begin
        errors++;
        $display("TE-REF ERROR cycle %0d: pick %0d (%s r%0d bg%0d ba%0d) placed %0d, expected %0d", cycle, k,
                 p[k].cmd.name(), p[k].rank, p[k].bg, p[k].ba, placed[k], ok[k]);
      end
    end
    foreach (expect_slots[s]) expect_slots[s] = '0;
    for (int k = 0; k < TE_NUM_REQ; k++) if (ok[k]) expect_slots[at[k]] = p[k];
    expect_valid = 1;
  endfunction

  function automatic void check_expected(qs_dfi_cmd_t [NUM_SLOTS-1:0] s);
    if (!expect_valid) return;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (s[i] != expect_slots[i]) begin
        errors++;
        $display("TE-REF ERROR cycle %0d slot %0d: %s on the slot, %s expected", cycle, i,
                 s[i].valid ? s[i].cmd.name() : "nothing",
                 expect_slots[i].valid ? expect_slots[i].cmd.name() : "nothing");
      end
    end
  endfunction

  function automatic bit bank_open(int b);
    return bank[b].open;
  endfunction

  function automatic int bank_row(int b);
    return bank[b].row;
  endfunction

  initial begin
    errors = 0;
    cycle = 0;
    count_spill = 0;
    count_group_pair = 0;
    count_bank_veto = 0;
    count_refresh_veto = 0;
    count_preab_bound = 0;
    count_mrr_bound = 0;
    count_maint_early = 0;
    count_pde_bound = 0;
    count_sleep_refused = 0;
    count_hint_cycles = 0;
    clear();
  end

  // the slots seen now were placed in the previous cycle, so picks of this cycle land in the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
    end else begin
      check_expected(slots);
      check_cycle(slots);
      check_hints((cycle + 1) * 8);
      check_picks((cycle + 1) * 8);
      cycle++;
    end
  end

endmodule
