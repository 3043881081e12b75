module qs_ip_rank
  import qs_pkg::*;
  import qs_ip_pkg::*;
#(
    parameter int unsigned IDLE_W = 24,
    parameter int unsigned ZQ_WAIT_W = 16,
    parameter int unsigned SETTLE_CYCLES = 6,
    parameter int unsigned PD_QUIET_CYCLES = 3
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic present,

    // power settings
    input logic [         15:0] pd_idle,
    input logic [   IDLE_W-1:0] sr_idle,
    input logic                 sr_req,
    input logic [   IDLE_W-1:0] zq_interval,
    input logic [ZQ_WAIT_W-1:0] zq_cycles,

    // work seen for the rank
    input logic rank_busy,
    input logic refresh_wanted,
    input logic mailbox_wanted,
    input logic sre_block,

    // command wanted by the rank and its acknowledgement
    output logic               ip_rank_req_valid,
    output qs_ip_level_e       ip_rank_req_level,
    output qs_cmd_e            ip_rank_req_cmd,
    output logic         [7:0] ip_rank_req_mpc_op,
    input  logic               ack_valid,
    input  qs_cmd_e            ack_cmd,
    input  logic         [7:0] ack_mpc_op,

    // state
    output logic          ip_rank_awake,
    output logic          ip_rank_hold,
    output logic          ip_rank_asleep,
    output logic          ip_rank_act_block,
    output qs_pwr_state_e ip_rank_pwr
);

  typedef enum logic [2:0] {
    RK_ACTIVE,
    RK_SR_DRAIN,
    RK_PD,
    RK_SR,
    RK_SR_REFRESH
  } qs_ip_rank_state_e;

  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned PD_QUIET_W = $clog2(PD_QUIET_CYCLES + 1);

  qs_ip_rank_state_e state_q;
  logic [IDLE_W-1:0] idle_q;
  logic [SETTLE_W-1:0] settle_q;
  logic soft_q;
  logic [PD_QUIET_W-1:0] pd_quiet_q;

  logic [IDLE_W-1:0] zq_timer_q;
  logic zq_due_q;
  logic zq_wait_q;
  logic zq_latch_q;
  logic [ZQ_WAIT_W-1:0] zq_count_q;

  logic pd_reached;
  logic pd_allowed;
  logic sr_reached;
  logic sr_want;
  logic zq_busy;
  logic zq_tick;
  logic pd_wake;
  logic sr_exit;
  logic drain_done;

  logic ack_pde;
  logic ack_pdx;
  logic ack_sre;
  logic ack_srx;
  logic ack_refab;
  logic ack_zq_start;
  logic ack_zq_latch;

  // idle and entry decisions
  assign pd_reached = (pd_idle != '0) && (idle_q >= IDLE_W'(pd_idle));
  assign sr_reached = (sr_idle != '0) && (idle_q >= sr_idle);
  assign sr_want = present && (sr_req || sr_reached);
  assign zq_busy = zq_wait_q || zq_latch_q;
  assign pd_wake = rank_busy || refresh_wanted || mailbox_wanted || (zq_due_q && (zq_interval != '0)) ||
      sr_want;
  assign sr_exit = !sr_req && (soft_q || rank_busy || mailbox_wanted);
  assign drain_done = (settle_q == '0) && !rank_busy && !zq_busy;
  assign pd_allowed = pd_reached && !pd_wake && !zq_busy;

  assign ack_pde = ack_valid && (ack_cmd == CMD_PDE);
  assign ack_pdx = ack_valid && (ack_cmd == CMD_PDX);
  assign ack_sre = ack_valid && (ack_cmd == CMD_SRE);
  assign ack_srx = ack_valid && (ack_cmd == CMD_SRX);
  assign ack_refab = ack_valid && (ack_cmd == CMD_REFAB);
  assign ack_zq_start = ack_valid && (ack_cmd == CMD_MPC) && (ack_mpc_op == MPC_ZQCAL_START);
  assign ack_zq_latch = ack_valid && (ack_cmd == CMD_MPC) && (ack_mpc_op == MPC_ZQCAL_LATCH);

  // power state
  // acknowledgements move the state whatever it is now, because a request
  // stays loaded after the condition that raised it has gone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= RK_ACTIVE;
      idle_q   <= '0;
      settle_q <= '0;
      soft_q   <= 1'b0;
    end else if (!run || !present) begin
      state_q  <= RK_ACTIVE;
      idle_q   <= '0;
      settle_q <= '0;
      soft_q   <= 1'b0;
    end else begin
      if (state_q inside {RK_ACTIVE, RK_PD}) begin
        if (rank_busy) idle_q <= '0;
        else if (idle_q != '1) idle_q <= idle_q + 1'b1;
      end else begin
        idle_q <= '0;
      end

      if (settle_q != '0) settle_q <= settle_q - 1'b1;

      if (ack_pde) begin
        state_q <= RK_PD;
      end else if (ack_pdx) begin
        state_q <= RK_ACTIVE;
      end else if (ack_sre) begin
        // an SRE still sent after its entry was abandoned leaves at once, as after SR_REQ
        state_q <= RK_SR;
        soft_q  <= soft_q || sr_req || (state_q != RK_SR_DRAIN);
      end else if (ack_srx) begin
        state_q <= RK_SR_REFRESH;
      end else if (ack_refab && state_q == RK_SR_REFRESH) begin
        state_q <= RK_ACTIVE;
        soft_q  <= 1'b0;
      end else begin
        case (state_q)
          RK_ACTIVE: begin
            if (sr_want) begin
              state_q  <= RK_SR_DRAIN;
              settle_q <= SETTLE_W'(SETTLE_CYCLES);
              soft_q   <= sr_req;
            end
          end
          RK_SR_DRAIN: begin
            if (soft_q && !sr_req) begin
              state_q <= RK_ACTIVE;
              soft_q  <= 1'b0;
            end
          end
          RK_SR: begin
            if (sr_req) soft_q <= 1'b1;
          end
          RK_PD, RK_SR_REFRESH: state_q <= state_q;
          default: state_q <= RK_ACTIVE;
        endcase
      end
    end
  end

  // power-down quiet time
  // a refresh or rfm that is withdrawn can still have its closing PRE placed two cycles later, so
  // PDE is asked for only after three quiet cycles to keep it clear of that PRE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_quiet_q <= '0;
    end else if (!run || !present || (state_q != RK_ACTIVE) || !pd_allowed) begin
      pd_quiet_q <= '0;
    end else if (pd_quiet_q != PD_QUIET_W'(PD_QUIET_CYCLES)) begin
      pd_quiet_q <= pd_quiet_q + 1'b1;
    end
  end

  // periodic zq
  assign zq_tick = (zq_interval != '0) && (zq_timer_q >= zq_interval - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_timer_q <= '0;
      zq_due_q   <= 1'b0;
      zq_wait_q  <= 1'b0;
      zq_latch_q <= 1'b0;
      zq_count_q <= '0;
    end else if (!run || !present) begin
      zq_timer_q <= '0;
      zq_due_q   <= 1'b0;
      zq_wait_q  <= 1'b0;
      zq_latch_q <= 1'b0;
      zq_count_q <= '0;
    end else begin
      // the interval runs from each start, so starts are never closer than ZQ_INTERVAL
      zq_timer_q <= (zq_tick || ack_zq_start || (zq_interval == '0)) ? '0 : zq_timer_q + 1'b1;
      if (zq_tick) zq_due_q <= 1'b1;
      else if (ack_zq_start || (zq_interval == '0)) zq_due_q <= 1'b0;

      if (ack_zq_start) begin
        zq_wait_q  <= 1'b1;
        zq_count_q <= zq_cycles;
      end else if (zq_wait_q) begin
        if (zq_count_q == '0) begin
          zq_wait_q  <= 1'b0;
          zq_latch_q <= 1'b1;
        end else begin
          zq_count_q <= zq_count_q - 1'b1;
        end
      end
      if (ack_zq_latch) zq_latch_q <= 1'b0;
    end
  end

  // command wanted now
  always_comb begin
    ip_rank_req_valid  = 1'b0;
    ip_rank_req_level  = LVL_IP_NONE;
    ip_rank_req_cmd    = CMD_NOP;
    ip_rank_req_mpc_op = '0;
    case (state_q)
      RK_PD: begin
        if (pd_wake) begin
          ip_rank_req_valid = 1'b1;
          ip_rank_req_level = LVL_IP_WAKE;
          ip_rank_req_cmd   = CMD_PDX;
        end
      end
      RK_SR: begin
        if (sr_exit) begin
          ip_rank_req_valid = 1'b1;
          ip_rank_req_level = LVL_IP_WAKE;
          ip_rank_req_cmd   = CMD_SRX;
        end
      end
      RK_SR_REFRESH: begin
        ip_rank_req_valid = 1'b1;
        ip_rank_req_level = LVL_IP_WAKE;
        ip_rank_req_cmd   = CMD_REFAB;
      end
      RK_SR_DRAIN: begin
        if (zq_latch_q) begin
          ip_rank_req_valid  = 1'b1;
          ip_rank_req_level  = LVL_IP_ZQ_LATCH;
          ip_rank_req_cmd    = CMD_MPC;
          ip_rank_req_mpc_op = MPC_ZQCAL_LATCH;
        end else if (drain_done && !sre_block) begin
          ip_rank_req_valid = 1'b1;
          ip_rank_req_level = LVL_IP_ENTRY;
          ip_rank_req_cmd   = CMD_SRE;
        end
      end
      RK_ACTIVE: begin
        if (zq_latch_q) begin
          ip_rank_req_valid  = 1'b1;
          ip_rank_req_level  = LVL_IP_ZQ_LATCH;
          ip_rank_req_cmd    = CMD_MPC;
          ip_rank_req_mpc_op = MPC_ZQCAL_LATCH;
        end else if (zq_due_q && !zq_busy && (zq_interval != '0)) begin
          ip_rank_req_valid  = 1'b1;
          ip_rank_req_level  = LVL_IP_ENTRY;
          ip_rank_req_cmd    = CMD_MPC;
          ip_rank_req_mpc_op = MPC_ZQCAL_START;
        end else if (pd_allowed && (pd_quiet_q == PD_QUIET_W'(PD_QUIET_CYCLES))) begin
          ip_rank_req_valid = 1'b1;
          ip_rank_req_level = LVL_IP_SLEEP;
          ip_rank_req_cmd   = CMD_PDE;
        end
      end
      default: ip_rank_req_valid = 1'b0;
    endcase
  end

  assign ip_rank_awake = (state_q == RK_ACTIVE) || (state_q == RK_SR_DRAIN);
  assign ip_rank_hold = (state_q == RK_SR_DRAIN);
  assign ip_rank_asleep = (state_q == RK_SR);
  assign ip_rank_act_block = (state_q == RK_SR) || (state_q == RK_SR_REFRESH);

  always_comb begin
    case (state_q)
      RK_PD: ip_rank_pwr = PWR_DOWN;
      RK_SR: ip_rank_pwr = PWR_SELF_REFRESH;
      RK_ACTIVE, RK_SR_DRAIN, RK_SR_REFRESH: ip_rank_pwr = PWR_ACTIVE;
      default: ip_rank_pwr = PWR_ACTIVE;
    endcase
  end

endmodule
