package qs_tb_pkg;
  import qs_pkg::*;

  // what the device model needs to know of the programmed configuration
  typedef struct packed {
    logic            rank2;
    qs_density_e     density;
    qs_ref_mode_e    ref_mode;
    qs_timing_cfg_t  timing;
    logic [3:0]      postpone_max;
    logic [3:0]      pullin_max;
    logic [9:0]      raaimt;
    logic [9:0]      raammt;
    logic [9:0]      raa_ref_dec;
    logic [15:0]     row_threshold;
  } tb_dram_cfg_t;

  // performance timing set of the design description, 2 ranks of 16 Gb x4
  function automatic qs_timing_cfg_t tb_perf_timing();
    qs_timing_cfg_t t;
    t = '0;
    t.cl = 48;
    t.cwl = 46;
    t.rcd = 47;
    t.rp = 47;
    t.ras = 93;
    t.rc = 140;
    t.rrd_s = 8;
    t.rrd_l = 15;
    t.faw = 32;
    t.ccd_s = 8;
    t.ccd_l = 15;
    t.ccd_l_wr = 58;
    t.wtr_s = 8;
    t.wtr_l = 29;
    t.rtp = 22;
    t.wr = 87;
    t.rfc1 = 850;
    t.rfc2 = 461;
    t.rfcsb = 375;
    t.refi1 = 11232;
    t.refi2 = 5616;
    t.rtw = 14;
    t.rtrs = 2;
    t.mrd = 34;
    t.mrr = 34;
    t.refsbrd = 87;
    t.rfmab = 850;
    t.rfmsb = 375;
    t.xs = 870;
    t.xp = 22;
    t.pd = 22;
    t.zqcal = 2880;
    t.zqlat = 87;
    t.phy_wrlat = 8;
    t.phy_rdlat = 16;
    return t;
  endfunction

  // stress sets, each moving one family of constraints away from the performance set

  function automatic qs_timing_cfg_t tb_stress_small_rtp_rcd();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.rcd = 8;
    t.rtp = 2;
    return t;
  endfunction

  function automatic qs_timing_cfg_t tb_stress_ccd8();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.ccd_l = 8;
    t.ccd_l_wr = 16;
    return t;
  endfunction

  // tRC of two controller cycles, so a bank can be activated every other cycle
  function automatic qs_timing_cfg_t tb_stress_tight_rc();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.rcd = 4;
    t.ras = 8;
    t.rp = 8;
    t.rc = 16;
    t.rtp = 2;
    t.wr = 4;
    return t;
  endfunction

  function automatic qs_timing_cfg_t tb_stress_short_refi();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.refi1 = 640;
    t.refi2 = 320;
    t.rfc1 = 160;
    t.rfc2 = 96;
    t.rfcsb = 64;
    t.refsbrd = 16;
    t.rfmab = 160;
    t.rfmsb = 64;
    return t;
  endfunction

  function automatic qs_timing_cfg_t tb_stress_faw();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.faw = 128;
    return t;
  endfunction

  function automatic qs_timing_cfg_t tb_stress_turnaround();
    qs_timing_cfg_t t;
    t = tb_perf_timing();
    t.rtw = 40;
    t.wtr_s = 32;
    t.wtr_l = 64;
    t.rtrs = 12;
    return t;
  endfunction

  // the controller's own start-time checks on a timing set, which read only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit tb_timing_ok(qs_timing_cfg_t t);
    if (int'(t.cwl) + int'(t.phy_wrlat) < 32) return 1'b0;
    if (t.rcd == 0 || t.rp == 0 || t.ras == 0 || t.rc == 0) return 1'b0;
    if (t.ccd_s == 0 || t.ccd_l == 0 || t.rfc1 == 0 || t.refi1 == 0) return 1'b0;
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // register defaults for everything but the timing
  function automatic tb_dram_cfg_t tb_default_dram_cfg(qs_timing_cfg_t timing);
    tb_dram_cfg_t c;
    c = '0;
    c.rank2 = 1'b1;
    c.density = DENS_16GB;
    c.ref_mode = REF_1X_AB;
    c.timing = timing;
    c.postpone_max = 4'd4;
    c.pullin_max = 4'd4;
    c.raaimt = 10'h020;
    c.raammt = 10'h060;
    c.raa_ref_dec = 10'h020;
    c.row_threshold = 16'h0400;
    return c;
  endfunction

  // one stored burst: sixteen 40-bit beats, beat b at bits 40b+39:40b
  typedef logic [BURST_BEATS*BEAT_W-1:0] tb_burst_t;

  // device d drives the nibble at bit 4d of every beat, CB included
  function automatic int unsigned tb_dev_bit(int unsigned beat, int unsigned dev, int unsigned nibble_bit);
    return beat * BEAT_W + dev * 4 + nibble_bit;
  endfunction

endpackage
