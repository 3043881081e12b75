module tb_te_ref
  import qs_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input qs_cfg_t                     cfg,
    input qs_dfi_cmd_t [NUM_SLOTS-1:0] slots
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
  bit     rank_pd[NUM_RANKS];
  bit     rank_sr[NUM_RANKS];
  longint cycle;
  bit     spill;

  int count_cmd[qs_cmd_e];
  int errors;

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
      rank_pd[r] = 0;
      rank_sr[r] = 0;
    end
    spill = 0;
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
          need(t >= rank_rd[r] + longint'(cfg.timing.ccd_s), "tCCD_S", c, t);
          need(t >= rank_wr[r] + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wtr_s), "tWTR_S", c, t);
          need(t >= rank_rd[o] + 8 + longint'(cfg.timing.rtrs), "rank to rank RD-RD", c, t);
          need(t >= rank_wr[o] + 8, "bus WR-RD other rank", c, t);
          need(t + longint'(cfg.timing.cl) >= rank_wr[o] + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.rtrs),
               "rank to rank WR-RD", c, t);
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
        end else begin
          bank[b].wr = t;
          bg_wr[r][g] = t;
          rank_wr[r] = t;
        end
        if (c.ap) begin
          longint pre_at;
          pre_at = bank[b].act + longint'(cfg.timing.ras);
          if (c.cmd == CMD_RD && t + longint'(cfg.timing.rtp) > pre_at) pre_at = t + longint'(cfg.timing.rtp);
          if (c.cmd == CMD_WR && t + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wr) > pre_at) begin
            pre_at = t + longint'(cfg.timing.cwl) + 8 + longint'(cfg.timing.wr);
          end
          bank[b].open = 0;
          bank[b].closed_at = pre_at;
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
      CMD_MRR: rank_block[r] = t + longint'(cfg.timing.mrr);
      CMD_MPC: if (c.mpc_op == MPC_ZQCAL_LATCH) rank_block[r] = t + longint'(cfg.timing.zqlat);
      CMD_PDE: begin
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
    clear();
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
    end else begin
      check_cycle(slots);
      cycle++;
    end
  end

endmodule
