package tb_te_ref_pkg;
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;

  localparam longint NEVER = -64'sd1000000000;

  // per-bank command kinds
  localparam int K_ACT = 0;
  localparam int K_RD = 1;
  localparam int K_WR = 2;
  localparam int K_PRE = 3;
  localparam int NUM_KINDS = 4;

  // maintenance kinds, one legal bit each per rank (refsb and rfmsb per bank index)
  localparam int M_REFAB = 0;
  localparam int M_RFMAB = 1;
  localparam int M_REFSB = 2;
  localparam int M_RFMSB = 3;
  localparam int M_PREAB = 4;
  localparam int M_MRW = 5;
  localparam int M_MRR = 6;
  localparam int M_MPC = 7;
  localparam int M_PDE = 8;
  localparam int M_PDX = 9;
  localparam int M_SRE = 10;
  localparam int M_SRX = 11;
  localparam int NUM_MAINT = 12;

  // rules, named in mismatch reports
  typedef enum int {
    R_NONE,
    R_RC,
    R_RP,
    R_RP_AB,
    R_RP_AUTO,
    R_RRD_L,
    R_RRD_S,
    R_FAW,
    R_RCD,
    R_RAS,
    R_RTP,
    R_WR,
    R_CCD_L,
    R_CCD_S,
    R_CCD_L_WR,
    R_WTR_L,
    R_WTR_S,
    R_RTW,
    R_RTRS_RD,
    R_RTRS_WR,
    R_RTRS_WR_RD,
    R_RFC,
    R_RFCSB,
    R_REFSBRD,
    R_RFMAB,
    R_RFMSB,
    R_MRD,
    R_MRR,
    R_ZQLAT,
    R_ZQCAL,
    R_XP,
    R_XS,
    R_PD,
    R_PDE_RD,
    R_PDE_WR,
    R_PDE_FIXED
  } rule_e;

  function automatic string kind_name(int kind);
    case (kind)
      K_ACT:   return "ACT";
      K_RD:    return "RD";
      K_WR:    return "WR";
      K_PRE:   return "PRE";
      default: return "?";
    endcase
  endfunction

  function automatic string maint_name(int kind);
    string names[NUM_MAINT] = '{
        "REFab", "RFMab", "REFsb", "RFMsb", "PREab", "MRW", "MRR", "MPC", "PDE", "PDX", "SRE", "SRX"
    };
    return names[kind];
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  class tb_te_model;
    qs_timing_cfg_t tm;
    bit rank2;
    qs_ref_mode_e ref_mode;

    // the tZQCAL wait is kept out of the mpc bit unless set, because that bit covers start and latch alike
    bit mpc_gates_zqcal;

    // tRFMsb also held against PREab, MRW, MRR, MPC and PDE of the rank

    // bank history, nCK of the first slot
    bit open[NUM_BANKS];
    logic [ROW_W-1:0] row[NUM_BANKS];
    longint act_t[NUM_BANKS];
    longint rd_t[NUM_BANKS];
    longint wr_t[NUM_BANKS];
    longint pre_t[NUM_BANKS];
    longint auto_pre_t[NUM_BANKS];

    // bank-group history
    longint grp_act_t[NUM_GROUPS];
    longint grp_rd_t[NUM_GROUPS];
    longint grp_wr_t[NUM_GROUPS];

    // rank history
    longint faw_t[NUM_RANKS][4];
    longint rank_act_t[NUM_RANKS];
    longint rank_pre_t[NUM_RANKS];
    longint rank_rd_t[NUM_RANKS];
    longint rank_wr_t[NUM_RANKS];
    longint mrr_t[NUM_RANKS];
    longint mrw_t[NUM_RANKS];
    longint preab_t[NUM_RANKS];
    longint refab_t[NUM_RANKS];
    longint rfmab_t[NUM_RANKS];
    longint refsb_t[NUM_RANKS][NUM_BA];
    longint rfmsb_t[NUM_RANKS][NUM_BA];
    longint zq_start_t[NUM_RANKS];
    longint zq_latch_t[NUM_RANKS];
    longint pde_t[NUM_RANKS];
    longint pdx_t[NUM_RANKS];
    longint sre_t[NUM_RANKS];
    longint srx_t[NUM_RANKS];
    bit zq_pending[NUM_RANKS];
    bit refab_owed[NUM_RANKS];
    qs_pwr_state_e pwr[NUM_RANKS];

    // one rule lengthened by 1 nCK, to show that the tests reach its boundary
    int lengthened_rule;

    // binding rule of the last earliest-time evaluation
    longint best;
    rule_e best_rule;
    bit queue_rules_only;

    function new();
      mpc_gates_zqcal = 1'b0;
      lengthened_rule = -1;
      clear();
    endfunction

    function void set_cfg(qs_cfg_t cfg);
      tm = cfg.timing;
      rank2 = cfg.rank2;
      ref_mode = cfg.rh.ref_mode;
    endfunction

    // reset: every bank closed, no rule running, every rank active
    function void clear();
      for (int b = 0; b < NUM_BANKS; b++) begin
        open[b] = 1'b0;
        row[b] = '0;
        act_t[b] = NEVER;
        rd_t[b] = NEVER;
        wr_t[b] = NEVER;
        pre_t[b] = NEVER;
        auto_pre_t[b] = NEVER;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        grp_act_t[g] = NEVER;
        grp_rd_t[g] = NEVER;
        grp_wr_t[g] = NEVER;
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int i = 0; i < 4; i++) faw_t[r][i] = NEVER;
        for (int i = 0; i < NUM_BA; i++) begin
          refsb_t[r][i] = NEVER;
          rfmsb_t[r][i] = NEVER;
        end
        rank_act_t[r] = NEVER;
        rank_pre_t[r] = NEVER;
        rank_rd_t[r] = NEVER;
        rank_wr_t[r] = NEVER;
        mrr_t[r] = NEVER;
        mrw_t[r] = NEVER;
        preab_t[r] = NEVER;
        refab_t[r] = NEVER;
        rfmab_t[r] = NEVER;
        zq_start_t[r] = NEVER;
        zq_latch_t[r] = NEVER;
        pde_t[r] = NEVER;
        pdx_t[r] = NEVER;
        sre_t[r] = NEVER;
        srx_t[r] = NEVER;
        zq_pending[r] = 1'b0;
        refab_owed[r] = 1'b0;
        pwr[r] = PWR_ACTIVE;
      end
    endfunction

    // rule lengths in nCK
    function longint rfc();
      return (ref_mode == REF_1X_AB) ? longint'(tm.rfc1) : longint'(tm.rfc2);
    endfunction

    function longint wr_recovery();
      return longint'(tm.cwl) + 8 + longint'(tm.wr);
    endfunction

    function longint wtr_l();
      return longint'(tm.cwl) + 8 + longint'(tm.wtr_l);
    endfunction

    function longint wtr_s();
      return longint'(tm.cwl) + 8 + longint'(tm.wtr_s);
    endfunction

    function longint wr_to_rd_other_rank();
      return longint'(tm.cwl) + 8 + longint'(tm.rtrs) - longint'(tm.cl);
    endfunction

    // geometry
    function int rank_of(int b);
      return b / BANKS_PER_RANK;
    endfunction

    function int group_of(int b);
      return b / NUM_BA;
    endfunction

    function int ba_of(int b);
      return b % NUM_BA;
    endfunction

    function bit present(int r);
      return (r == 0) || rank2;
    endfunction

    function bit awake(int r);
      return present(r) && (pwr[r] == PWR_ACTIVE);
    endfunction

    // earliest-time accumulation
    function void start();
      best = NEVER;
      best_rule = R_NONE;
    endfunction

    // rules that refresh, mode-register and power commands start, which quiescence ignores
    function bit maint_rule(rule_e rule);
      return rule inside {R_RFC, R_RFCSB, R_REFSBRD, R_RFMAB, R_RFMSB, R_MRD, R_MRR, R_ZQLAT, R_ZQCAL,
                          R_XP, R_XS, R_PD, R_PDE_FIXED};
    endfunction

    function void term(longint t, longint len, rule_e rule);
      if (t == NEVER) return;
      if (queue_rules_only && maint_rule(rule)) return;
      if (int'(rule) == lengthened_rule) len++;
      if (t + len > best) begin
        best = t + len;
        best_rule = rule;
      end
    endfunction

    // rules from any command to the rank
    function void rank_terms(int r);
      term(refab_t[r], rfc(), R_RFC);
      term(rfmab_t[r], longint'(tm.rfmab), R_RFMAB);
      term(mrw_t[r], longint'(tm.mrd), R_MRD);
      term(mrr_t[r], longint'(tm.mrr), R_MRR);
      term(zq_latch_t[r], longint'(tm.zqlat), R_ZQLAT);
      term(pdx_t[r], longint'(tm.xp), R_XP);
      term(srx_t[r], longint'(tm.xs), R_XS);
    endfunction

    // a same-bank rfm covers its index in every group, so it also holds the rank-wide commands
    function void sb_rank_terms(int r);
      for (int i = 0; i < NUM_BA; i++) term(rfmsb_t[r][i], longint'(tm.rfmsb), R_RFMSB);
    endfunction

    // every bank precharged for tRP and out of its same-bank refresh
    function void precharged_terms(int b);
      int r = rank_of(b);
      term(pre_t[b], longint'(tm.rp), R_RP);
      term(auto_pre_t[b], longint'(tm.rp), R_RP_AUTO);
      term(preab_t[r], longint'(tm.rp), R_RP_AB);
      term(refsb_t[r][ba_of(b)], longint'(tm.rfcsb), R_RFCSB);
      term(rfmsb_t[r][ba_of(b)], longint'(tm.rfmsb), R_RFMSB);
    endfunction

    // data-bus rules for a read burst of rank r, group g (g < 0 for MRR, which has no group)
    function void read_bus_terms(int r, int g);
      int o = 1 - r;
      for (int h = 0; h < NUM_BG; h++) begin
        int gg = r * NUM_BG + h;
        if (gg == g) begin
          term(grp_rd_t[gg], longint'(tm.ccd_l), R_CCD_L);
          term(grp_wr_t[gg], wtr_l(), R_WTR_L);
        end else begin
          term(grp_rd_t[gg], longint'(tm.ccd_s), R_CCD_S);
          term(grp_wr_t[gg], wtr_s(), R_WTR_S);
        end
      end
      term(mrr_t[r], longint'(tm.ccd_s), R_CCD_S);
      term(rank_rd_t[o], 8 + longint'(tm.rtrs), R_RTRS_RD);
      term(mrr_t[o], 8 + longint'(tm.rtrs), R_RTRS_RD);
      term(rank_wr_t[o], wr_to_rd_other_rank(), R_RTRS_WR_RD);
    endfunction

    // earliest nCK of a command to bank b, whatever the bank state
    function longint earliest_bank(int kind, int b);
      int r = rank_of(b);
      int g = group_of(b);
      int o = 1 - r;
      start();
      rank_terms(r);
      case (kind)
        K_ACT: begin
          term(act_t[b], longint'(tm.rc), R_RC);
          term(pre_t[b], longint'(tm.rp), R_RP);
          term(preab_t[r], longint'(tm.rp), R_RP_AB);
          term(auto_pre_t[b], longint'(tm.rp), R_RP_AUTO);
          for (int h = 0; h < NUM_BG; h++) begin
            int gg = r * NUM_BG + h;
            if (gg == g) term(grp_act_t[gg], longint'(tm.rrd_l), R_RRD_L);
            else term(grp_act_t[gg], longint'(tm.rrd_s), R_RRD_S);
          end
          term(faw_t[r][3], longint'(tm.faw), R_FAW);
          for (int i = 0; i < NUM_BA; i++) begin
            if (i == ba_of(b)) term(refsb_t[r][i], longint'(tm.rfcsb), R_RFCSB);
            else term(refsb_t[r][i], longint'(tm.refsbrd), R_REFSBRD);
          end
          term(rfmsb_t[r][ba_of(b)], longint'(tm.rfmsb), R_RFMSB);
        end
        K_RD: begin
          term(act_t[b], longint'(tm.rcd), R_RCD);
          read_bus_terms(r, g);
        end
        K_WR: begin
          term(act_t[b], longint'(tm.rcd), R_RCD);
          for (int h = 0; h < NUM_BG; h++) begin
            int gg = r * NUM_BG + h;
            if (gg == g) begin
              term(grp_wr_t[gg], longint'(tm.ccd_l), R_CCD_L);
              term(grp_wr_t[gg], longint'(tm.ccd_l_wr), R_CCD_L_WR);
            end else begin
              term(grp_wr_t[gg], longint'(tm.ccd_s), R_CCD_S);
            end
          end
          term(rank_wr_t[o], 8 + longint'(tm.rtrs), R_RTRS_WR);
          term(rank_rd_t[r], longint'(tm.rtw), R_RTW);
          term(rank_rd_t[o], longint'(tm.rtw), R_RTW);
          term(mrr_t[r], longint'(tm.rtw), R_RTW);
          term(mrr_t[o], longint'(tm.rtw), R_RTW);
        end
        default: begin
          term(act_t[b], longint'(tm.ras), R_RAS);
          term(rd_t[b], longint'(tm.rtp), R_RTP);
          term(wr_t[b], wr_recovery(), R_WR);
        end
      endcase
      return best;
    endfunction

    // earliest nCK of a maintenance command to rank r (ba for the same-bank kinds)
    function longint earliest_maint(int kind, int r, int ba);
      int o = 1 - r;
      start();
      rank_terms(r);
      if (kind == M_PREAB || kind == M_MRW || kind == M_MRR || kind == M_MPC || kind == M_PDE)
        sb_rank_terms(r);
      case (kind)
        M_REFAB, M_RFMAB, M_SRE: begin
          for (int b = r * BANKS_PER_RANK; b < (r + 1) * BANKS_PER_RANK; b++) precharged_terms(b);
        end
        M_REFSB, M_RFMSB: begin
          for (int h = 0; h < NUM_BG; h++) precharged_terms(r * BANKS_PER_RANK + h * NUM_BA + ba);
        end
        M_PREAB: begin
          for (int b = r * BANKS_PER_RANK; b < (r + 1) * BANKS_PER_RANK; b++) begin
            if (open[b]) begin
              term(act_t[b], longint'(tm.ras), R_RAS);
              term(rd_t[b], longint'(tm.rtp), R_RTP);
              term(wr_t[b], wr_recovery(), R_WR);
            end
          end
        end
        M_MRR: read_bus_terms(r, -1);
        M_MPC: begin
          if (mpc_gates_zqcal && zq_pending[r]) term(zq_start_t[r], longint'(tm.zqcal), R_ZQCAL);
        end
        M_PDE: begin
          term(rank_rd_t[r], longint'(tm.cl) + 9, R_PDE_RD);
          term(mrr_t[r], longint'(tm.cl) + 9, R_PDE_RD);
          term(rank_wr_t[r], wr_recovery() + 1, R_PDE_WR);
          term(rank_act_t[r], 9, R_PDE_FIXED);
          term(rank_pre_t[r], 9, R_PDE_FIXED);
          term(preab_t[r], 9, R_PDE_FIXED);
          for (int i = 0; i < NUM_BA; i++) begin
            term(refsb_t[r][i], 9, R_PDE_FIXED);
            term(rfmsb_t[r][i], 9, R_PDE_FIXED);
          end
        end
        M_PDX: term(pde_t[r], longint'(tm.pd), R_PD);
        M_SRX: term(sre_t[r], longint'(tm.pd), R_PD);
        default: ;
      endcase
      return best;
    endfunction

    // slot of each kind
    function int bank_slot(int kind);
      case (kind)
        K_ACT:   return int'(SLOT_ACT);
        K_PRE:   return int'(SLOT_PRE);
        default: return int'(SLOT_CAS);
      endcase
    endfunction

    function int maint_slot(int kind);
      return (kind == M_MRR) ? int'(SLOT_CAS) : int'(SLOT_MAINT);
    endfunction

    // bank state and power state part of a verdict
    function bit bank_state_ok(int kind, int b);
      if (!awake(rank_of(b)) || refab_owed[rank_of(b)]) return 1'b0;
      return (kind == K_ACT) ? !open[b] : open[b];
    endfunction

    function bit maint_state_ok(int kind, int r, int ba);
      if (!present(r)) return 1'b0;
      case (kind)
        M_PDX: return pwr[r] == PWR_DOWN;
        M_SRX: return pwr[r] == PWR_SELF_REFRESH;
        default: ;
      endcase
      if (pwr[r] != PWR_ACTIVE) return 1'b0;

      // the first command to a rank after its SRX is a REFab
      if (refab_owed[r] && kind != M_REFAB) return 1'b0;
      case (kind)
        M_REFAB, M_RFMAB, M_SRE: begin
          for (int b = r * BANKS_PER_RANK; b < (r + 1) * BANKS_PER_RANK; b++) if (open[b]) return 1'b0;
        end
        M_REFSB, M_RFMSB: begin
          for (int h = 0; h < NUM_BG; h++) if (open[r * BANKS_PER_RANK + h * NUM_BA + ba]) return 1'b0;
        end
        default: ;
      endcase
      return 1'b1;
    endfunction

    // verdict for cycle t: legal when issued in cycle t against the history so far
    function bit bank_legal(int kind, int b, longint t);
      if (!bank_state_ok(kind, b)) return 1'b0;
      return earliest_bank(kind, b) <= 8 * t + bank_slot(kind);
    endfunction

    function bit maint_legal(int kind, int r, int ba, longint t);
      if (!maint_state_ok(kind, r, ba)) return 1'b0;
      return earliest_maint(kind, r, ba) <= 8 * t + maint_slot(kind);
    endfunction

    // every bank closed, and no rule of the history still running in cycle t apart from those
    // that refresh, mode-register and power commands start
    function bit all_idle(longint t);
      bit idle = 1'b1;
      queue_rules_only = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (open[b]) idle = 1'b0;
        for (int k = 0; k < NUM_KINDS; k++) begin
          if (earliest_bank(k, b) > 8 * t + bank_slot(k)) idle = 1'b0;
        end
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int k = 0; k < NUM_MAINT; k++) begin
          for (int i = 0; i < ((k == M_REFSB || k == M_RFMSB) ? NUM_BA : 1); i++) begin
            if (earliest_maint(k, r, i) > 8 * t + maint_slot(k)) idle = 1'b0;
          end
        end
      end
      queue_rules_only = 1'b0;
      return idle;
    endfunction

    // commands issued in cycle t
    function void issue_cas(longint t, int b, bit is_wr, bit ap);
      longint n = 8 * t + longint'(SLOT_CAS);
      int r = rank_of(b);
      int g = group_of(b);
      if (ap) begin
        // the bank precharges at the earliest nCK a PRE would be legal
        longint point = is_wr ? n + wr_recovery() : n + longint'(tm.rtp);
        if (act_t[b] != NEVER) point = max2(point, act_t[b] + longint'(tm.ras));
        if (rd_t[b] != NEVER) point = max2(point, rd_t[b] + longint'(tm.rtp));
        if (wr_t[b] != NEVER) point = max2(point, wr_t[b] + wr_recovery());
        auto_pre_t[b] = point;
        open[b] = 1'b0;
      end
      if (is_wr) begin
        wr_t[b] = n;
        grp_wr_t[g] = n;
        rank_wr_t[r] = n;
      end else begin
        rd_t[b] = n;
        grp_rd_t[g] = n;
        rank_rd_t[r] = n;
      end
    endfunction

    function void issue_act(longint t, int b, logic [ROW_W-1:0] new_row);
      longint n = 8 * t + longint'(SLOT_ACT);
      int r = rank_of(b);
      act_t[b] = n;
      grp_act_t[group_of(b)] = n;
      rank_act_t[r] = n;
      for (int i = 3; i > 0; i--) faw_t[r][i] = faw_t[r][i-1];
      faw_t[r][0] = n;
      open[b] = 1'b1;
      row[b] = new_row;
    endfunction

    function void issue_pre(longint t, int b);
      longint n = 8 * t + longint'(SLOT_PRE);
      pre_t[b] = n;
      rank_pre_t[rank_of(b)] = n;
      open[b] = 1'b0;
    endfunction

    function void issue_maint(longint t, qs_dfi_cmd_t cmd);
      longint n = 8 * t + longint'(SLOT_MAINT);
      int r = int'(cmd.rank);
      int ba = int'(cmd.ba);
      case (cmd.cmd)
        CMD_PREAB: begin
          preab_t[r] = n;
          for (int b = r * BANKS_PER_RANK; b < (r + 1) * BANKS_PER_RANK; b++) open[b] = 1'b0;
        end
        CMD_REFAB: begin
          refab_t[r] = n;
          refab_owed[r] = 1'b0;
        end
        CMD_RFMAB: rfmab_t[r] = n;
        CMD_REFSB: refsb_t[r][ba] = n;
        CMD_RFMSB: rfmsb_t[r][ba] = n;
        CMD_MRW:   mrw_t[r] = n;
        CMD_MRR:   mrr_t[r] = 8 * t + longint'(SLOT_CAS);
        CMD_MPC: begin
          if (cmd.mpc_op == MPC_ZQCAL_START) begin
            zq_start_t[r] = n;
            zq_pending[r] = 1'b1;
          end else if (cmd.mpc_op == MPC_ZQCAL_LATCH) begin
            zq_latch_t[r] = n;
            zq_pending[r] = 1'b0;
          end
        end
        CMD_PDE: begin
          pde_t[r] = n;
          pwr[r] = PWR_DOWN;
        end
        CMD_PDX: begin
          pdx_t[r] = n;
          pwr[r] = PWR_ACTIVE;
        end
        CMD_SRE: begin
          sre_t[r] = n;
          pwr[r] = PWR_SELF_REFRESH;
        end
        CMD_SRX: begin
          srx_t[r] = n;
          pwr[r] = PWR_ACTIVE;
          refab_owed[r] = 1'b1;
        end
        default: ;
      endcase
    endfunction

    function string rule_text();
      return best_rule.name();
    endfunction

  endclass

endpackage
