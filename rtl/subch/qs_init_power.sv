module qs_init_power
  import qs_pkg::*;
#(
    parameter int unsigned SC_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input qs_cfg_t cfg,

    // dfi init handshake
    output logic dfi_reset_n,
    output logic dfi_init_start,
    input  logic dfi_init_complete,

    // maintenance commands and run permission
    output qs_maint_req_t ip_sch_maint,
    input  logic          sch_ip_maint_ack,
    output logic          ip_run,
    output logic          ip_qa_hold,

    // queue and bank state for power decisions
    input logic cq_empty,
    input logic te_all_idle,

    // software mode-register mailbox
    input  qs_mr_req_t reg_sc_mr_req,
    output qs_mr_rsp_t sc_reg_mr_rsp,
    input  logic                 phy_ip_mrr_valid,
    input  logic [MR_DATA_W-1:0] phy_ip_mrr_data,

    output logic ip_init_done,
    output logic ip_sr_active
);

  localparam int unsigned WAIT_W = 16;
  localparam logic [WAIT_W:0] ZQ_ROUND_UP = (WAIT_W + 1)'(3'd7);

  typedef enum logic [3:0] {
    IP_IDLE,
    IP_RESET,
    IP_INIT_START,
    IP_CKE_WAIT,
    IP_MRW,
    IP_ZQ_START,
    IP_ZQ_WAIT,
    IP_ZQ_LATCH,
    IP_RUN
  } qs_ip_state_e;

  qs_ip_state_e state_q;
  logic [WAIT_W-1:0] wait_q;
  logic [MR_TABLE_IDX_W:0] mr_index_q;
  logic [RANK_W-1:0] rank_q;
  logic last_rank;
  logic [MR_TABLE_IDX_W:0] mr_count;
  logic [WAIT_W-1:0] zq_cycles;
  logic [WAIT_W:0] zq_round;

  qs_maint_req_t maint_q;
  qs_maint_req_t maint_next;
  logic maint_load;
  logic maint_ack;

  logic dfi_reset_n_q;
  logic dfi_init_start_q;
  logic run_q;
  logic init_done_q;

  logic mb_accept;
  logic mb_pending_q;
  logic mb_issued_q;
  logic mb_wait_data_q;
  qs_mr_req_t mb_req_q;
  qs_mr_rsp_t rsp_q;
  logic unused_inputs;

  // mr table entries beyond the table depth are not sent
  assign mr_count = (cfg.init.mr_count > (MR_TABLE_IDX_W + 1)'(MR_TABLE_DEPTH))
      ? (MR_TABLE_IDX_W + 1)'(MR_TABLE_DEPTH) : cfg.init.mr_count;
  assign last_rank = !cfg.rank2 || (rank_q == '1);

  // zq wait rounded up to whole controller cycles
  assign zq_round = (WAIT_W + 1)'(cfg.timing.zqcal) + ZQ_ROUND_UP;
  assign zq_cycles = WAIT_W'(zq_round >> 3);

  assign maint_ack = maint_q.valid && sch_ip_maint_ack;

  // next maintenance request
  always_comb begin
    maint_next = '0;
    maint_next.valid = 1'b1;
    maint_next.urgent = 1'b1;
    maint_next.rank = rank_q;
    maint_load = 1'b0;
    case (state_q)
      IP_MRW: begin
        maint_load = 1'b1;
        maint_next.cmd = CMD_MRW;
        maint_next.mr_addr = cfg.init.mr_table[mr_index_q[MR_TABLE_IDX_W-1:0]].addr;
        maint_next.mr_data = cfg.init.mr_table[mr_index_q[MR_TABLE_IDX_W-1:0]].data;
      end
      IP_ZQ_START: begin
        maint_load = 1'b1;
        maint_next.cmd = CMD_MPC;
        maint_next.mpc_op = MPC_ZQCAL_START;
      end
      IP_ZQ_LATCH: begin
        maint_load = 1'b1;
        maint_next.cmd = CMD_MPC;
        maint_next.mpc_op = MPC_ZQCAL_LATCH;
      end
      IP_RUN: begin
        maint_load = mb_pending_q && !mb_issued_q;
        maint_next.cmd = mb_req_q.is_read ? CMD_MRR : CMD_MRW;
        maint_next.rank = mb_req_q.rank;
        maint_next.mr_addr = mb_req_q.addr;
        maint_next.mr_data = mb_req_q.is_read ? '0 : mb_req_q.data;
      end
      IP_IDLE, IP_RESET, IP_INIT_START, IP_CKE_WAIT, IP_ZQ_WAIT: maint_load = 1'b0;
      default: maint_load = 1'b0;
    endcase
  end

  // power-up sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= IP_IDLE;
      wait_q           <= '0;
      mr_index_q       <= '0;
      rank_q           <= '0;
      maint_q          <= '0;
      dfi_reset_n_q    <= 1'b0;
      dfi_init_start_q <= 1'b0;
      run_q            <= 1'b0;
      init_done_q      <= 1'b0;
    end else if (!cfg.start) begin
      state_q          <= IP_IDLE;
      maint_q          <= '0;
      dfi_reset_n_q    <= 1'b0;
      dfi_init_start_q <= 1'b0;
      run_q            <= 1'b0;
      init_done_q      <= 1'b0;
    end else begin
      if (maint_ack) begin
        maint_q.valid <= 1'b0;
      end else if (!maint_q.valid && maint_load) begin
        maint_q <= maint_next;
      end

      case (state_q)
        IP_IDLE: begin
          state_q <= IP_RESET;
          wait_q  <= cfg.init.reset_cycles;
        end
        IP_RESET: begin
          if (wait_q == '0) begin
            state_q          <= IP_INIT_START;
            dfi_reset_n_q    <= 1'b1;
            dfi_init_start_q <= 1'b1;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        IP_INIT_START: begin
          if (dfi_init_complete) begin
            state_q          <= IP_CKE_WAIT;
            dfi_init_start_q <= 1'b0;
            wait_q           <= cfg.init.cke_cycles;
          end
        end
        IP_CKE_WAIT: begin
          if (wait_q == '0) begin
            state_q    <= (mr_count == '0) ? IP_ZQ_START : IP_MRW;
            mr_index_q <= '0;
            rank_q     <= '0;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        IP_MRW: begin
          if (maint_ack) begin
            if (!last_rank) begin
              rank_q <= rank_q + 1'b1;
            end else begin
              rank_q     <= '0;
              mr_index_q <= mr_index_q + 1'b1;
              if (mr_index_q + 1'b1 == mr_count) state_q <= IP_ZQ_START;
            end
          end
        end
        IP_ZQ_START: begin
          if (maint_ack) begin
            state_q <= IP_ZQ_WAIT;
            wait_q  <= zq_cycles;
          end
        end
        IP_ZQ_WAIT: begin
          if (wait_q == '0) state_q <= IP_ZQ_LATCH;
          else wait_q <= wait_q - 1'b1;
        end
        IP_ZQ_LATCH: begin
          if (maint_ack) begin
            if (!last_rank) begin
              rank_q  <= rank_q + 1'b1;
              state_q <= IP_ZQ_START;
            end else begin
              state_q     <= IP_RUN;
              run_q       <= 1'b1;
              init_done_q <= 1'b1;
            end
          end
        end
        IP_RUN: state_q <= IP_RUN;
        default: state_q <= IP_IDLE;
      endcase
    end
  end

  // software mailbox
  // a command still open when the controller stops completes with data 0, so BUSY cannot hang
  assign mb_accept = reg_sc_mr_req.valid && (reg_sc_mr_req.sc == (SC_ID != 0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_pending_q   <= 1'b0;
      mb_issued_q    <= 1'b0;
      mb_wait_data_q <= 1'b0;
      mb_req_q       <= '0;
      rsp_q          <= '0;
    end else begin
      rsp_q.done <= 1'b0;
      if (mb_accept) begin
        mb_pending_q <= 1'b1;
        mb_req_q     <= reg_sc_mr_req;
      end else if (!cfg.start) begin
        if (mb_pending_q || mb_wait_data_q) begin
          rsp_q.done <= 1'b1;
          rsp_q.data <= '0;
        end
        mb_pending_q   <= 1'b0;
        mb_issued_q    <= 1'b0;
        mb_wait_data_q <= 1'b0;
      end else if (state_q == IP_RUN) begin
        if (maint_load && !maint_q.valid) mb_issued_q <= 1'b1;
        if (mb_issued_q && maint_ack) begin
          mb_pending_q <= 1'b0;
          mb_issued_q  <= 1'b0;
          if (mb_req_q.is_read) begin
            mb_wait_data_q <= 1'b1;
          end else begin
            rsp_q.done <= 1'b1;
            rsp_q.data <= '0;
          end
        end
        if (mb_wait_data_q && phy_ip_mrr_valid) begin
          mb_wait_data_q <= 1'b0;
          rsp_q.done     <= 1'b1;
          rsp_q.data     <= phy_ip_mrr_data;
        end
      end
    end
  end

  // power-down and self-refresh are not implemented yet
  assign unused_inputs = cq_empty ^ te_all_idle ^ (^cfg) ^ mb_req_q.valid ^ mb_req_q.sc;
  assign ip_qa_hold = 1'b0;
  assign ip_sr_active = 1'b0;

  assign dfi_reset_n = dfi_reset_n_q;
  assign dfi_init_start = dfi_init_start_q;
  assign ip_sch_maint = maint_q;
  assign ip_run = run_q;
  assign ip_init_done = init_done_q;
  assign sc_reg_mr_rsp = rsp_q;

endmodule
