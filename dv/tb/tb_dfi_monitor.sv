module tb_dfi_monitor
  import qs_pkg::*;
  import qs_tb_pkg::*;
#(
    parameter int unsigned SC_ID = 0
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input tb_dram_cfg_t                               cfg,
    input qs_dfi_cmd_t [NUM_SLOTS-1:0]                dfi_cmd,
    input logic        [NUM_SLOTS-1:0]                dfi_wrdata_en,
    input logic        [NUM_SLOTS-1:0]                dfi_rddata_valid,
    input logic                                       window_on,
    input logic                                       refresh_check_on,
    input logic                                       dfi_reset_n
);
  import tb_env_pkg::*;

  longint cmd_count[32];
  longint busy_phases;
  longint window_phases;
  longint cycle;
  longint refab_count[2];
  longint ref_start_ck[2];
  bit     ref_started[2];
  longint max_credit[2];
  longint min_credit[2];
  bit     trace_on;

  // +dfi_trace prints every command and the data-bus phases of each window cycle
  initial trace_on = $test$plusargs("dfi_trace");

  function automatic void clear_counts();
    foreach (cmd_count[i]) cmd_count[i] = 0;
    busy_phases = 0;
    window_phases = 0;
  endfunction

  function automatic real utilization();
    return (window_phases == 0) ? 0.0 : real'(busy_phases) / real'(window_phases);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      for (int r = 0; r < 2; r++) begin
        refab_count[r] = 0;
        ref_started[r] = 0;
        max_credit[r] = 0;
        min_credit[r] = 0;
      end
    end else begin
      // command census
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (dfi_cmd[k].valid) begin
          cmd_count[int'(dfi_cmd[k].cmd)]++;
          // the interval timer starts with the first latch of power-up to the last configured rank, and
          // the latches of periodic calibration leave it running
          if (dfi_cmd[k].cmd == CMD_MPC && dfi_cmd[k].mpc_op == MPC_ZQCAL_LATCH && !ref_started[0] &&
              dfi_cmd[k].rank == (cfg.rank2 ? 1'b1 : 1'b0)) begin
            for (int r = 0; r < 2; r++) begin
              ref_started[r] = 1;
              ref_start_ck[r] = cycle * 8;
              refab_count[r] = 0;
            end
          end
          if (dfi_cmd[k].cmd == CMD_REFAB) refab_count[dfi_cmd[k].rank] = refab_count[dfi_cmd[k].rank] + 1;
        end
      end

      // command trace
      if (trace_on && window_on) begin
        automatic int queued[2] = '{0, 0};
        automatic string line;
        for (int e = 0; e < RQ_DEPTH; e++) begin
          if (tb_top.u_dut.g_sc[SC_ID].u_subchannel.cq_sch_rd_entry[e].valid)
            queued[tb_top.u_dut.g_sc[SC_ID].u_subchannel.cq_sch_rd_entry[e].addr.rank]++;
        end
        line = $sformatf("DFI sc%0d %0d bus %02h rq %0d %0d", SC_ID, cycle,
                         dfi_wrdata_en | dfi_rddata_valid, queued[0], queued[1]);
        for (int k = 0; k < NUM_SLOTS; k++) begin
          if (dfi_cmd[k].valid) begin
            line = {line, $sformatf(" | %0d %s r%0d g%0d b%0d row %0d col %0d%s", k,
                                    dfi_cmd[k].cmd.name(), dfi_cmd[k].rank, dfi_cmd[k].bg,
                                    dfi_cmd[k].ba, dfi_cmd[k].row, dfi_cmd[k].col,
                                    dfi_cmd[k].ap ? " ap" : "")};
          end
        end
        $display("%s", line);
      end

      // data-bus utilization
      if (window_on) begin
        busy_phases += $countones(dfi_wrdata_en | dfi_rddata_valid);
        window_phases += NUM_SLOTS;
      end

      // refresh credit in the 1x mode
      if (refresh_check_on && cfg.ref_mode == REF_1X_AB && cfg.timing.refi1 != 0) begin
        for (int r = 0; r < 2; r++) begin
          if (ref_started[r] && (r == 0 || cfg.rank2)) begin
            automatic longint elapsed = (cycle * 8 + 7 - ref_start_ck[r]) / longint'(cfg.timing.refi1);
            automatic longint credit = elapsed - refab_count[r];
            if (credit > max_credit[r]) max_credit[r] = credit;
            if (credit < min_credit[r]) min_credit[r] = credit;
            if (credit > longint'(cfg.postpone_max))
              tb_fail($sformatf("sc%0d rank %0d refresh postponed", SC_ID, r),
                      $sformatf("refresh credit at most %0d", cfg.postpone_max),
                      $sformatf("credit %0d (%0d intervals, %0d REFab)", credit, elapsed, refab_count[r]));
            if (credit < -longint'(cfg.pullin_max))
              tb_fail($sformatf("sc%0d rank %0d refresh pulled in", SC_ID, r),
                      $sformatf("refresh credit at least -%0d", cfg.pullin_max),
                      $sformatf("credit %0d (%0d intervals, %0d REFab)", credit, elapsed, refab_count[r]));
          end
        end
      end

      if (!dfi_reset_n) begin
        ref_started[0] = 0;
        ref_started[1] = 0;
      end
      cycle = cycle + 1;
    end
  end

endmodule
