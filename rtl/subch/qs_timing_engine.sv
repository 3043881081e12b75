module qs_timing_engine
  import qs_pkg::*;
  import qs_sch_pkg::*;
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

  localparam int unsigned NUM_GROUPS = NUM_RANKS * NUM_BG;
  localparam int unsigned GROUP_W = RANK_W + BG_W;
  localparam int unsigned BANKS_PER_RANK = NUM_BG * NUM_BA;
  localparam int unsigned FAW_DEPTH = 4;
  localparam int unsigned SLOT_IDX_W = SLOT_W + 1;
  localparam int unsigned IN_RANK_W = BG_W + BA_W;

  // readiness horizon of the hints: a slot of the next cycle
  localparam logic [TE_T_W-1:0] HINT_LIMIT = TE_T_W'(2 * NUM_SLOTS - 1);

  typedef struct packed {
    logic              open;
    logic [ROW_W-1:0]  row;
    logic [TE_T_W-1:0] act_rdy;
    logic [TE_T_W-1:0] cas_rdy;
    logic [TE_T_W-1:0] pre_rdy;
  } bank_state_t;

  typedef struct packed {
    logic [TE_T_W-1:0] act_rdy;
    logic [TE_T_W-1:0] rd_rdy;
    logic [TE_T_W-1:0] wr_rdy;
  } group_state_t;

  typedef struct packed {
    logic                             power_down;
    logic                             self_refresh;
    logic [TE_T_W-1:0]                act_rdy;
    logic [TE_T_W-1:0]                rd_rdy;
    logic [TE_T_W-1:0]                wr_rdy;
    logic [TE_T_W-1:0]                any_rdy;
    logic [TE_T_W-1:0]                sb_rdy;
    logic [TE_T_W-1:0]                exit_rdy;
    logic [FAW_DEPTH-1:0][TE_T_W-1:0] faw;
  } rank_state_t;

  bank_state_t                  bank_q       [ NUM_BANKS];
  group_state_t                 group_q      [NUM_GROUPS];
  rank_state_t                  rank_q       [ NUM_RANKS];
  logic                         spill_q;

  bank_state_t                  bank_d       [ NUM_BANKS];
  group_state_t                 group_d      [NUM_GROUPS];
  rank_state_t                  rank_d       [ NUM_RANKS];
  logic                         spill_d;

  qs_dfi_cmd_t  [NUM_SLOTS-1:0] slots_d;
  logic                         all_idle_d;

  // programmed values widened to counter width
  logic         [   TE_T_W-1:0] t_rcd;
  logic         [   TE_T_W-1:0] t_rp;
  logic         [   TE_T_W-1:0] t_ras;
  logic         [   TE_T_W-1:0] t_rc;
  logic         [   TE_T_W-1:0] t_rtp;
  logic         [   TE_T_W-1:0] t_wr_rec;
  logic         [   TE_T_W-1:0] t_rrd_s;
  logic         [   TE_T_W-1:0] t_rrd_l;
  logic         [   TE_T_W-1:0] t_faw;
  logic         [   TE_T_W-1:0] t_ccd_s;
  logic         [   TE_T_W-1:0] t_ccd_l;
  logic         [   TE_T_W-1:0] t_ccd_l_wr;
  logic         [   TE_T_W-1:0] t_wtr_s;
  logic         [   TE_T_W-1:0] t_wtr_l;
  logic         [   TE_T_W-1:0] t_rtw;
  logic         [   TE_T_W-1:0] t_rtw_rank;
  logic         [   TE_T_W-1:0] t_burst_rank;
  logic         [   TE_T_W-1:0] t_wtr_rank;
  logic         [   TE_T_W-1:0] t_rfc;
  logic         [   TE_T_W-1:0] t_rfcsb;
  logic         [   TE_T_W-1:0] t_refsbrd;
  logic         [   TE_T_W-1:0] t_rfmab;
  logic         [   TE_T_W-1:0] t_rfmsb;
  logic         [   TE_T_W-1:0] t_mrd;
  logic         [   TE_T_W-1:0] t_mrr;
  logic         [   TE_T_W-1:0] t_zqlat;
  logic         [   TE_T_W-1:0] t_xp;
  logic         [   TE_T_W-1:0] t_xs;
  logic         [   TE_T_W-1:0] t_pd;
  logic         [   TE_T_W-1:0] t_wr_end;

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
  end

  function automatic logic [TE_T_W-1:0] tmax(logic [TE_T_W-1:0] a, logic [TE_T_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [TE_T_W-1:0] next_cycle(logic [TE_T_W-1:0] value);
    return (value > TE_T_W'(NUM_SLOTS)) ? value - TE_T_W'(NUM_SLOTS) : '0;
  endfunction

  // slots of this cycle, where NUM_SLOTS stands for a later cycle
  function automatic logic [SLOT_IDX_W-1:0] clip_slot(logic [TE_T_W-1:0] value);
    return (value >= TE_T_W'(NUM_SLOTS)) ? SLOT_IDX_W'(NUM_SLOTS) : SLOT_IDX_W'(value);
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] slot_max(logic [SLOT_IDX_W-1:0] a,
                                                     logic [SLOT_IDX_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic two_slot(qs_cmd_e cmd);
    return (cmd == CMD_ACT) || (cmd == CMD_RD) || (cmd == CMD_WR) ||
           (cmd == CMD_MRW) || (cmd == CMD_MRR);
  endfunction

  // earliest slot of each kind from history, per bank and per rank
  logic [NUM_BANKS-1:0][    TE_T_W-1:0]                 act_need;
  logic [NUM_BANKS-1:0][    TE_T_W-1:0]                 rd_need;
  logic [NUM_BANKS-1:0][    TE_T_W-1:0]                 wr_need;
  logic [NUM_BANKS-1:0][    TE_T_W-1:0]                 pre_need;
  logic [NUM_RANKS-1:0][    TE_T_W-1:0]                 preab_need;
  logic [NUM_RANKS-1:0][    TE_T_W-1:0]                 refab_need;
  logic [NUM_RANKS-1:0]                                 refab_closed;
  logic [NUM_RANKS-1:0][    NUM_BA-1:0][    TE_T_W-1:0] refsb_need;
  logic [NUM_RANKS-1:0][    NUM_BA-1:0]                 refsb_closed;
  logic [NUM_RANKS-1:0]                                 rank_asleep;

  logic [NUM_BANKS-1:0][SLOT_IDX_W-1:0]                 act_slot;
  logic [NUM_BANKS-1:0][SLOT_IDX_W-1:0]                 rd_slot;
  logic [NUM_BANKS-1:0][SLOT_IDX_W-1:0]                 wr_slot;
  logic [NUM_BANKS-1:0][SLOT_IDX_W-1:0]                 pre_slot;
  logic [NUM_RANKS-1:0][SLOT_IDX_W-1:0]                 preab_slot;
  logic [NUM_RANKS-1:0][SLOT_IDX_W-1:0]                 refab_slot;
  logic [NUM_RANKS-1:0][    NUM_BA-1:0][SLOT_IDX_W-1:0] refsb_slot;
  logic [NUM_RANKS-1:0][SLOT_IDX_W-1:0]                 any_slot;
  logic [NUM_RANKS-1:0][SLOT_IDX_W-1:0]                 exit_slot;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic [GROUP_W-1:0] g;
      logic [ RANK_W-1:0] r;
      g = GROUP_W'(b >> BA_W);
      r = RANK_W'(b >> (BG_W + BA_W));
      act_need[b] = tmax(
        tmax(
          bank_q[b].act_rdy, group_q[g].act_rdy
        ),
        tmax(
          tmax(rank_q[r].act_rdy, rank_q[r].any_rdy), rank_q[r].faw[FAW_DEPTH-1])
      );
      rd_need[b] = tmax(tmax(bank_q[b].cas_rdy, group_q[g].rd_rdy),
                        tmax(rank_q[r].rd_rdy, rank_q[r].any_rdy));
      wr_need[b] = tmax(tmax(bank_q[b].cas_rdy, group_q[g].wr_rdy),
                        tmax(rank_q[r].wr_rdy, rank_q[r].any_rdy));
      pre_need[b] = tmax(bank_q[b].pre_rdy, rank_q[r].any_rdy);
    end

    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      rank_asleep[r]  = rank_q[r].power_down || rank_q[r].self_refresh;
      preab_need[r]   = rank_q[r].any_rdy;
      refab_need[r]   = rank_q[r].any_rdy;
      refab_closed[r] = 1'b1;
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        refsb_need[r][a]   = tmax(rank_q[r].any_rdy, rank_q[r].sb_rdy);
        refsb_closed[r][a] = 1'b1;
      end
      for (int unsigned i = 0; i < BANKS_PER_RANK; i++) begin
        logic [BANK_W-1:0] b;
        b = BANK_W'(r * BANKS_PER_RANK + i);
        if (bank_q[b].open) preab_need[r] = tmax(preab_need[r], bank_q[b].pre_rdy);
        refab_need[r] = tmax(refab_need[r], bank_q[b].act_rdy);
        refab_closed[r] &= !bank_q[b].open;
        refsb_need[r][i%NUM_BA] = tmax(refsb_need[r][i%NUM_BA], bank_q[b].act_rdy);
        refsb_closed[r][i%NUM_BA] &= !bank_q[b].open;
      end
    end
  end

  // history clipped to this cycle ahead of the issue loop
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      act_slot[b] = clip_slot(act_need[b]);
      rd_slot[b]  = clip_slot(rd_need[b]);
      wr_slot[b]  = clip_slot(wr_need[b]);
      pre_slot[b] = clip_slot(pre_need[b]);
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      preab_slot[r] = clip_slot(preab_need[r]);
      refab_slot[r] = clip_slot(refab_need[r]);
      any_slot[r]   = clip_slot(rank_q[r].any_rdy);
      exit_slot[r]  = clip_slot(rank_q[r].exit_rdy);
      for (int unsigned a = 0; a < NUM_BA; a++) refsb_slot[r][a] = clip_slot(refsb_need[r][a]);
    end
  end

  // readiness hints: legal at some slot of the next cycle
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic awake;
      awake = !rank_asleep[b>>(BG_W+BA_W)];
      te_sch_act_rdy[b] = awake && (act_need[b] <= HINT_LIMIT);
      te_sch_rd_rdy[b] = awake && (rd_need[b] <= HINT_LIMIT);
      te_sch_wr_rdy[b] = awake && (wr_need[b] <= HINT_LIMIT);
      te_sch_pre_rdy[b] = awake && (pre_need[b] <= HINT_LIMIT);
    end
  end

  // placement in request order
  // only the ca slots chain from one pick to the next: a second pick to a bank already
  // commanded this cycle is vetoed, and maintenance is checked pairwise against the picks
  // before it, so every history term comes straight from the registers
  logic [TE_NUM_REQ-1:0]                 place;
  logic [TE_NUM_REQ-1:0][SLOT_IDX_W-1:0] place_slot;

  always_comb begin
    logic [NUM_SLOTS:0] busy;

    busy = '0;
    busy[0] = spill_q;
    place = '0;
    place_slot = '0;

    for (int unsigned k = 0; k < TE_NUM_REQ; k++) begin
      // the placement reads only the address and kind of each pick
      /* verilator lint_off UNUSEDSIGNAL */
      qs_dfi_cmd_t req;
      /* verilator lint_on UNUSEDSIGNAL */
      logic legal;
      logic [SLOT_IDX_W-1:0] need;
      logic [SLOT_IDX_W-1:0] first;
      logic found;
      logic [SLOT_IDX_W-1:0] slot;
      logic [BANK_W-1:0] bank;

      req   = sch_te_req[k];
      bank  = {req.rank, req.bg, req.ba};
      legal = req.valid && ((req.rank == '0) || cfg.rank2);
      need  = any_slot[req.rank];
      first = '0;

      // every rank command but the exits waits while the rank sleeps
      if ((rank_q[req.rank].power_down && req.cmd != CMD_PDX) ||
          (rank_q[req.rank].self_refresh && req.cmd != CMD_SRX)) begin
        legal = 1'b0;
      end

      // history and bank state
      case (req.cmd)
        CMD_ACT: begin
          legal &= !bank_q[bank].open;
          need = act_slot[bank];
        end
        CMD_RD: begin
          legal &= bank_q[bank].open && (bank_q[bank].row == req.row);
          need = rd_slot[bank];
        end
        CMD_WR: begin
          legal &= bank_q[bank].open && (bank_q[bank].row == req.row);
          need = wr_slot[bank];
        end
        CMD_PRE: begin
          legal &= bank_q[bank].open;
          need = pre_slot[bank];
        end
        CMD_PREAB: need = preab_slot[req.rank];
        CMD_REFAB, CMD_RFMAB, CMD_SRE: begin
          legal &= refab_closed[req.rank];
          need = refab_slot[req.rank];
        end
        CMD_REFSB, CMD_RFMSB: begin
          legal &= refsb_closed[req.rank][req.ba];
          need = refsb_slot[req.rank][req.ba];
        end
        CMD_MRW, CMD_MRR, CMD_MPC, CMD_PDE: need = any_slot[req.rank];
        CMD_PDX: begin
          legal &= rank_q[req.rank].power_down;
          need = exit_slot[req.rank];
        end
        CMD_SRX: begin
          legal &= rank_q[req.rank].self_refresh;
          need = exit_slot[req.rank];
        end
        CMD_NOP, CMD_PRESB: legal = 1'b0;
        default: legal = 1'b0;
      endcase

      // picks placed earlier in this cycle
      for (int unsigned j = 0; j < k; j++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        qs_dfi_cmd_t prev;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [TE_T_W-1:0] prev_at;
        prev = sch_te_req[j];
        prev_at = TE_T_W'(place_slot[j]);
        if (place[j] && prev.rank == req.rank) begin
          if (req.cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE} && prev.bg == req.bg && prev.ba == req.ba) begin
            legal = 1'b0;
          end
          if (req.cmd == CMD_PREAB) begin
            if (prev.cmd == CMD_ACT) need = slot_max(need, clip_slot(prev_at + t_ras));
            if (prev.cmd == CMD_RD) need = slot_max(need, clip_slot(prev_at + t_rtp));
            if (prev.cmd == CMD_WR) need = slot_max(need, clip_slot(prev_at + t_wr_rec));
          end
          if (req.cmd inside {CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_REFSB, CMD_RFMSB} &&
              (prev.cmd == CMD_ACT || prev.cmd == CMD_PRE || (prev.cmd inside {CMD_RD, CMD_WR} && prev.ap))) begin
            legal = 1'b0;
          end
        end
      end

      // maintenance goes after everything placed before it
      if (k == TE_REQ_MAINT) begin
        for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
          if (busy[s]) first = SLOT_IDX_W'(s + 1);
        end
      end

      // earliest free slot at or after the constraints
      found = 1'b0;
      slot  = '0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (!found && SLOT_IDX_W'(s) >= need && SLOT_IDX_W'(s) >= first && !busy[s] && !(two_slot(
                req.cmd
            ) && busy[s+1])) begin
          found = 1'b1;
          slot  = SLOT_IDX_W'(s);
        end
      end

      if (legal && found) begin
        place[k] = 1'b1;
        place_slot[k] = slot;
        busy[slot] = 1'b1;
        if (two_slot(req.cmd)) busy[slot+1] = 1'b1;
      end
    end
    spill_d = busy[NUM_SLOTS];
  end

  assign te_sch_placed = place;

  // state after the placed commands
  always_comb begin
    bank_state_t bank_w[NUM_BANKS];
    group_state_t group_w[NUM_GROUPS];
    rank_state_t rank_w[NUM_RANKS];
    logic [TE_T_W-1:0] close_at;
    logic [BANK_W-1:0] member;

    close_at = '0;
    member = '0;
    slots_d = '0;
    all_idle_d = 1'b1;
    for (int unsigned b = 0; b < NUM_BANKS; b++) bank_w[b] = bank_q[b];
    for (int unsigned g = 0; g < NUM_GROUPS; g++) group_w[g] = group_q[g];
    for (int unsigned r = 0; r < NUM_RANKS; r++) rank_w[r] = rank_q[r];
    for (int unsigned b = 0; b < NUM_BANKS; b++) bank_d[b] = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) group_d[g] = '0;
    for (int unsigned r = 0; r < NUM_RANKS; r++) rank_d[r] = '0;

    for (int unsigned k = 0; k < TE_NUM_REQ; k++) begin
      qs_dfi_cmd_t req;
      logic [TE_T_W-1:0] at;
      logic [BANK_W-1:0] bank;
      logic [GROUP_W-1:0] group;
      logic [RANK_W-1:0] r;

      req = sch_te_req[k];
      bank = {req.rank, req.bg, req.ba};
      group = {req.rank, req.bg};
      r = req.rank;
      at = TE_T_W'(place_slot[k]);

      if (place[k]) begin
        slots_d[place_slot[k][SLOT_W-1:0]] = req;

        case (req.cmd)
          CMD_ACT: begin
            bank_w[bank].open = 1'b1;
            bank_w[bank].row = req.row;
            bank_w[bank].cas_rdy = at + t_rcd;
            bank_w[bank].pre_rdy = at + t_ras;
            bank_w[bank].act_rdy = tmax(bank_w[bank].act_rdy, at + t_rc);
            group_w[group].act_rdy = tmax(group_w[group].act_rdy, at + t_rrd_l);
            rank_w[r].act_rdy = tmax(rank_w[r].act_rdy, at + t_rrd_s);
            rank_w[r].sb_rdy = tmax(rank_w[r].sb_rdy, at + 2);
            for (int unsigned i = FAW_DEPTH - 1; i >= 1; i--) rank_w[r].faw[i] = rank_w[r].faw[i-1];
            rank_w[r].faw[0] = at + t_faw;
          end
          CMD_RD, CMD_WR: begin
            if (req.cmd == CMD_RD) begin
              close_at = tmax(bank_w[bank].pre_rdy, at + t_rtp);
              group_w[group].rd_rdy = tmax(group_w[group].rd_rdy, at + t_ccd_l);
            end else begin
              close_at = tmax(bank_w[bank].pre_rdy, at + t_wr_rec);
              group_w[group].rd_rdy = tmax(group_w[group].rd_rdy, at + t_wtr_l);
              group_w[group].wr_rdy = tmax(group_w[group].wr_rdy, at + t_ccd_l_wr);
            end
            bank_w[bank].pre_rdy = close_at;
            if (req.ap) begin
              bank_w[bank].open = 1'b0;
              bank_w[bank].act_rdy = tmax(bank_w[bank].act_rdy, close_at + t_rp);
            end
            for (int unsigned q = 0; q < NUM_RANKS; q++) begin
              if (RANK_W'(q) == r && req.cmd == CMD_RD) begin
                rank_w[q].rd_rdy = tmax(rank_w[q].rd_rdy, at + t_ccd_s);
                rank_w[q].wr_rdy = tmax(rank_w[q].wr_rdy, at + t_rtw);
              end else if (RANK_W'(q) == r) begin
                rank_w[q].rd_rdy = tmax(rank_w[q].rd_rdy, at + t_wtr_s);
                rank_w[q].wr_rdy = tmax(rank_w[q].wr_rdy, at + t_ccd_s);
              end else if (req.cmd == CMD_RD) begin
                rank_w[q].rd_rdy = tmax(rank_w[q].rd_rdy, at + t_burst_rank);
                rank_w[q].wr_rdy = tmax(rank_w[q].wr_rdy, at + t_rtw_rank);
              end else begin
                rank_w[q].rd_rdy = tmax(rank_w[q].rd_rdy, at + t_wtr_rank);
                rank_w[q].wr_rdy = tmax(rank_w[q].wr_rdy, at + t_burst_rank);
              end
            end
          end
          CMD_PRE: begin
            bank_w[bank].open = 1'b0;
            bank_w[bank].act_rdy = tmax(bank_w[bank].act_rdy, at + t_rp);
          end
          CMD_PREAB: begin
            for (int unsigned i = 0; i < BANKS_PER_RANK; i++) begin
              member = {r, IN_RANK_W'(i)};
              if (bank_w[member].open) begin
                bank_w[member].open = 1'b0;
                bank_w[member].act_rdy = tmax(bank_w[member].act_rdy, at + t_rp);
              end
            end
          end
          CMD_REFAB: rank_w[r].any_rdy = tmax(rank_w[r].any_rdy, at + t_rfc);
          CMD_RFMAB: rank_w[r].any_rdy = tmax(rank_w[r].any_rdy, at + t_rfmab);
          CMD_REFSB, CMD_RFMSB: begin
            for (int unsigned g = 0; g < NUM_BG; g++) begin
              member = {r, BG_W'(g), req.ba};
              bank_w[member].act_rdy =
                  tmax(bank_w[member].act_rdy, at + ((req.cmd == CMD_REFSB) ? t_rfcsb : t_rfmsb));
            end
            rank_w[r].act_rdy = tmax(rank_w[r].act_rdy, at + t_refsbrd);
            rank_w[r].sb_rdy  = tmax(rank_w[r].sb_rdy, at + t_refsbrd);
          end
          CMD_MRW: rank_w[r].any_rdy = tmax(rank_w[r].any_rdy, at + t_mrd);
          CMD_MRR: rank_w[r].any_rdy = tmax(rank_w[r].any_rdy, at + t_mrr);
          CMD_MPC: begin
            if (req.mpc_op == MPC_ZQCAL_LATCH)
              rank_w[r].any_rdy = tmax(rank_w[r].any_rdy, at + t_zqlat);
            else rank_w[r].any_rdy = tmax(rank_w[r].any_rdy, at + 1);
          end
          CMD_PDE: begin
            rank_w[r].power_down = 1'b1;
            rank_w[r].exit_rdy   = at + t_pd;
          end
          CMD_SRE: begin
            rank_w[r].self_refresh = 1'b1;
            rank_w[r].exit_rdy = at + t_pd;
          end
          CMD_PDX: begin
            rank_w[r].power_down = 1'b0;
            rank_w[r].any_rdy = tmax(rank_w[r].any_rdy, at + t_xp);
          end
          CMD_SRX: begin
            rank_w[r].self_refresh = 1'b0;
            rank_w[r].any_rdy = tmax(rank_w[r].any_rdy, at + t_xs);
          end
          CMD_NOP, CMD_PRESB: ;
          default: ;
        endcase
      end
    end

    // move to the next cycle
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_d[b] = bank_w[b];
      bank_d[b].act_rdy = next_cycle(bank_w[b].act_rdy);
      bank_d[b].cas_rdy = next_cycle(bank_w[b].cas_rdy);
      bank_d[b].pre_rdy = next_cycle(bank_w[b].pre_rdy);
      if (bank_d[b].open || bank_d[b].act_rdy != '0) all_idle_d = 1'b0;
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_d[g].act_rdy = next_cycle(group_w[g].act_rdy);
      group_d[g].rd_rdy  = next_cycle(group_w[g].rd_rdy);
      group_d[g].wr_rdy  = next_cycle(group_w[g].wr_rdy);
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      rank_d[r] = rank_w[r];
      rank_d[r].act_rdy = next_cycle(rank_w[r].act_rdy);
      rank_d[r].rd_rdy = next_cycle(rank_w[r].rd_rdy);
      rank_d[r].wr_rdy = next_cycle(rank_w[r].wr_rdy);
      rank_d[r].any_rdy = next_cycle(rank_w[r].any_rdy);
      rank_d[r].sb_rdy = next_cycle(rank_w[r].sb_rdy);
      rank_d[r].exit_rdy = next_cycle(rank_w[r].exit_rdy);
      for (int unsigned i = 0; i < FAW_DEPTH; i++) rank_d[r].faw[i] = next_cycle(rank_w[r].faw[i]);
      if (rank_d[r].any_rdy != '0) all_idle_d = 1'b0;
    end
  end

  // state registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) bank_q[b] <= '0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) group_q[g] <= '0;
      for (int unsigned r = 0; r < NUM_RANKS; r++) rank_q[r] <= '0;
      spill_q <= 1'b0;
      te_phy_slots <= '0;
      te_all_idle <= 1'b1;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) bank_q[b] <= bank_d[b];
      for (int unsigned g = 0; g < NUM_GROUPS; g++) group_q[g] <= group_d[g];
      for (int unsigned r = 0; r < NUM_RANKS; r++) rank_q[r] <= rank_d[r];
      spill_q <= spill_d;
      te_phy_slots <= slots_d;
      te_all_idle <= all_idle_d;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      te_cq_bank_open[b] = bank_q[b].open;
      te_cq_open_row[b]  = bank_q[b].row;
    end
  end

endmodule
