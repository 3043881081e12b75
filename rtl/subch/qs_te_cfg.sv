module qs_te_cfg
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // the bundle goes to every unit whole, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  qs_cfg_t      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output qs_te_rules_t rules_q
);

  localparam int unsigned CAS = int'(SLOT_CAS);
  localparam int unsigned MAINT = int'(SLOT_MAINT);
  localparam int unsigned PRE = int'(SLOT_PRE);
  localparam int unsigned ACT = int'(SLOT_ACT);

  // rule lengths in nCK
  logic [TE_SUM_W-1:0] t_rcd;
  logic [TE_SUM_W-1:0] t_rp;
  logic [TE_SUM_W-1:0] t_ras;
  logic [TE_SUM_W-1:0] t_rc;
  logic [TE_SUM_W-1:0] t_rtp;
  logic [TE_SUM_W-1:0] t_wr_end;
  logic [TE_SUM_W-1:0] t_wr_rec;
  logic [TE_SUM_W-1:0] t_ccd_l_wr;
  logic [TE_SUM_W-1:0] t_burst_rank;
  logic [TE_SUM_W-1:0] t_wr_rank;
  logic [TE_SUM_W-1:0] t_rfc;

  always_comb begin
    t_rcd = TE_SUM_W'(cfg.timing.rcd);
    t_rp = TE_SUM_W'(cfg.timing.rp);
    t_ras = TE_SUM_W'(cfg.timing.ras);
    t_rc = TE_SUM_W'(cfg.timing.rc);
    t_rtp = TE_SUM_W'(cfg.timing.rtp);
    t_wr_end = TE_SUM_W'(cfg.timing.cwl) + TE_SUM_W'(NUM_SLOTS);
    t_wr_rec = t_wr_end + TE_SUM_W'(cfg.timing.wr);
    t_ccd_l_wr = (cfg.timing.ccd_l_wr > cfg.timing.ccd_l) ? TE_SUM_W'(cfg.timing.ccd_l_wr) :
        TE_SUM_W'(cfg.timing.ccd_l);
    t_burst_rank = TE_SUM_W'(NUM_SLOTS) + TE_SUM_W'(cfg.timing.rtrs);

    // a read of the other rank keeps its data tRTRS behind the write data, and its command
    // never comes closer than one burst
    if (t_wr_end + TE_SUM_W'(cfg.timing.rtrs) > TE_SUM_W'(cfg.timing.cl) + TE_SUM_W'(NUM_SLOTS)) begin
      t_wr_rank = t_wr_end + TE_SUM_W'(cfg.timing.rtrs) - TE_SUM_W'(cfg.timing.cl);
    end else begin
      t_wr_rank = TE_SUM_W'(NUM_SLOTS);
    end

    t_rfc = (cfg.rh.ref_mode == REF_1X_AB) ? TE_SUM_W'(cfg.timing.rfc1) :
        TE_SUM_W'(cfg.timing.rfc2);
  end

  qs_te_rules_t rules_d;

  always_comb begin
    // bank
    rules_d.act_to_cas = te_load(t_rcd, ACT, CAS, CAS, CAS, CAS);
    rules_d.act_to_act = te_load(t_rc, ACT, ACT, ACT, ACT, ACT);
    rules_d.act_to_pre = te_load(t_ras, ACT, MAINT, PRE, PRE, PRE);
    rules_d.rd_to_pre = te_load(t_rtp, CAS, MAINT, PRE, PRE, PRE);
    rules_d.wr_to_pre = te_load(t_wr_rec, CAS, MAINT, PRE, PRE, PRE);
    rules_d.act_via_ap = te_load(t_ras + t_rp, ACT, MAINT, ACT, ACT, ACT);
    rules_d.rd_via_ap = te_load(t_rtp + t_rp, CAS, MAINT, ACT, ACT, ACT);
    rules_d.wr_via_ap = te_load(t_wr_rec + t_rp, CAS, MAINT, ACT, ACT, ACT);
    rules_d.pre_to_act = te_load(t_rp, PRE, MAINT, ACT, ACT, ACT);
    rules_d.preab_to_act = te_load(t_rp, MAINT, MAINT, ACT, ACT, ACT);

    // bank group
    rules_d.act_to_act_l = te_load(TE_SUM_W'(cfg.timing.rrd_l), ACT, ACT, ACT, ACT, ACT);
    rules_d.rd_to_rd_l = te_load(TE_SUM_W'(cfg.timing.ccd_l), CAS, CAS, CAS, CAS, CAS);
    rules_d.wr_to_rd_l = te_load(t_wr_end + TE_SUM_W'(cfg.timing.wtr_l), CAS, CAS, CAS, CAS, CAS);
    rules_d.wr_to_wr_l = te_load(t_ccd_l_wr, CAS, CAS, CAS, CAS, CAS);

    // rank and data bus
    rules_d.act_to_act_s = te_load(TE_SUM_W'(cfg.timing.rrd_s), ACT, ACT, ACT, ACT, ACT);
    rules_d.act_faw = te_load(TE_SUM_W'(cfg.timing.faw), ACT, ACT, ACT, ACT, ACT);
    rules_d.rd_to_rd_s = te_load(TE_SUM_W'(cfg.timing.ccd_s), CAS, CAS, CAS, CAS, CAS);
    rules_d.wr_to_rd_s = te_load(t_wr_end + TE_SUM_W'(cfg.timing.wtr_s), CAS, CAS, CAS, CAS, CAS);
    rules_d.rd_to_rd_o = te_load(t_burst_rank, CAS, CAS, CAS, CAS, CAS);
    rules_d.wr_to_rd_o = te_load(t_wr_rank, CAS, CAS, CAS, CAS, CAS);
    rules_d.rd_to_wr = te_load(TE_SUM_W'(cfg.timing.rtw), CAS, CAS, CAS, CAS, CAS);
    rules_d.wr_to_wr_s = te_load(TE_SUM_W'(cfg.timing.ccd_s), CAS, CAS, CAS, CAS, CAS);
    rules_d.wr_to_wr_o = te_load(t_burst_rank, CAS, CAS, CAS, CAS, CAS);

    // refresh and maintenance
    rules_d.refsb_to_act = te_load(TE_SUM_W'(cfg.timing.refsbrd), MAINT, ACT, ACT, ACT, ACT);
    rules_d.refsb_busy = te_load(TE_SUM_W'(cfg.timing.rfcsb), MAINT, MAINT, ACT, ACT, ACT);
    rules_d.rfmsb_busy = te_load(TE_SUM_W'(cfg.timing.rfmsb), MAINT, MAINT, ACT, ACT, ACT);
    rules_d.rfmsb_to_rank = te_load(TE_SUM_W'(cfg.timing.rfmsb), MAINT, CAS, MAINT, MAINT, MAINT);
    rules_d.refab_to_any = te_load(t_rfc, MAINT, CAS, MAINT, PRE, ACT);
    rules_d.rfmab_to_any = te_load(TE_SUM_W'(cfg.timing.rfmab), MAINT, CAS, MAINT, PRE, ACT);
    rules_d.mrw_to_any = te_load(TE_SUM_W'(cfg.timing.mrd), MAINT, CAS, MAINT, PRE, ACT);
    rules_d.mrr_to_any = te_load(TE_SUM_W'(cfg.timing.mrr), CAS, CAS, MAINT, PRE, ACT);
    rules_d.zqlat_to_any = te_load(TE_SUM_W'(cfg.timing.zqlat), MAINT, CAS, MAINT, PRE, ACT);
    rules_d.pdx_to_any = te_load(TE_SUM_W'(cfg.timing.xp), MAINT, CAS, MAINT, PRE, ACT);
    rules_d.srx_to_any = te_load(TE_SUM_W'(cfg.timing.xs), MAINT, CAS, MAINT, PRE, ACT);
    rules_d.enter_to_exit = te_load(TE_SUM_W'(cfg.timing.pd), MAINT, MAINT, MAINT, MAINT, MAINT);
    rules_d.rd_to_pde = te_load(TE_SUM_W'(cfg.timing.cl) + TE_SUM_W'(NUM_SLOTS + 1), CAS, MAINT,
                                MAINT, MAINT, MAINT);
    rules_d.wr_to_pde = te_load(t_wr_rec + TE_SUM_W'(1'b1), CAS, MAINT, MAINT, MAINT, MAINT);
  end

  // timing registers change only while the controller is quiescent, so a cycle of lag is harmless
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rules_q <= '0;
    else rules_q <= rules_d;
  end

endmodule
