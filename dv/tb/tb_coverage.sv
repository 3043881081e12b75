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
    x_kind_resp: cross cp_kind, cp_resp;
  endgroup

  covergroup cg_dfi with function sample(qs_cmd_e cmd);
    cp_cmd: coverpoint cmd {
      bins act = {CMD_ACT}; bins rd = {CMD_RD}; bins wr = {CMD_WR}; bins pre = {CMD_PRE}; bins preab = {CMD_PREAB};
      bins refab = {CMD_REFAB}; bins refsb = {CMD_REFSB}; bins rfm = {CMD_RFMAB, CMD_RFMSB}; bins mrw = {CMD_MRW};
      bins mpc = {CMD_MPC};
    }
  endgroup

  covergroup cg_apb with function sample(logic err);
    cp_err: coverpoint err {bins okay = {0}; bins slverr = {1};}
  endgroup

  covergroup cg_scenario with function sample(tb_scenario_e s);
    cp_scenario: coverpoint s;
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

endmodule
