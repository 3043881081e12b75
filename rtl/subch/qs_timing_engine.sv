module qs_timing_engine
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    // the bundle goes to every unit whole, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // picks of this cycle in placement order (cas, act, pre, maintenance)
    input  qs_dfi_cmd_t [TE_NUM_REQ-1:0] sch_te_req,
    output logic        [TE_NUM_REQ-1:0] te_sch_placed,

    // per-bank readiness for the scheduler's first stage
    output logic [NUM_BANKS-1:0] te_sch_act_rdy,
    output logic [NUM_BANKS-1:0] te_sch_rd_rdy,
    output logic [NUM_BANKS-1:0] te_sch_wr_rdy,
    output logic [NUM_BANKS-1:0] te_sch_pre_rdy,

    // registered outputs
    output qs_dfi_cmd_t [NUM_SLOTS-1:0]            te_phy_slots,
    output logic        [NUM_BANKS-1:0]            te_cq_bank_open,
    output logic        [NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row,
    output logic                                   te_all_idle
);

  // programmed values widened to counter width
  logic [TE_T_W-1:0] t_rcd;
  logic [TE_T_W-1:0] t_rp;
  logic [TE_T_W-1:0] t_ras;
  logic [TE_T_W-1:0] t_rc;
  logic [TE_T_W-1:0] t_rtp;
  logic [TE_T_W-1:0] t_wr_rec;
  logic [TE_T_W-1:0] t_rrd_s;
  logic [TE_T_W-1:0] t_rrd_l;
  logic [TE_T_W-1:0] t_faw;
  logic [TE_T_W-1:0] t_ccd_s;
  logic [TE_T_W-1:0] t_ccd_l;
  logic [TE_T_W-1:0] t_ccd_l_wr;
  logic [TE_T_W-1:0] t_wtr_s;
  logic [TE_T_W-1:0] t_wtr_l;
  logic [TE_T_W-1:0] t_rtw;
  logic [TE_T_W-1:0] t_rtw_rank;
  logic [TE_T_W-1:0] t_burst_rank;
  logic [TE_T_W-1:0] t_wtr_rank;
  logic [TE_T_W-1:0] t_rfc;
  logic [TE_T_W-1:0] t_rfcsb;
  logic [TE_T_W-1:0] t_refsbrd;
  logic [TE_T_W-1:0] t_rfmab;
  logic [TE_T_W-1:0] t_rfmsb;
  logic [TE_T_W-1:0] t_mrd;
  logic [TE_T_W-1:0] t_mrr;
  logic [TE_T_W-1:0] t_zqlat;
  logic [TE_T_W-1:0] t_xp;
  logic [TE_T_W-1:0] t_xs;
  logic [TE_T_W-1:0] t_pd;
  logic [TE_T_W-1:0] t_wr_end;
  logic [TE_T_W-1:0] t_rd_pde;
  logic [TE_T_W-1:0] t_wr_pde;

  always_comb begin
    t_rcd = TE_T_W'(cfg.timing.rcd);
    t_rp = TE_T_W'(cfg.timing.rp);
    t_ras = TE_T_W'(cfg.timing.ras);
    t_rc = TE_T_W'(cfg.timing.rc);
    t_rtp = TE_T_W'(cfg.timing.rtp);
    t_rrd_s = TE_T_W'(cfg.timing.rrd_s);
    t_rrd_l = TE_T_W'(cfg.timing.rrd_l);
    t_faw = TE_T_W'(cfg.timing.faw);
    t_ccd_s = TE_T_W'(cfg.timing.ccd_s);
    t_ccd_l = TE_T_W'(cfg.timing.ccd_l);
    t_ccd_l_wr = TE_T_W'(cfg.timing.ccd_l_wr);
    t_rtw = TE_T_W'(cfg.timing.rtw);
    t_rtw_rank = TE_T_W'(cfg.timing.rtw) + TE_T_W'(cfg.timing.rtrs);
    t_burst_rank = TE_T_W'(NUM_SLOTS) + TE_T_W'(cfg.timing.rtrs);
    t_wr_end = TE_T_W'(cfg.timing.cwl) + TE_T_W'(NUM_SLOTS);
    t_wr_rec = t_wr_end + TE_T_W'(cfg.timing.wr);
    t_wtr_s = t_wr_end + TE_T_W'(cfg.timing.wtr_s);
    t_wtr_l = t_wr_end + TE_T_W'(cfg.timing.wtr_l);
    // a read of the other rank only has to keep its data one rank gap behind the
    // write data, and its command never comes closer than one burst
    if (t_wr_end + TE_T_W'(cfg.timing.rtrs) > TE_T_W'(cfg.timing.cl) + TE_T_W'(NUM_SLOTS)) begin
      t_wtr_rank = t_wr_end + TE_T_W'(cfg.timing.rtrs) - TE_T_W'(cfg.timing.cl);
    end else begin
      t_wtr_rank = TE_T_W'(NUM_SLOTS);
    end
    t_rfc = (cfg.rh.ref_mode == REF_1X_AB) ? TE_T_W'(cfg.timing.rfc1) : TE_T_W'(cfg.timing.rfc2);
    t_rfcsb = TE_T_W'(cfg.timing.rfcsb);
    t_refsbrd = TE_T_W'(cfg.timing.refsbrd);
    t_rfmab = TE_T_W'(cfg.timing.rfmab);
    t_rfmsb = TE_T_W'(cfg.timing.rfmsb);
    t_mrd = TE_T_W'(cfg.timing.mrd);
    t_mrr = TE_T_W'(cfg.timing.mrr);
    t_zqlat = TE_T_W'(cfg.timing.zqlat);
    t_xp = TE_T_W'(cfg.timing.xp);
    t_xs = TE_T_W'(cfg.timing.xs);
    t_pd = TE_T_W'(cfg.timing.pd);
    t_rd_pde = TE_T_W'(cfg.timing.cl) + TE_T_W'(NUM_SLOTS + 1);
    t_wr_pde = t_wr_rec + TE_T_W'(1'b1);
  end

  // state
  qs_te_bank_t  [ NUM_BANKS-1:0] bank_q;
  logic         [ NUM_BANKS-1:0] bank_idle_d;
  qs_te_group_t [NUM_GROUPS-1:0] group_q;
  qs_te_rank_t  [ NUM_RANKS-1:0] rank_q;
  qs_te_rank_t  [ NUM_RANKS-1:0] rank_d;
  logic                          spill_q;
  logic                          spill_d;

  // slot masks and hint bits of every counter
  qs_te_mask_t  [ NUM_BANKS-1:0] bank_act_mask;
  qs_te_mask_t  [ NUM_BANKS-1:0] bank_cas_mask;
  qs_te_mask_t  [ NUM_BANKS-1:0] bank_pre_mask;
  logic         [ NUM_BANKS-1:0] bank_act_hint;
  logic         [ NUM_BANKS-1:0] bank_cas_hint;
  logic         [ NUM_BANKS-1:0] bank_pre_hint;
  qs_te_mask_t  [NUM_GROUPS-1:0] group_act_mask;
  qs_te_mask_t  [NUM_GROUPS-1:0] group_rd_mask;
  qs_te_mask_t  [NUM_GROUPS-1:0] group_wr_mask;
  logic         [NUM_GROUPS-1:0] group_act_hint;
  logic         [NUM_GROUPS-1:0] group_rd_hint;
  logic         [NUM_GROUPS-1:0] group_wr_hint;
  qs_te_mask_t  [ NUM_RANKS-1:0] rank_act_mask;
  qs_te_mask_t  [ NUM_RANKS-1:0] rank_rd_mask;
  qs_te_mask_t  [ NUM_RANKS-1:0] rank_wr_mask;
  qs_te_mask_t  [ NUM_RANKS-1:0] rank_any_mask;
  qs_te_mask_t  [ NUM_RANKS-1:0] rank_exit_mask;
  qs_te_mask_t  [ NUM_RANKS-1:0] rank_pde_mask;
  qs_te_mask_t  [ NUM_RANKS-1:0] rank_faw_mask;
  logic         [ NUM_RANKS-1:0] rank_act_hint;
  logic         [ NUM_RANKS-1:0] rank_rd_hint;
  logic         [ NUM_RANKS-1:0] rank_wr_hint;
  logic         [ NUM_RANKS-1:0] rank_any_hint;
  logic         [ NUM_RANKS-1:0] rank_faw_hint;
  logic         [ NUM_RANKS-1:0] rank_asleep;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_act_mask[b] = te_slot_mask(bank_q[b].act);
      bank_cas_mask[b] = te_slot_mask(TE_T_W'(bank_q[b].cas));
      bank_pre_mask[b] = te_slot_mask(TE_T_W'(bank_q[b].pre));
      bank_act_hint[b] = te_hint(bank_q[b].act);
      bank_cas_hint[b] = te_hint(TE_T_W'(bank_q[b].cas));
      bank_pre_hint[b] = te_hint(TE_T_W'(bank_q[b].pre));
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_act_mask[g] = te_slot_mask(TE_T_W'(group_q[g].act));
      group_rd_mask[g]  = te_slot_mask(TE_T_W'(group_q[g].rd));
      group_wr_mask[g]  = te_slot_mask(TE_T_W'(group_q[g].wr));
      group_act_hint[g] = te_hint(TE_T_W'(group_q[g].act));
      group_rd_hint[g]  = te_hint(TE_T_W'(group_q[g].rd));
      group_wr_hint[g]  = te_hint(TE_T_W'(group_q[g].wr));
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      rank_act_mask[r]  = te_slot_mask(TE_T_W'(rank_q[r].act));
      rank_rd_mask[r]   = te_slot_mask(TE_T_W'(rank_q[r].rd));
      rank_wr_mask[r]   = te_slot_mask(TE_T_W'(rank_q[r].wr));
      rank_any_mask[r]  = te_slot_mask(rank_q[r].any);
      rank_exit_mask[r] = te_slot_mask(TE_T_W'(rank_q[r].exit));
      rank_pde_mask[r] = te_slot_mask(TE_T_W'(rank_q[r].pde));
      rank_faw_mask[r]  = te_slot_mask(TE_T_W'(rank_q[r].faw[FAW_DEPTH-1]));
      rank_act_hint[r]  = te_hint(TE_T_W'(rank_q[r].act));
      rank_rd_hint[r]   = te_hint(TE_T_W'(rank_q[r].rd));
      rank_wr_hint[r]   = te_hint(TE_T_W'(rank_q[r].wr));
      rank_any_hint[r]  = te_hint(rank_q[r].any);
      rank_faw_hint[r]  = te_hint(TE_T_W'(rank_q[r].faw[FAW_DEPTH-1]));
      rank_asleep[r]    = rank_q[r].power_down || rank_q[r].self_refresh;
    end
  end

  // whole-rank and same-bank maintenance bounds
  qs_te_mask_t [NUM_RANKS-1:0]             preab_mask;
  qs_te_mask_t [NUM_RANKS-1:0]             refab_mask;
  logic        [NUM_RANKS-1:0]             refab_closed;
  qs_te_mask_t [NUM_RANKS-1:0][NUM_BA-1:0] refsb_mask;
  logic        [NUM_RANKS-1:0][NUM_BA-1:0] refsb_closed;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      preab_mask[r]   = rank_any_mask[r];
      refab_mask[r]   = rank_any_mask[r];
      refab_closed[r] = 1'b1;
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        refsb_mask[r][a]   = rank_any_mask[r] & te_slot_mask(TE_T_W'(rank_q[r].sb));
        refsb_closed[r][a] = 1'b1;
      end
      for (int unsigned i = 0; i < BANKS_PER_RANK; i++) begin
        int unsigned b;
        b = r * BANKS_PER_RANK + i;
        if (bank_q[b].open) preab_mask[r] &= bank_pre_mask[b];
        refab_mask[r] &= bank_act_mask[b];
        refab_closed[r] &= !bank_q[b].open;
        refsb_mask[r][i%NUM_BA] &= bank_act_mask[b];
        refsb_closed[r][i%NUM_BA] &= !bank_q[b].open;
      end
    end
  end

  // readiness hints, legal by history at some slot of the next cycle
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic [GROUP_W-1:0] g;
      logic [RANK_W-1:0] r;
      logic awake;
      g = GROUP_W'(b / NUM_BA);
      r = RANK_W'(b / BANKS_PER_RANK);
      awake = !rank_asleep[r] && rank_any_hint[r];
      te_sch_act_rdy[b] = awake && bank_act_hint[b] && group_act_hint[g] && rank_act_hint[r] &&
                          rank_faw_hint[r];
      te_sch_rd_rdy[b] = awake && bank_cas_hint[b] && group_rd_hint[g] && rank_rd_hint[r];
      te_sch_wr_rdy[b] = awake && bank_cas_hint[b] && group_wr_hint[g] && rank_wr_hint[r];
      te_sch_pre_rdy[b] = awake && bank_pre_hint[b];
    end
  end

  // picks against the registers
  logic        [TE_NUM_REQ-1:0][ BANK_W-1:0] req_bank;
  logic        [TE_NUM_REQ-1:0][GROUP_W-1:0] req_group;
  logic        [TE_NUM_REQ-1:0]              legal;
  logic        [TE_NUM_REQ-1:0]              two_slot;
  qs_te_mask_t [TE_NUM_REQ-1:0]              need;

  // a pick in the wrong position is refused, the checker flags it
  always_comb begin
    for (int unsigned k = 0; k < TE_NUM_REQ; k++) begin
      logic [RANK_W-1:0] r;
      qs_cmd_e cmd;
      r = sch_te_req[k].rank;
      cmd = sch_te_req[k].cmd;
      req_bank[k] = {r, sch_te_req[k].bg, sch_te_req[k].ba};
      req_group[k] = {r, sch_te_req[k].bg};
      two_slot[k] = te_two_slot(cmd);
      legal[k] = sch_te_req[k].valid && ((r == '0) || cfg.rank2);
      if ((rank_q[r].power_down && cmd != CMD_PDX) || (rank_q[r].self_refresh && cmd != CMD_SRX)) begin
        legal[k] = 1'b0;
      end
    end
  end

  // the placement reads only the address and kind of each pick
  /* verilator lint_off UNUSEDSIGNAL */
  qs_dfi_cmd_t cas_req;
  qs_dfi_cmd_t act_req;
  qs_dfi_cmd_t pre_req;
  qs_dfi_cmd_t maint_req;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cas_req   = sch_te_req[TE_REQ_CAS];
  assign act_req   = sch_te_req[TE_REQ_ACT];
  assign pre_req   = sch_te_req[TE_REQ_PRE];
  assign maint_req = sch_te_req[TE_REQ_MAINT];

  logic        [NUM_BANKS-1:0] cas_row_hit;
  logic                        cas_kind;
  logic                        cas_open;
  logic                        act_open;
  logic                        pre_open;
  logic                        maint_ok;
  qs_te_mask_t                 maint_need;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      cas_row_hit[b] = bank_q[b].open && (bank_q[b].row == cas_req.row);
    end
    cas_kind   = (cas_req.cmd == CMD_RD) || (cas_req.cmd == CMD_WR);
    cas_open   = cas_row_hit[req_bank[TE_REQ_CAS]];
    act_open   = bank_q[req_bank[TE_REQ_ACT]].open;
    pre_open   = bank_q[req_bank[TE_REQ_PRE]].open;

    maint_ok   = 1'b1;
    maint_need = rank_any_mask[maint_req.rank];
    case (maint_req.cmd)
      CMD_PREAB: maint_need = preab_mask[maint_req.rank];
      CMD_REFAB, CMD_RFMAB, CMD_SRE: begin
        maint_ok   = refab_closed[maint_req.rank];
        maint_need = refab_mask[maint_req.rank];
      end
      CMD_REFSB, CMD_RFMSB: begin
        maint_ok   = refsb_closed[maint_req.rank][maint_req.ba];
        maint_need = refsb_mask[maint_req.rank][maint_req.ba];
      end
      // the mode register read returns a burst, so it follows the read rules of the data bus
      CMD_MRR: maint_need = rank_any_mask[maint_req.rank] & rank_rd_mask[maint_req.rank];
      // power-down entry waits for read data and write recovery of the rank
      CMD_PDE: maint_need = rank_any_mask[maint_req.rank] & rank_pde_mask[maint_req.rank];
      CMD_MRW, CMD_MPC: ;
      CMD_PDX: begin
        maint_ok   = rank_q[maint_req.rank].power_down;
        maint_need = rank_exit_mask[maint_req.rank];
      end
      CMD_SRX: begin
        maint_ok   = rank_q[maint_req.rank].self_refresh;
        maint_need = rank_exit_mask[maint_req.rank];
      end
      CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PRESB: maint_ok = 1'b0;
      default: maint_ok = 1'b0;
    endcase
  end

  logic [TE_NUM_REQ-1:0] legal_kind;

  always_comb begin
    legal_kind[TE_REQ_CAS] = legal[TE_REQ_CAS] && cas_kind && cas_open;
    legal_kind[TE_REQ_ACT] = legal[TE_REQ_ACT] && (act_req.cmd == CMD_ACT) && !act_open;
    legal_kind[TE_REQ_PRE] = legal[TE_REQ_PRE] && (pre_req.cmd == CMD_PRE) && pre_open;
    legal_kind[TE_REQ_MAINT] = legal[TE_REQ_MAINT] && maint_ok;

    need[TE_REQ_CAS] = bank_cas_mask[req_bank[TE_REQ_CAS]] & rank_any_mask[cas_req.rank];
    if (cas_req.cmd == CMD_WR) begin
      need[TE_REQ_CAS] &= group_wr_mask[req_group[TE_REQ_CAS]] & rank_wr_mask[cas_req.rank];
    end else begin
      need[TE_REQ_CAS] &= group_rd_mask[req_group[TE_REQ_CAS]] & rank_rd_mask[cas_req.rank];
    end
    need[TE_REQ_ACT] = bank_act_mask[req_bank[TE_REQ_ACT]] & group_act_mask[req_group[TE_REQ_ACT]] &
                       rank_act_mask[act_req.rank] & rank_any_mask[act_req.rank] &
                       rank_faw_mask[act_req.rank];
    need[TE_REQ_PRE] = bank_pre_mask[req_bank[TE_REQ_PRE]] & rank_any_mask[pre_req.rank];
    need[TE_REQ_MAINT] = maint_need;
  end

  // pairwise terms
  logic                                          act_after_cas_bank;
  logic                                          pre_after_cas_bank;
  logic                                          pre_after_act_bank;
  logic        [TE_REQ_MAINT-1:0]                maint_after;
  logic        [TE_REQ_MAINT-1:0]                maint_veto;
  logic        [TE_REQ_MAINT-1:0]                maint_bound;
  qs_te_mask_t [TE_REQ_MAINT-1:0][NUM_SLOTS-1:0] maint_bound_mask;

  always_comb begin
    logic refresh_kind;
    act_after_cas_bank = req_bank[TE_REQ_ACT] == req_bank[TE_REQ_CAS];
    pre_after_cas_bank = req_bank[TE_REQ_PRE] == req_bank[TE_REQ_CAS];
    pre_after_act_bank = req_bank[TE_REQ_PRE] == req_bank[TE_REQ_ACT];
    refresh_kind = maint_req.cmd inside {CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_REFSB, CMD_RFMSB};
    maint_bound_mask = '0;
    for (int unsigned j = 0; j < TE_REQ_MAINT; j++) begin
      qs_cmd_e prev;
      logic same_rank;
      logic [TE_T_W-1:0] gap;
      prev = sch_te_req[j].cmd;
      same_rank = sch_te_req[j].rank == maint_req.rank;
      // a same-bank refresh has no rule against the other picks of its rank
      maint_after[j] = same_rank && !(maint_req.cmd inside {CMD_REFSB, CMD_RFMSB});
      maint_veto[j] = same_rank && refresh_kind &&
                      ((prev == CMD_ACT) || (prev == CMD_PRE) ||
                       ((prev inside {CMD_RD, CMD_WR}) && sch_te_req[j].ap));
      maint_bound[j] = (same_rank && (maint_req.cmd == CMD_PREAB) &&
                        (prev inside {CMD_ACT, CMD_RD, CMD_WR})) ||
                       (same_rank && (maint_req.cmd == CMD_PDE) && (prev inside {CMD_RD, CMD_WR})) ||
                       ((maint_req.cmd == CMD_MRR) && (prev inside {CMD_RD, CMD_WR}));
      if (maint_req.cmd == CMD_MRR) begin
        if (prev == CMD_RD) gap = same_rank ? t_ccd_s : t_burst_rank;
        else gap = same_rank ? t_wtr_s : t_wtr_rank;
      end else if (maint_req.cmd == CMD_PDE) begin
        gap = (prev == CMD_RD) ? t_rd_pde : t_wr_pde;
      end else begin
        if (prev == CMD_ACT) gap = t_ras;
        else if (prev == CMD_RD) gap = t_rtp;
        else gap = t_wr_rec;
      end
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        maint_bound_mask[j][s] = te_gap_mask(gap, s);
      end
    end
  end

  // placement
  logic        [TE_NUM_REQ-1:0] placed;
  qs_te_mask_t [TE_NUM_REQ-1:0] placed_onehot;

  qs_te_place u_place (
      .spill_q           (spill_q),
      .legal             (legal_kind),
      .two_slot          (two_slot),
      .need              (need),
      .act_after_cas_bank(act_after_cas_bank),
      .pre_after_cas_bank(pre_after_cas_bank),
      .pre_after_act_bank(pre_after_act_bank),
      .maint_after       (maint_after),
      .maint_veto        (maint_veto),
      .maint_bound       (maint_bound),
      .maint_bound_mask  (maint_bound_mask),
      .placed            (placed),
      .placed_onehot     (placed_onehot),
      .spill_d           (spill_d)
  );

  assign te_sch_placed = placed;

  // values the placed commands write, moved to the next cycle
  logic            [TE_NUM_REQ-1:0][SLOT_W-1:0] slot;
  logic            [    TE_T_W-1:0]             cas_gap;
  logic            [    TE_T_W-1:0]             cas_bank_pre;
  logic            [    TE_T_W-1:0]             maint_bank_gap;
  qs_te_bank_upd_t                              bank_upd;

  always_comb begin
    for (int unsigned k = 0; k < TE_NUM_REQ; k++) slot[k] = te_encode(placed_onehot[k]);

    cas_gap = (cas_req.cmd == CMD_RD) ? t_rtp : t_wr_rec;
    cas_bank_pre = TE_T_W'(bank_q[req_bank[TE_REQ_CAS]].pre);

    if (maint_req.cmd == CMD_PREAB) maint_bank_gap = t_rp;
    else if (maint_req.cmd == CMD_REFSB) maint_bank_gap = t_rfcsb;
    else maint_bank_gap = t_rfmsb;

    bank_upd.act_row = act_req.row;
    bank_upd.act_cas = TE_SHORT_W'(te_after(slot[TE_REQ_ACT], t_rcd));
    bank_upd.act_pre = TE_MID_W'(te_after(slot[TE_REQ_ACT], t_ras));
    bank_upd.act_act = te_after(slot[TE_REQ_ACT], t_rc);
    bank_upd.act_closed =
        te_max(te_after(slot[TE_REQ_ACT], t_rc), te_after(slot[TE_REQ_MAINT], t_rp));
    // the cas closes its row at the later of the bank's pre count and its own gap
    bank_upd.cas_pre =
        TE_MID_W'(te_max(te_next_cycle(cas_bank_pre), te_after(slot[TE_REQ_CAS], cas_gap)));
    bank_upd.cas_act =
        te_max(te_next_cycle(cas_bank_pre + t_rp), te_after(slot[TE_REQ_CAS], cas_gap + t_rp));
    bank_upd.pre_act = te_after(slot[TE_REQ_PRE], t_rp);
    bank_upd.maint_act = te_after(slot[TE_REQ_MAINT], maint_bank_gap);
  end

  // banks
  logic maint_preab;
  logic maint_refsb;

  assign maint_preab = placed[TE_REQ_MAINT] && (maint_req.cmd == CMD_PREAB);
  assign maint_refsb = placed[TE_REQ_MAINT] && (maint_req.cmd inside {CMD_REFSB, CMD_RFMSB});

  qs_te_group_upd_t group_upd;

  always_comb begin
    group_upd.act = te_after(slot[TE_REQ_ACT], t_rrd_l);
    if (cas_req.cmd == CMD_RD) group_upd.rd = te_after(slot[TE_REQ_CAS], t_ccd_l);
    else group_upd.rd = te_after(slot[TE_REQ_CAS], t_wtr_l);
    group_upd.wr = te_after(slot[TE_REQ_CAS], t_ccd_l_wr);
  end

  // one module per bank group, so synthesis maps the bank logic once
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam logic [GROUP_W-1:0] GROUP = GROUP_W'(g);
    localparam logic [RANK_W-1:0] RANK = RANK_W'(g / NUM_BG);

    qs_te_bank_hit_t  [NUM_BA-1:0] bank_hit;
    qs_te_group_hit_t              group_hit;

    always_comb begin
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        logic [BANK_W-1:0] bank;
        bank = {GROUP, BA_W'(a)};
        bank_hit[a].act = placed[TE_REQ_ACT] && (req_bank[TE_REQ_ACT] == bank);
        bank_hit[a].cas = placed[TE_REQ_CAS] && (req_bank[TE_REQ_CAS] == bank);
        bank_hit[a].cas_ap = cas_req.ap;
        bank_hit[a].pre = placed[TE_REQ_PRE] && (req_bank[TE_REQ_PRE] == bank);
        bank_hit[a].preab = maint_preab && (maint_req.rank == RANK);
        bank_hit[a].refsb = maint_refsb && (maint_req.rank == RANK) && (maint_req.ba == BA_W'(a));
      end
      group_hit.act = placed[TE_REQ_ACT] && (req_group[TE_REQ_ACT] == GROUP);
      group_hit.cas = placed[TE_REQ_CAS] && (req_group[TE_REQ_CAS] == GROUP);
      group_hit.cas_wr = cas_req.cmd == CMD_WR;
    end

    qs_te_group u_group (
        .clk        (clk),
        .rst_n      (rst_n),
        .bank_hit   (bank_hit),
        .bank_upd   (bank_upd),
        .group_hit  (group_hit),
        .group_upd  (group_upd),
        .bank_q     (bank_q[g*NUM_BA+:NUM_BA]),
        .bank_idle_d(bank_idle_d[g*NUM_BA+:NUM_BA]),
        .group_q    (group_q[g])
    );
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      te_cq_bank_open[b] = bank_q[b].open;
      te_cq_open_row[b]  = bank_q[b].row;
    end
  end

  // ranks
  logic [TE_T_W-1:0] maint_any_gap;
  logic              maint_any_hit;

  always_comb begin
    maint_any_hit = 1'b1;
    maint_any_gap = '0;
    case (maint_req.cmd)
      CMD_REFAB: maint_any_gap = t_rfc;
      CMD_RFMAB: maint_any_gap = t_rfmab;
      CMD_MRW: maint_any_gap = t_mrd;
      CMD_MRR: maint_any_gap = t_mrr;
      CMD_MPC: maint_any_gap = (maint_req.mpc_op == MPC_ZQCAL_LATCH) ? t_zqlat : TE_T_W'(1);
      CMD_PDX: maint_any_gap = t_xp;
      CMD_SRX: maint_any_gap = t_xs;
      CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREAB, CMD_REFSB, CMD_RFMSB, CMD_PDE, CMD_SRE,
          CMD_PRESB:
      maint_any_hit = 1'b0;
      default: maint_any_hit = 1'b0;
    endcase
  end

  always_comb begin
    logic [    TE_T_W-1:0] rrd_term;
    logic [    TE_T_W-1:0] refsbrd_term;
    logic [TE_SHORT_W-1:0] faw_term;
    logic [    TE_T_W-1:0] any_term;
    logic [TE_SHORT_W-1:0] exit_term;
    logic [    TE_T_W-1:0] rd_same;
    logic [    TE_T_W-1:0] wr_same;
    logic [    TE_T_W-1:0] rd_other;
    logic [    TE_T_W-1:0] wr_other;
    logic [    TE_T_W-1:0] mrr_rd_same;
    logic [    TE_T_W-1:0] mrr_wr_same;
    logic [    TE_T_W-1:0] mrr_rd_other;
    logic [    TE_T_W-1:0] mrr_wr_other;
    logic                  mrr_hit;
    logic [    TE_T_W-1:0] cas_pde;
    logic [    TE_T_W-1:0] mrr_pde;

    rrd_term = te_after(slot[TE_REQ_ACT], t_rrd_s);
    faw_term = TE_SHORT_W'(te_after(slot[TE_REQ_ACT], t_faw));
    refsbrd_term = te_after(slot[TE_REQ_MAINT], t_refsbrd);
    any_term = te_after(slot[TE_REQ_MAINT], maint_any_gap);
    exit_term = TE_SHORT_W'(te_after(slot[TE_REQ_MAINT], t_pd));
    if (cas_req.cmd == CMD_RD) begin
      rd_same  = te_after(slot[TE_REQ_CAS], t_ccd_s);
      wr_same  = te_after(slot[TE_REQ_CAS], t_rtw);
      rd_other = te_after(slot[TE_REQ_CAS], t_burst_rank);
      wr_other = te_after(slot[TE_REQ_CAS], t_rtw_rank);
    end else begin
      rd_same  = te_after(slot[TE_REQ_CAS], t_wtr_s);
      wr_same  = te_after(slot[TE_REQ_CAS], t_ccd_s);
      rd_other = te_after(slot[TE_REQ_CAS], t_wtr_rank);
      wr_other = te_after(slot[TE_REQ_CAS], t_burst_rank);
    end

    cas_pde = te_after(slot[TE_REQ_CAS], (cas_req.cmd == CMD_RD) ? t_rd_pde : t_wr_pde);
    mrr_pde = te_after(slot[TE_REQ_MAINT], t_rd_pde);

    mrr_hit = placed[TE_REQ_MAINT] && (maint_req.cmd == CMD_MRR);
    mrr_rd_same = te_after(slot[TE_REQ_MAINT], t_ccd_s);
    mrr_wr_same = te_after(slot[TE_REQ_MAINT], t_rtw);
    mrr_rd_other = te_after(slot[TE_REQ_MAINT], t_burst_rank);
    mrr_wr_other = te_after(slot[TE_REQ_MAINT], t_rtw_rank);

    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      logic act_hit;
      logic cas_hit;
      logic cas_same;
      logic maint_hit;
      logic [TE_T_W-1:0] act_next;
      logic [TE_T_W-1:0] sb_next;
      logic [TE_T_W-1:0] rd_next;
      logic [TE_T_W-1:0] wr_next;
      logic [TE_T_W-1:0] any_next;
      logic [TE_T_W-1:0] pde_next;

      act_hit   = placed[TE_REQ_ACT] && (act_req.rank == RANK_W'(r));
      cas_hit   = placed[TE_REQ_CAS];
      cas_same  = cas_req.rank == RANK_W'(r);
      maint_hit = placed[TE_REQ_MAINT] && (maint_req.rank == RANK_W'(r));

      act_next  = te_next_cycle(TE_T_W'(rank_q[r].act));
      sb_next   = te_next_cycle(TE_T_W'(rank_q[r].sb));
      if (act_hit) act_next = te_max(act_next, rrd_term);
      if (maint_hit && maint_req.cmd inside {CMD_REFSB, CMD_RFMSB}) begin
        act_next = te_max(act_next, refsbrd_term);
        sb_next  = te_max(sb_next, refsbrd_term);
      end

      rd_next = te_next_cycle(TE_T_W'(rank_q[r].rd));
      wr_next = te_next_cycle(TE_T_W'(rank_q[r].wr));
      if (cas_hit && cas_same) begin
        rd_next = te_max(rd_next, rd_same);
        wr_next = te_max(wr_next, wr_same);
      end else if (cas_hit) begin
        rd_next = te_max(rd_next, rd_other);
        wr_next = te_max(wr_next, wr_other);
      end
      if (mrr_hit && maint_req.rank == RANK_W'(r)) begin
        rd_next = te_max(rd_next, mrr_rd_same);
        wr_next = te_max(wr_next, mrr_wr_same);
      end else if (mrr_hit) begin
        rd_next = te_max(rd_next, mrr_rd_other);
        wr_next = te_max(wr_next, mrr_wr_other);
      end

      pde_next = te_next_cycle(TE_T_W'(rank_q[r].pde));
      if (cas_hit && cas_same) pde_next = te_max(pde_next, cas_pde);
      if (mrr_hit && maint_req.rank == RANK_W'(r)) pde_next = te_max(pde_next, mrr_pde);
      rank_d[r].pde = TE_MID_W'(pde_next);

      any_next = te_next_cycle(rank_q[r].any);
      if (maint_hit && maint_any_hit) any_next = te_max(any_next, any_term);

      rank_d[r].act = TE_SHORT_W'(act_next);
      rank_d[r].sb  = TE_SHORT_W'(sb_next);
      rank_d[r].rd  = TE_MID_W'(rd_next);
      rank_d[r].wr  = TE_MID_W'(wr_next);
      rank_d[r].any = any_next;

      for (int unsigned i = 0; i < FAW_DEPTH; i++) begin
        rank_d[r].faw[i] = TE_SHORT_W'(te_next_cycle(TE_T_W'(rank_q[r].faw[i])));
      end
      if (act_hit) begin
        for (int unsigned i = FAW_DEPTH - 1; i >= 1; i--) rank_d[r].faw[i] = rank_d[r].faw[i-1];
        rank_d[r].faw[0] = faw_term;
      end

      rank_d[r].power_down = rank_q[r].power_down;
      rank_d[r].self_refresh = rank_q[r].self_refresh;
      rank_d[r].exit = TE_SHORT_W'(te_next_cycle(TE_T_W'(rank_q[r].exit)));
      if (maint_hit) begin
        case (maint_req.cmd)
          CMD_PDE: begin
            rank_d[r].power_down = 1'b1;
            rank_d[r].exit = exit_term;
          end
          CMD_SRE: begin
            rank_d[r].self_refresh = 1'b1;
            rank_d[r].exit = exit_term;
          end
          CMD_PDX: rank_d[r].power_down = 1'b0;
          CMD_SRX: rank_d[r].self_refresh = 1'b0;
          CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREAB, CMD_REFAB, CMD_REFSB, CMD_RFMAB,
              CMD_RFMSB, CMD_MRW, CMD_MRR, CMD_MPC, CMD_PRESB:
          ;
          default: ;
        endcase
      end
    end
  end

  // placed records and the idle flag
  qs_dfi_cmd_t [NUM_SLOTS-1:0] slots_d;
  logic                        all_idle_d;

  always_comb begin
    slots_d = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned k = 0; k < TE_NUM_REQ; k++) begin
        if (placed_onehot[k][s]) slots_d[s] |= sch_te_req[k];
      end
    end
    all_idle_d = &bank_idle_d;
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      if (rank_d[r].any != '0) all_idle_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= '0;
      spill_q <= 1'b0;
      te_phy_slots <= '0;
      te_all_idle <= 1'b1;
    end else begin
      rank_q <= rank_d;
      spill_q <= spill_d;
      te_phy_slots <= slots_d;
      te_all_idle <= all_idle_d;
    end
  end

endmodule
