module tb_power_checker
  import qs_pkg::*;
  import qs_tb_pkg::*;
#(
    parameter int unsigned SC_ID = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    input tb_dram_cfg_t                cfg,
    input qs_dfi_cmd_t [NUM_SLOTS-1:0] dfi_cmd,
    input logic                        dfi_reset_n
);
  import tb_env_pkg::*;

  localparam longint NEVER = -(64'sd1 <<< 40);

  typedef logic [RANK_W+BG_W+BA_W+ROW_W+COL_W-1:0] line_key_t;

  longint cycle;

  // per-rank power state and the last command of each kind
  qs_pwr_state_e state[NUM_RANKS];
  longint last_pde[NUM_RANKS];
  longint last_pdx[NUM_RANKS];
  longint last_sre[NUM_RANKS];
  longint last_srx[NUM_RANKS];
  longint last_zq_start[NUM_RANKS];
  longint last_zq_latch[NUM_RANKS];
  longint last_cas[NUM_RANKS];
  longint last_cmd[NUM_RANKS];
  qs_cmd_e last_cmd_kind[NUM_RANKS];
  bit refresh_owed[NUM_RANKS];

  // event history read by the tests
  longint sre_ck[NUM_RANKS][$];
  longint srx_ck[NUM_RANKS][$];
  longint pde_ck[NUM_RANKS][$];
  longint pdx_ck[NUM_RANKS][$];
  longint zq_start_ck[NUM_RANKS][$];
  longint zq_latch_ck[NUM_RANKS][$];
  longint idle_before_pde[NUM_RANKS][$];
  longint idle_before_sre[NUM_RANKS][$];
  int unsigned refresh_after_pdx[NUM_RANKS];
  longint mr_ck[$];
  int mr_rank[$];
  longint cas_count[NUM_RANKS];
  int unsigned rd_lines[line_key_t];
  int unsigned wr_lines[line_key_t];
  longint rd_first_ck[line_key_t];
  longint wr_first_ck[line_key_t];
  longint rd_total;

  // open row per bank, for the line of each CAS
  int unsigned bank_row[NUM_RANKS][NUM_BG][NUM_BA];

  function automatic void clear_history();
    for (int r = 0; r < NUM_RANKS; r++) begin
      sre_ck[r].delete();
      srx_ck[r].delete();
      pde_ck[r].delete();
      pdx_ck[r].delete();
      zq_start_ck[r].delete();
      zq_latch_ck[r].delete();
      idle_before_pde[r].delete();
      idle_before_sre[r].delete();
      refresh_after_pdx[r] = 0;
      cas_count[r] = 0;
    end
    mr_ck.delete();
    mr_rank.delete();
    rd_lines.delete();
    wr_lines.delete();
    rd_first_ck.delete();
    wr_first_ck.delete();
    rd_total = 0;
  endfunction

  function automatic void clear_state();
    for (int r = 0; r < NUM_RANKS; r++) begin
      state[r] = PWR_ACTIVE;
      last_pde[r] = NEVER;
      last_pdx[r] = NEVER;
      last_sre[r] = NEVER;
      last_srx[r] = NEVER;
      last_zq_start[r] = NEVER;
      last_zq_latch[r] = NEVER;
      last_cas[r] = NEVER;
      last_cmd[r] = NEVER;
      last_cmd_kind[r] = CMD_NOP;
      refresh_owed[r] = 1'b0;
    end
  endfunction

  function automatic line_key_t key_of(int r, int bg, int ba, int row, int col);
    return {r[RANK_W-1:0], bg[BG_W-1:0], ba[BA_W-1:0], row[ROW_W-1:0], col[COL_W-1:0]};
  endfunction

  function automatic void fail(string rule, int r, longint t, string expected, string seen);
    tb_fail($sformatf("sc%0d rank %0d %s at nCK %0d", SC_ID, r, rule, t), expected, seen);
  endfunction

  function automatic void need_gap(string rule, int r, longint t, longint earlier, longint gap, string what);
    if (earlier == NEVER) return;
    if (t - earlier < gap)
      fail(rule, r, t, $sformatf("at least %0d nCK from %s", gap, what),
           $sformatf("%s %0d nCK after it", last_cmd_kind[r].name(), t - earlier));
  endfunction

  function automatic void take(qs_dfi_cmd_t c, longint t);
    int r = int'(c.rank);
    qs_cmd_e kind = qs_cmd_e'(c.cmd);
    string name = kind.name();

    // only the exit command reaches a rank that is powered down or in self-refresh
    case (state[r])
      PWR_DOWN:
      if (kind != CMD_PDX) fail("power-down", r, t, "PDX as the only command to a powered-down rank", name);
      PWR_SELF_REFRESH:
      if (kind != CMD_SRX) fail("self-refresh", r, t, "SRX as the only command to a rank in self-refresh", name);
      default: begin
        if (kind == CMD_PDX) fail("power-down", r, t, "PDX only after PDE", "PDX to an active rank");
        if (kind == CMD_SRX) fail("self-refresh", r, t, "SRX only after SRE", "SRX to an active rank");
      end
    endcase

    // exit and calibration latencies
    last_cmd_kind[r] = kind;
    if (kind != CMD_PDX && kind != CMD_SRX) begin
      need_gap("tXP", r, t, last_pdx[r], longint'(cfg.timing.xp), "PDX");
      need_gap("tXS", r, t, last_srx[r], longint'(cfg.timing.xs), "SRX");
      need_gap("tZQLAT", r, t, last_zq_latch[r], longint'(cfg.timing.zqlat), "ZQCAL latch");
    end

    case (kind)
      CMD_PDE: begin
        state[r] = PWR_DOWN;
        last_pde[r] = t;
        pde_ck[r].push_back(t);
        idle_before_pde[r].push_back((last_cas[r] == NEVER) ? -1 : t - last_cas[r]);
      end
      CMD_PDX: begin
        need_gap("tPD", r, t, last_pde[r], longint'(cfg.timing.pd), "PDE");
        state[r] = PWR_ACTIVE;
        last_pdx[r] = t;
        pdx_ck[r].push_back(t);
      end
      CMD_SRE: begin
        state[r] = PWR_SELF_REFRESH;
        last_sre[r] = t;
        sre_ck[r].push_back(t);
        idle_before_sre[r].push_back((last_cas[r] == NEVER) ? -1 : t - last_cas[r]);
      end
      CMD_SRX: begin
        state[r] = PWR_ACTIVE;
        last_srx[r] = t;
        srx_ck[r].push_back(t);
        refresh_owed[r] = 1'b1;
      end
      CMD_REFAB, CMD_REFSB: begin
        refresh_owed[r] = 1'b0;
        if (last_cmd[r] != NEVER && last_cmd[r] == last_pdx[r]) refresh_after_pdx[r]++;
      end
      CMD_ACT: begin
        if (refresh_owed[r])
          fail("refresh after self-refresh", r, t, "a refresh between SRX and the next ACT",
               $sformatf("ACT %0d nCK after SRX with no refresh", t - last_srx[r]));
        bank_row[r][c.bg][c.ba] = int'(c.row);
      end
      CMD_RD, CMD_WR: begin
        line_key_t key = key_of(r, int'(c.bg), int'(c.ba), int'(bank_row[r][c.bg][c.ba]), int'(c.col));
        last_cas[r] = t;
        cas_count[r]++;
        if (kind == CMD_RD) begin
          rd_total++;
          if (rd_lines.exists(key)) rd_lines[key]++;
          else begin
            rd_lines[key] = 1;
            rd_first_ck[key] = t;
          end
        end else begin
          if (wr_lines.exists(key)) wr_lines[key]++;
          else begin
            wr_lines[key] = 1;
            wr_first_ck[key] = t;
          end
        end
      end
      CMD_MRW, CMD_MRR: begin
        mr_ck.push_back(t);
        mr_rank.push_back(r);
      end
      CMD_MPC: begin
        if (c.mpc_op == MPC_ZQCAL_START) begin
          last_zq_start[r] = t;
          zq_start_ck[r].push_back(t);
        end else if (c.mpc_op == MPC_ZQCAL_LATCH) begin
          if (last_zq_start[r] == NEVER)
            fail("ZQ calibration", r, t, "ZQCAL latch after a ZQCAL start", "latch with no start");
          else
            need_gap("tZQCAL", r, t, last_zq_start[r], longint'(cfg.timing.zqcal), "ZQCAL start");
          last_zq_start[r] = NEVER;
          last_zq_latch[r] = t;
          zq_latch_ck[r].push_back(t);
        end
      end
      default: ;
    endcase
    last_cmd[r] = t;
  endfunction

  initial clear_history();

  // the checker keeps its state in place, like the device model
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      clear_state();
    end else if (!dfi_reset_n) begin
      clear_state();
      cycle = cycle + 1;
    end else begin
      for (int k = 0; k < NUM_SLOTS; k++)
        if (dfi_cmd[k].valid) take(dfi_cmd[k], 8 * cycle + longint'(k));
      cycle = cycle + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
