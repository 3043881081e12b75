module qs_te_rank
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    // each rank reads only its own rules
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_te_rules_t rules,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         configured,
    input logic         stop,

    input qs_te_rank_cmd_t                        cmd,
    input qs_te_bank_maint_t [BANKS_PER_RANK-1:0] bank_maint_d,

    output qs_te_rank_ok_t     rank_ok_d,
    output qs_te_rank_ok_t     rank_soon_d,
    output qs_te_maint_legal_t maint_legal_q,
    output logic               power_down_q,
    output logic               self_refresh_q,
    output logic               idle_d
);

  localparam int unsigned FAW_DEPTH = 4;
  localparam logic [TE_SHORT_W-1:0] FAW_ONE = TE_SHORT_W'(1'b1);

  // power state
  logic power_down_d;
  logic self_refresh_d;
  logic refresh_owed_q;
  logic refresh_owed_d;
  logic active_d;
  logic awake_d;
  logic power_en;

  // The REFab that follows an SRX must reach the rank before any other command, so the rank
  // takes nothing else until that REFab has issued.
  always_comb begin
    // a stop wakes the rank in the same next state that the legal bits are formed from
    power_down_d = !stop && (cmd.pde || (power_down_q && !cmd.pdx));
    self_refresh_d = !stop && (cmd.sre || (self_refresh_q && !cmd.srx));
    refresh_owed_d = !stop && (cmd.srx || (refresh_owed_q && !cmd.refab));
    active_d = !power_down_d && !self_refresh_d;
    awake_d = active_d && !refresh_owed_d;
    power_en = cmd.pde || cmd.pdx || cmd.sre || cmd.srx || cmd.refab || stop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_down_q   <= 1'b0;
      self_refresh_q <= 1'b0;
      refresh_owed_q <= 1'b0;
    end else if (power_en) begin
      power_down_q   <= power_down_d;
      self_refresh_q <= self_refresh_d;
      refresh_owed_q <= refresh_owed_d;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */

  // tRRD_S
  logic [TE_SHORT_W-1:0] rrd_cycles_q;
  logic [1:0] rrd_legal;
  logic [1:0] rrd_soon;

  qs_te_timer #(
      .WIDTH(TE_SHORT_W),
      .EARLY(1),
      .LOADS(1)
  ) u_rrd (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.act),
      .rule    (rules.act_to_act_s),
      .cycles_q(rrd_cycles_q),
      .legal_d (rrd_legal),
      .soon_d  (rrd_soon)
  );

  // data bus toward a RD or MRR of this rank, one timer per kind of earlier burst
  logic [TE_BANK_W-1:0] rd_rd_same_cycles_q;
  logic [1:0] rd_rd_same_legal;
  logic [1:0] rd_rd_same_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_rd_rd_same (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.rd_same),
      .rule    (rules.rd_to_rd_s),
      .cycles_q(rd_rd_same_cycles_q),
      .legal_d (rd_rd_same_legal),
      .soon_d  (rd_rd_same_soon)
  );

  logic [TE_BANK_W-1:0] wr_rd_same_cycles_q;
  logic [1:0] wr_rd_same_legal;
  logic [1:0] wr_rd_same_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wr_rd_same (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.wr_same),
      .rule    (rules.wr_to_rd_s),
      .cycles_q(wr_rd_same_cycles_q),
      .legal_d (wr_rd_same_legal),
      .soon_d  (wr_rd_same_soon)
  );

  logic [TE_BANK_W-1:0] rd_rd_other_cycles_q;
  logic [1:0] rd_rd_other_legal;
  logic [1:0] rd_rd_other_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_rd_rd_other (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.rd_other),
      .rule    (rules.rd_to_rd_o),
      .cycles_q(rd_rd_other_cycles_q),
      .legal_d (rd_rd_other_legal),
      .soon_d  (rd_rd_other_soon)
  );

  logic [TE_BANK_W-1:0] wr_rd_other_cycles_q;
  logic [1:0] wr_rd_other_legal;
  logic [1:0] wr_rd_other_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wr_rd_other (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.wr_other),
      .rule    (rules.wr_to_rd_o),
      .cycles_q(wr_rd_other_cycles_q),
      .legal_d (wr_rd_other_legal),
      .soon_d  (wr_rd_other_soon)
  );

  // data bus toward a WR of this rank
  logic [TE_BANK_W-1:0] rd_wr_cycles_q;
  logic [1:0] rd_wr_legal;
  logic [1:0] rd_wr_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_rd_wr (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.rd_same || cmd.rd_other),
      .rule    (rules.rd_to_wr),
      .cycles_q(rd_wr_cycles_q),
      .legal_d (rd_wr_legal),
      .soon_d  (rd_wr_soon)
  );

  logic [TE_BANK_W-1:0] wr_wr_same_cycles_q;
  logic [1:0] wr_wr_same_legal;
  logic [1:0] wr_wr_same_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wr_wr_same (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.wr_same),
      .rule    (rules.wr_to_wr_s),
      .cycles_q(wr_wr_same_cycles_q),
      .legal_d (wr_wr_same_legal),
      .soon_d  (wr_wr_same_soon)
  );

  logic [TE_BANK_W-1:0] wr_wr_other_cycles_q;
  logic [1:0] wr_wr_other_legal;
  logic [1:0] wr_wr_other_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wr_wr_other (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.wr_other),
      .rule    (rules.wr_to_wr_o),
      .cycles_q(wr_wr_other_cycles_q),
      .legal_d (wr_wr_other_legal),
      .soon_d  (wr_wr_other_soon)
  );

  // any command to the rank (tRFC, tRFMab, tMRD, tMRR, tZQLAT, tXP, tXS)
  logic [TE_CYC_W-1:0] any_cycles_q;
  logic [TE_EARLY_W:0] any_legal;
  logic [TE_EARLY_W:0] any_soon;

  qs_te_timer #(
      .WIDTH(TE_CYC_W),
      .EARLY(TE_EARLY_W),
      .LOADS(7)
  ) u_any (
      .clk(clk),
      .rst_n(rst_n),
      .load({cmd.refab, cmd.rfmab, cmd.mrw, cmd.mrr, cmd.zqlat, cmd.pdx, cmd.srx}),
      .rule({
        rules.refab_to_any,
        rules.rfmab_to_any,
        rules.mrw_to_any,
        rules.mrr_to_any,
        rules.zqlat_to_any,
        rules.pdx_to_any,
        rules.srx_to_any
      }),
      .cycles_q(any_cycles_q),
      .legal_d(any_legal),
      .soon_d(any_soon)
  );

  logic rfmsb_any;

  assign rfmsb_any = |cmd.rfmsb;

  // tRFMsb toward the commands that cover every bank of the rank
  logic [TE_CYC_W-1:0] wide_cycles_q;
  logic [1:0] wide_legal;
  logic [1:0] wide_soon;

  qs_te_timer #(
      .WIDTH(TE_CYC_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wide (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (rfmsb_any),
      .rule    (rules.rfmsb_to_rank),
      .cycles_q(wide_cycles_q),
      .legal_d (wide_legal),
      .soon_d  (wide_soon)
  );

  // tREFSBRD toward every ACT of the rank
  logic [TE_SHORT_W-1:0] sbrd_cycles_q;
  logic [1:0] sbrd_legal;
  logic [1:0] sbrd_soon;

  qs_te_timer #(
      .WIDTH(TE_SHORT_W),
      .EARLY(1),
      .LOADS(1)
  ) u_sbrd (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (|cmd.refsb),
      .rule    (rules.refsb_to_act),
      .cycles_q(sbrd_cycles_q),
      .legal_d (sbrd_legal),
      .soon_d  (sbrd_soon)
  );

  // tRFCsb and tRFMsb of each bank index
  logic [NUM_BA-1:0][1:0] busy_legal;
  logic [NUM_BA-1:0][1:0] busy_soon;

  for (genvar a = 0; a < NUM_BA; a++) begin : g_index
    logic [TE_CYC_W-1:0] busy_cycles_q;

    qs_te_timer #(
        .WIDTH(TE_CYC_W),
        .EARLY(1),
        .LOADS(2)
    ) u_busy (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    ({cmd.refsb[a], cmd.rfmsb[a]}),
        .rule    ({rules.refsb_busy, rules.rfmsb_busy}),
        .cycles_q(busy_cycles_q),
        .legal_d (busy_legal[a]),
        .soon_d  (busy_soon[a])
    );
  end

  // tPD from PDE or SRE to the exit
  logic [TE_SHORT_W-1:0] exit_cycles_q;
  logic [1:0] exit_legal;
  logic [1:0] exit_soon;

  qs_te_timer #(
      .WIDTH(TE_SHORT_W),
      .EARLY(1),
      .LOADS(1)
  ) u_exit (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.pde || cmd.sre),
      .rule    (rules.enter_to_exit),
      .cycles_q(exit_cycles_q),
      .legal_d (exit_legal),
      .soon_d  (exit_soon)
  );

  // power-down entry after read data and write recovery
  logic [TE_BANK_W-1:0] rd_pde_cycles_q;
  logic [1:0] rd_pde_legal;
  logic [1:0] rd_pde_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_rd_pde (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.rd_same),
      .rule    (rules.rd_to_pde),
      .cycles_q(rd_pde_cycles_q),
      .legal_d (rd_pde_legal),
      .soon_d  (rd_pde_soon)
  );

  logic [TE_BANK_W-1:0] wr_pde_cycles_q;
  logic [1:0] wr_pde_legal;
  logic [1:0] wr_pde_soon;

  qs_te_timer #(
      .WIDTH(TE_BANK_W),
      .EARLY(1),
      .LOADS(1)
  ) u_wr_pde (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (cmd.wr_same),
      .rule    (rules.wr_to_pde),
      .cycles_q(wr_pde_cycles_q),
      .legal_d (wr_pde_legal),
      .soon_d  (wr_pde_soon)
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // The fixed 9 nCK before a PDE come to two cycles from the ACT, PRE and maintenance slots, so
  // a command of this cycle clears the registered PDE bit of the next one and no timer is needed.
  logic pde_near_d;

  assign pde_near_d = cmd.act || cmd.pre || cmd.preab || (|cmd.refsb) || rfmsb_any;

  // four-activate window, the last four ACT times of the rank
  logic [FAW_DEPTH-1:0][TE_SHORT_W-1:0] faw_q;
  logic [FAW_DEPTH-1:0][TE_SHORT_W-1:0] faw_dec;
  logic [FAW_DEPTH-1:0][TE_SHORT_W-1:0] faw_d;
  logic                                 faw_ok_d;
  logic                                 faw_soon_d;
  logic                                 faw_en;

  always_comb begin
    for (int unsigned i = 0; i < FAW_DEPTH; i++) begin
      faw_dec[i] = (faw_q[i] == '0) ? '0 : faw_q[i] - 1'b1;
    end
    faw_d = faw_dec;
    faw_ok_d = faw_dec[FAW_DEPTH-1] == '0;
    faw_soon_d = faw_dec[FAW_DEPTH-1] <= FAW_ONE;
    if (cmd.act) begin
      faw_d[0] = TE_SHORT_W'(rules.act_faw.cycles);
      for (int unsigned i = 1; i < FAW_DEPTH; i++) faw_d[i] = faw_dec[i-1];
      faw_ok_d   = faw_dec[FAW_DEPTH-2] == '0;
      faw_soon_d = faw_dec[FAW_DEPTH-2] <= FAW_ONE;
    end
    faw_en = cmd.act || (faw_q != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) faw_q <= '0;
    else if (faw_en) faw_q <= faw_d;
  end

  logic rd_legal;
  logic rd_soon;
  logic wr_legal;
  logic wr_soon;

  always_comb begin
    rd_legal = rd_rd_same_legal[0] && wr_rd_same_legal[0] && rd_rd_other_legal[0] &&
        wr_rd_other_legal[0];
    rd_soon = rd_rd_same_soon[0] && wr_rd_same_soon[0] && rd_rd_other_soon[0] &&
        wr_rd_other_soon[0];
    wr_legal = rd_wr_legal[0] && wr_wr_same_legal[0] && wr_wr_other_legal[0];
    wr_soon = rd_wr_soon[0] && wr_wr_same_soon[0] && wr_wr_other_soon[0];
  end

  // conditions for the banks of the rank
  always_comb begin
    rank_ok_d.act = configured && awake_d && rrd_legal[0] && faw_ok_d && sbrd_legal[0] &&
        any_legal[TE_AT_ACT];
    rank_ok_d.rd = configured && awake_d && any_legal[TE_AT_CAS] && rd_legal;
    rank_ok_d.wr = configured && awake_d && any_legal[TE_AT_CAS] && wr_legal;
    rank_ok_d.pre = configured && awake_d && any_legal[TE_AT_PRE];
    rank_soon_d.act = configured && awake_d && rrd_soon[0] && faw_soon_d && sbrd_soon[0] &&
        any_soon[TE_AT_ACT];
    rank_soon_d.rd = configured && awake_d && any_soon[TE_AT_CAS] && rd_soon;
    rank_soon_d.wr = configured && awake_d && any_soon[TE_AT_CAS] && wr_soon;
    rank_soon_d.pre = configured && awake_d && any_soon[TE_AT_PRE];
    for (int unsigned a = 0; a < NUM_BA; a++) begin
      rank_ok_d.index_act[a]   = busy_legal[a][1];
      rank_soon_d.index_act[a] = busy_soon[a][1];
    end
  end

  // maintenance
  logic                            all_closed;
  logic                            all_pre_ready;
  logic               [NUM_BA-1:0] index_closed;
  logic                            no_busy;
  logic                            maint_base;
  qs_te_maint_legal_t              maint_legal_d;

  always_comb begin
    all_closed = 1'b1;
    all_pre_ready = 1'b1;
    index_closed = '1;
    for (int unsigned i = 0; i < BANKS_PER_RANK; i++) begin
      all_closed &= bank_maint_d[i].closed_ready;
      all_pre_ready &= bank_maint_d[i].pre_ready;
      index_closed[i%NUM_BA] &= bank_maint_d[i].closed_ready;
    end
    no_busy = 1'b1;
    for (int unsigned a = 0; a < NUM_BA; a++) no_busy &= busy_legal[a][0];

    maint_base = configured && awake_d && any_legal[TE_AT_MAINT] && wide_legal[1];

    maint_legal_d.refab = configured && active_d && any_legal[TE_AT_MAINT] && wide_legal[1] &&
        all_closed && no_busy;
    maint_legal_d.rfmab = maint_base && all_closed && no_busy;
    maint_legal_d.sre = maint_legal_d.rfmab;
    for (int unsigned a = 0; a < NUM_BA; a++) begin
      maint_legal_d.refsb[a] = configured && awake_d && any_legal[TE_AT_MAINT] && index_closed[a] &&
          busy_legal[a][0];
    end
    maint_legal_d.rfmsb = maint_legal_d.refsb;
    maint_legal_d.preab = maint_base && all_pre_ready;
    maint_legal_d.mrw = maint_base;
    maint_legal_d.mpc = maint_base;
    maint_legal_d.mrr = configured && awake_d && any_legal[TE_AT_CAS] && wide_legal[0] && rd_legal;
    maint_legal_d.pde = maint_base && rd_pde_legal[0] && wr_pde_legal[0] && !pde_near_d;
    maint_legal_d.pdx = configured && power_down_d && exit_legal[0] && any_legal[TE_AT_MAINT];
    maint_legal_d.srx = configured && self_refresh_d && exit_legal[0] && any_legal[TE_AT_MAINT];

    // Refresh goes on under HOLD, so the rules that refresh, mode-register and power commands
    // start are left out and a running tRFC does not end quiescence.
    idle_d = rrd_legal[0] && faw_ok_d && rd_legal && wr_legal && rd_pde_legal[0] && wr_pde_legal[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) maint_legal_q <= '0;
    else maint_legal_q <= maint_legal_d;
  end

endmodule
