module tb_coverage
  import qs_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic        [NUM_PORTS-1:0]             awvalid,
    input logic        [NUM_PORTS-1:0]             awready,
    input logic        [NUM_PORTS-1:0][       7:0] awlen,
    input logic        [NUM_PORTS-1:0][       2:0] awsize,
    input logic        [NUM_PORTS-1:0][       1:0] awburst,
    input logic        [NUM_PORTS-1:0][       5:0] awoffset,
    input logic        [NUM_PORTS-1:0]             arvalid,
    input logic        [NUM_PORTS-1:0]             arready,
    input logic        [NUM_PORTS-1:0][       7:0] arlen,
    input logic        [NUM_PORTS-1:0][       2:0] arsize,
    input logic        [NUM_PORTS-1:0][       1:0] arburst,
    input logic        [NUM_PORTS-1:0][       5:0] aroffset,
    input logic        [NUM_PORTS-1:0]             rvalid,
    input logic        [NUM_PORTS-1:0]             rready,
    input logic        [NUM_PORTS-1:0][       1:0] rresp,
    input logic        [NUM_PORTS-1:0]             ruser,
    input logic        [NUM_PORTS-1:0]             bvalid,
    input logic        [NUM_PORTS-1:0]             bready,
    input logic        [NUM_PORTS-1:0][       1:0] bresp,
    input logic        [NUM_PORTS-1:0][      63:0] wstrb,
    input logic        [NUM_PORTS-1:0]             wvalid,
    input logic        [NUM_PORTS-1:0]             wready,
    input qs_dfi_cmd_t [   NUM_SC-1:0][NUM_SLOTS-1:0] dfi_cmd,
    input logic                                    pslverr,
    input logic                                    pready
);

  typedef enum int {
    SCN_RAW_DURING_DRAIN,
    SCN_REFRESH_IN_STREAK,
    SCN_WAW_DURING_DRAIN,
    SCN_PARTIAL_RAW,
    SCN_ECC_CORRECTED,
    SCN_ECC_UNCORRECTABLE,
    SCN_POISON_PARTIAL,
    SCN_POISON_REPAIRED,
    SCN_RESET_IDLE,
    SCN_RESET_MID_TRAFFIC,
    SCN_RESET_FIRST_CYCLE,
    SCN_QUIESCENT_WRITE,
    SCN_RUNNING_Q_REFUSED,
    SCN_DECERR_WRITE,
    SCN_DECERR_READ,
    SCN_REFSB_IN_STREAK,
    SCN_RFM_ABOVE_RAAIMT,
    SCN_RFM_AT_RAAMMT,
    SCN_ROW_MITIGATED,
    SCN_PORT_IDLE_RETURN,
    SCN_HAMMER_UNDER_LOAD
  } tb_scenario_e;

  tb_scenario_e scenario;
  int           port_sel;
  logic [2:0]   cmd_sel;

  covergroup cg_aw with function sample(logic [7:0] len, logic [2:0] size, logic [1:0] burst, logic [5:0] offset);
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_len: coverpoint len {bins one = {0}; bins short_len = {[1 : 3]}; bins mid = {[4 : 15]}; bins long_len = {[16 : 255]};}
    cp_size: coverpoint size {bins narrow = {[0 : 5]}; bins full = {6};}
    cp_align: coverpoint (offset != 0) {bins aligned = {0}; bins unaligned = {1};}
    x_burst_size: cross cp_burst, cp_size;
  endgroup

  covergroup cg_ar with function sample(logic [7:0] len, logic [2:0] size, logic [1:0] burst, logic [5:0] offset);
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_len: coverpoint len {bins one = {0}; bins short_len = {[1 : 3]}; bins mid = {[4 : 15]}; bins long_len = {[16 : 255]};}
    cp_size: coverpoint size {bins narrow = {[0 : 5]}; bins full = {6};}
    cp_align: coverpoint (offset != 0) {bins aligned = {0}; bins unaligned = {1};}
    x_burst_size: cross cp_burst, cp_size;
  endgroup

  covergroup cg_wstrb with function sample(logic [63:0] strb);
    cp_strb: coverpoint ((strb == '1) ? 2 : (strb == '0) ? 0 : 1) {bins none = {0}; bins partial = {1}; bins full = {2};}
  endgroup

  covergroup cg_resp with function sample(logic is_read, logic [1:0] resp, logic user);
    cp_kind: coverpoint is_read {bins write = {0}; bins read = {1};}
    cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    cp_user: coverpoint user {bins clear = {0}; bins poison = {1};}
    // b never carries slverr, and verilator ignores binsof, so the pairs are listed instead of crossed
    cp_kind_resp: coverpoint {is_read, resp} {
      bins write_okay = {3'b000}; bins write_decerr = {3'b011}; bins read_okay = {3'b100}; bins read_slverr = {3'b110};
      bins read_decerr = {3'b111};
    }
  endgroup

  covergroup cg_dfi with function sample(qs_cmd_e cmd);
    cp_cmd: coverpoint cmd {
      bins act = {CMD_ACT}; bins rd = {CMD_RD}; bins wr = {CMD_WR}; bins pre = {CMD_PRE}; bins preab = {CMD_PREAB};
      bins refab = {CMD_REFAB}; bins refsb = {CMD_REFSB}; bins rfm = {CMD_RFMAB, CMD_RFMSB}; bins mrw = {CMD_MRW};
      bins mrr = {CMD_MRR}; bins mpc = {CMD_MPC}; bins pde = {CMD_PDE}; bins pdx = {CMD_PDX}; bins sre = {CMD_SRE};
      bins srx = {CMD_SRX};
    }
  endgroup

  covergroup cg_apb with function sample(logic err);
    cp_err: coverpoint err {bins okay = {0}; bins slverr = {1};}
  endgroup

  covergroup cg_scenario with function sample(tb_scenario_e s);
    // an int enum gets 64 automatic bins over the int range in this simulator, so each value has its own bin
    cp_scenario: coverpoint s {
      bins raw_during_drain = {SCN_RAW_DURING_DRAIN};
      bins refresh_in_streak = {SCN_REFRESH_IN_STREAK};
      bins waw_during_drain = {SCN_WAW_DURING_DRAIN};
      bins partial_raw = {SCN_PARTIAL_RAW};
      bins ecc_corrected = {SCN_ECC_CORRECTED};
      bins ecc_uncorrectable = {SCN_ECC_UNCORRECTABLE};
      bins poison_partial = {SCN_POISON_PARTIAL};
      bins poison_repaired = {SCN_POISON_REPAIRED};
      bins reset_idle = {SCN_RESET_IDLE};
      bins reset_mid_traffic = {SCN_RESET_MID_TRAFFIC};
      bins reset_first_cycle = {SCN_RESET_FIRST_CYCLE};
      bins quiescent_write = {SCN_QUIESCENT_WRITE};
      bins running_q_refused = {SCN_RUNNING_Q_REFUSED};
      bins decerr_write = {SCN_DECERR_WRITE};
      bins decerr_read = {SCN_DECERR_READ};
      bins refsb_in_streak = {SCN_REFSB_IN_STREAK};
      bins rfm_above_raaimt = {SCN_RFM_ABOVE_RAAIMT};
      bins rfm_at_raammt = {SCN_RFM_AT_RAAMMT};
      bins row_mitigated = {SCN_ROW_MITIGATED};
      bins port_idle_return = {SCN_PORT_IDLE_RETURN};
      bins hammer_under_load = {SCN_HAMMER_UNDER_LOAD};
    }
  endgroup

  cg_aw       aw_cov = new();
  cg_ar       ar_cov = new();
  cg_wstrb    wstrb_cov = new();
  cg_resp     resp_cov = new();
  cg_dfi      dfi_cov = new();
  cg_apb      apb_cov = new();
  cg_scenario scenario_cov = new();

  function automatic void hit(tb_scenario_e s);
    scenario_cov.sample(s);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (awvalid[p] && awready[p]) aw_cov.sample(awlen[p], awsize[p], awburst[p], awoffset[p]);
        if (arvalid[p] && arready[p]) ar_cov.sample(arlen[p], arsize[p], arburst[p], aroffset[p]);
        if (wvalid[p] && wready[p]) wstrb_cov.sample(wstrb[p]);
        if (rvalid[p] && rready[p]) resp_cov.sample(1'b1, rresp[p], ruser[p]);
        if (bvalid[p] && bready[p]) resp_cov.sample(1'b0, bresp[p], 1'b0);
      end
      for (int s = 0; s < NUM_SC; s++)
        for (int k = 0; k < NUM_SLOTS; k++) if (dfi_cmd[s][k].valid) dfi_cov.sample(dfi_cmd[s][k].cmd);
      if (pready) apb_cov.sample(pslverr);
    end
  end

  // corner cases of the requirements, followed on the dfi and at unit boundaries
  localparam int unsigned STREAK_MIN = 16;
  localparam int unsigned HAMMER_ACTS = 2;
  localparam int unsigned RECENT = 8;

  logic [NUM_SC-1:0] raw_in_drain;
  logic [NUM_SC-1:0] ref_in_streak;
  logic [NUM_SC-1:0] fail_to_erasure;
  logic [NUM_SC-1:0] four_port_hammer;
  logic [NUM_SC-1:0] sr_with_writes;

  for (genvar s = 0; s < NUM_SC; s++) begin : g_corner
    logic [RECENT-1:0] wr_recent;
    logic [RECENT-1:0] arrive_recent;
    logic corrected_seen;
    logic mark_prev;
    logic sr_armed;
    logic sr_wrote;
    int streak[NUM_BANKS];
    logic [ROW_W-1:0] open_row[NUM_BANKS];
    logic [NUM_BANKS-1:0] cut;
    logic [ROW_W-1:0] cut_row[NUM_BANKS];
    int hammer_acts[NUM_BANKS][NUM_PORTS];
    logic [ROW_W-1:0] hammer_row[NUM_BANKS][NUM_PORTS];

    function automatic logic covers(qs_dfi_cmd_t c, int bank);
      logic [BANK_W-1:0] b = BANK_W'(bank);
      return (c.cmd inside {CMD_REFAB, CMD_RFMAB} && c.rank == b[BANK_W-1-:RANK_W]) ||
          (c.cmd inside {CMD_REFSB, CMD_RFMSB} && c.rank == b[BANK_W-1-:RANK_W] && c.ba == b[BA_W-1:0]);
    endfunction

    function automatic logic four_rows(int bank);
      logic ok = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hammer_acts[bank][p] < HAMMER_ACTS) ok = 1'b0;
        for (int q = 0; q < p; q++) if (hammer_row[bank][p] == hammer_row[bank][q]) ok = 1'b0;
      end
      return ok;
    endfunction

    // the trackers update their own state in place
    /* verilator lint_off BLKSEQ */
    always @(posedge clk) begin
      logic wr_now;
      logic fwd;
      logic mark;
      logic sr_req;
      qs_act_evt_t act;
      int act_bank;

      raw_in_drain[s] <= 1'b0;
      ref_in_streak[s] <= 1'b0;
      fail_to_erasure[s] <= 1'b0;
      four_port_hammer[s] <= 1'b0;
      sr_with_writes[s] <= 1'b0;

      if (!rst_n) begin
        wr_recent = '0;
        arrive_recent = '0;
        corrected_seen = 1'b0;
        mark_prev = 1'b0;
        sr_armed = 1'b0;
        sr_wrote = 1'b0;
        cut = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          streak[b] = 0;
          for (int p = 0; p < NUM_PORTS; p++) hammer_acts[b][p] = 0;
        end
      end else begin
        fwd = tb_top.u_dut.g_sc[s].u_subchannel.u_ecc.cq_ecc_fwd.valid;
        mark = tb_top.u_dut.g_sc[s].u_subchannel.u_ecc.u_rd.u_erase.any_mark;
        sr_req = tb_top.u_dut.cfg.pwr.sr_req;
        act = tb_top.u_dut.g_sc[s].u_subchannel.u_refresh_rh.sch_rh_act;

        wr_now = 1'b0;
        for (int k = 0; k < NUM_SLOTS; k++) begin
          if (dfi_cmd[s][k].valid) begin
            automatic qs_dfi_cmd_t c = dfi_cmd[s][k];
            automatic int bank = int'({c.rank, c.bg, c.ba});
            case (c.cmd)
              CMD_WR: wr_now = 1'b1;
              CMD_ACT: begin
                if (cut[bank] && c.row == cut_row[bank]) ref_in_streak[s] <= 1'b1;
                cut[bank] = 1'b0;
                open_row[bank] = c.row;
                streak[bank] = 0;
              end
              CMD_SRE: if (sr_armed && sr_wrote) sr_with_writes[s] <= 1'b1;
              default: ;
            endcase
            if (c.cmd inside {CMD_RD, CMD_WR}) streak[bank]++;
            for (int b = 0; b < NUM_BANKS; b++) begin
              if (covers(c, b)) begin
                if (c.cmd inside {CMD_REFAB, CMD_REFSB} && streak[b] >= STREAK_MIN) begin
                  cut[b] = 1'b1;
                  cut_row[b] = open_row[b];
                end
                if (c.cmd inside {CMD_RFMAB, CMD_RFMSB}) begin
                  if (four_rows(b)) four_port_hammer[s] <= 1'b1;
                  for (int p = 0; p < NUM_PORTS; p++) hammer_acts[b][p] = 0;
                end
              end
            end
          end
        end

        // read served from a queued write while the write batch is on the bus
        if (fwd && (wr_now || wr_recent != '0)) raw_in_drain[s] <= 1'b1;
        wr_recent = {wr_recent[RECENT-2:0], wr_now};

        // the device mark turns on while read data is arriving
        if (tb_top.u_dut.g_sc[s].u_subchannel.u_ecc.sc_ras_event.valid &&
            tb_top.u_dut.g_sc[s].u_subchannel.u_ecc.sc_ras_event.kind == EV_CORRECTED) corrected_seen = 1'b1;
        if (mark && !mark_prev && corrected_seen && arrive_recent != '0) fail_to_erasure[s] <= 1'b1;
        arrive_recent = {arrive_recent[RECENT-2:0], tb_top.u_dut.g_sc[s].u_subchannel.u_ecc.u_rd.in_use};
        mark_prev = mark;

        if (act.valid && act.src < SRC_W'(NUM_PORTS)) begin
          act_bank = int'(qs_bank_index(act.bank));
          hammer_acts[act_bank][PORT_W'(act.src)]++;
          hammer_row[act_bank][PORT_W'(act.src)] = act.row;
        end

        // writes still queued when self-refresh was requested
        if (sr_req && !sr_armed) sr_wrote = 1'b0;
        if (sr_req && wr_now) sr_wrote = 1'b1;
        sr_armed = sr_req;
      end
    end
    /* verilator lint_on BLKSEQ */

    c_raw_in_drain :
    cover property (@(posedge clk) raw_in_drain[s]);
    c_ref_in_streak :
    cover property (@(posedge clk) ref_in_streak[s]);
    c_fail_to_erasure :
    cover property (@(posedge clk) fail_to_erasure[s]);
    c_four_port_hammer :
    cover property (@(posedge clk) four_port_hammer[s]);
    c_sr_with_writes :
    cover property (@(posedge clk) sr_with_writes[s]);
  end

endmodule
