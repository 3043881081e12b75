module tb_ddr5_subch
  import qs_pkg::*;
  import qs_tb_pkg::*;
#(
    parameter int unsigned SC_ID = 0
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  tb_dram_cfg_t                                   cfg,
    input  qs_dfi_cmd_t  [NUM_SLOTS-1:0]                   dfi_cmd,
    input  logic         [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_wrdata,
    input  logic         [NUM_SLOTS-1:0]                   dfi_wrdata_en,
    output logic         [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_rddata,
    output logic         [NUM_SLOTS-1:0]                   dfi_rddata_valid,
    input  logic                                           dfi_reset_n,
    input  logic                                           dfi_init_start,
    output logic                                           dfi_init_complete,
    output int unsigned                                    violations
);

  // the model is kept in a class so that its code is compiled once for both subchannels
  tb_ddr5_device device;

  // mirrors of the model state, read by reference from the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  longint cycle;
  string last_rule;
  longint unsigned stat_cmd_count[32];
  longint unsigned stat_rd_phases;
  longint unsigned stat_wr_phases;
  longint unsigned stat_total_phases;
  longint unsigned stat_refab_count[NUM_RANKS];
  longint unsigned stat_refsb_count[NUM_RANKS];
  longint unsigned stat_rfm_count[NUM_RANKS];
  int unsigned stat_max_row_acts;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tb_ddr5_device model();
    if (device == null) device = new(SC_ID);
    return device;
  endfunction

  function automatic void mirror_stats();
    stat_cmd_count = model().stat_cmd_count;
    stat_rd_phases = device.stat_rd_phases;
    stat_wr_phases = device.stat_wr_phases;
    stat_total_phases = device.stat_total_phases;
    stat_refab_count = device.stat_refab_count;
    stat_refsb_count = device.stat_refsb_count;
    stat_rfm_count = device.stat_rfm_count;
    stat_max_row_acts = device.stat_max_row_acts;
    last_rule = device.last_rule;
  endfunction

  // api for the testbench

  function automatic void expect_violations();
    model().violations_expected = 1'b1;
  endfunction

  function automatic void check_enable(bit timing, bit refresh, bit hammer);
    model().check_enable(timing, refresh, hammer);
  endfunction

  function automatic void inject_flip(int rank, int bg, int ba, int row, int col, int bit_index);
    model().inject_flip(rank, bg, ba, row, col, bit_index);
  endfunction

  function automatic void inject_stuck(int rank, int bg, int ba, int row, int col, int bit_index,
                                       bit value);
    model().inject_stuck(rank, bg, ba, row, col, bit_index, value);
  endfunction

  function automatic void fail_device(int rank, int dev, int mode);
    model().fail_device(rank, dev, mode);
  endfunction

  function automatic void clear_faults();
    model().clear_faults();
  endfunction

  function automatic void backdoor_write(int rank, int bg, int ba, int row, int col,
                                         tb_burst_t burst);
    model().backdoor_write(rank, bg, ba, row, col, burst);
  endfunction

  // returns the cells as stored, flips and stuck bits included, without device failures
  function automatic void backdoor_read(int rank, int bg, int ba, int row, int col,
                                        output tb_burst_t burst);
    model().backdoor_read(rank, bg, ba, row, col, burst);
  endfunction

  function automatic int unsigned get_rule_count(string rule);
    return model().get_rule_count(rule);
  endfunction

  function automatic void stats_clear();
    model().stats_clear();
    mirror_stats();
  endfunction

  // the model is a behavioral process whose mirrors are updated in place
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model().reset();
    else model().step(cfg, dfi_cmd, dfi_wrdata, dfi_wrdata_en, dfi_reset_n, dfi_init_start);
    dfi_rddata <= device.rddata;
    dfi_rddata_valid <= device.rddata_valid;
    dfi_init_complete <= device.init_complete;
    violations <= device.violations;
    cycle <= device.cycle;
    mirror_stats();
  end
  /* verilator lint_on BLKSEQ */

endmodule
