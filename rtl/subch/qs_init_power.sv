module qs_init_power
  import qs_pkg::*;
  import qs_ip_pkg::*;
#(
    parameter int unsigned SC_ID = 0
) (
    input logic clk,
    input logic rst_n,
    // the bundle goes to every unit whole, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input qs_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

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
    input logic                 cq_empty,
    input logic [NUM_RANKS-1:0] cq_rank_busy,
    input logic                 te_all_idle,

    // ranks that want a refresh or rfm, and the refresh hold
    input  logic          [NUM_RANKS-1:0] rh_ip_rank_want,
    input  logic          [NUM_RANKS-1:0] rh_ip_sre_block,
    output logic          [NUM_RANKS-1:0] ip_rh_rank_asleep,
    output logic          [NUM_BANKS-1:0] ip_sch_act_block,

    // software mode-register mailbox
    input  qs_mr_req_t                 reg_sc_mr_req,
    output qs_mr_rsp_t                 sc_reg_mr_rsp,
    input  logic                       phy_ip_mrr_valid,
    input  logic       [MR_DATA_W-1:0] phy_ip_mrr_data,

    output logic                          ip_init_done,
    output logic                          ip_sr_active,
    output qs_pwr_state_e [NUM_RANKS-1:0] ip_rank_pwr,
    output logic                          ip_sr_entry_pulse,
    output logic                          ip_sr_exit_pulse
);

  localparam int unsigned WAIT_W = 16;
  localparam int unsigned IDLE_W = 24;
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
  logic maint_withdraw;
  logic withdrawn_q;

  logic dfi_reset_n_q;
  logic [2:0] stop_q;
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

  logic [NUM_RANKS-1:0] rank_present;
  logic [NUM_RANKS-1:0] rank_req_valid;
  qs_ip_level_e [NUM_RANKS-1:0] rank_req_level;
  qs_cmd_e [NUM_RANKS-1:0] rank_req_cmd;
  logic [NUM_RANKS-1:0][7:0] rank_req_mpc_op;
  logic [NUM_RANKS-1:0] rank_ack;
  logic [NUM_RANKS-1:0] rank_awake;
  logic [NUM_RANKS-1:0] rank_hold;
  logic [NUM_RANKS-1:0] rank_asleep;
  logic [NUM_RANKS-1:0] rank_act_block;
  logic [NUM_RANKS-1:0] refresh_wanted;
  logic [NUM_RANKS-1:0] mailbox_wanted;
  logic mailbox_ready;
  logic run_pick_valid;
  logic run_pick_mailbox;
  logic [RANK_W-1:0] run_pick_rank;
  logic maint_mailbox_q;
  logic sr_entry_pulse_q;
  logic sr_exit_pulse_q;
  logic hold_q;

  // mr table entries beyond the table depth are not sent
  assign mr_count = (cfg.init.mr_count > (MR_TABLE_IDX_W + 1)'(MR_TABLE_DEPTH))
      ? (MR_TABLE_IDX_W + 1)'(MR_TABLE_DEPTH) : cfg.init.mr_count;
  assign last_rank = !cfg.rank2 || (rank_q == '1);

  // zq wait rounded up to whole controller cycles
  assign zq_round = (WAIT_W + 1)'(cfg.timing.zqcal) + ZQ_ROUND_UP;
  assign zq_cycles = WAIT_W'(zq_round >> 3);

  // an SRE withdrawn for an urgent refresh can still be acknowledged in the next cycle
  assign maint_ack = (maint_q.valid || withdrawn_q) && sch_ip_maint_ack;
  assign maint_withdraw = maint_q.valid && !sch_ip_maint_ack && (state_q == IP_RUN) &&
      !maint_mailbox_q && (maint_q.cmd == CMD_SRE) && rh_ip_sre_block[maint_q.rank];

  // per-rank power and zq
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    assign rank_present[r] = (r == 0) || cfg.rank2;
    assign refresh_wanted[r] = rh_ip_rank_want[r];
    assign mailbox_wanted[r] = mb_pending_q && !mb_issued_q &&
                               (mb_req_q.rank == RANK_W'(unsigned'(r)));
    assign rank_ack[r] = maint_ack && !maint_mailbox_q && (state_q == IP_RUN) &&
                         (maint_q.rank == RANK_W'(unsigned'(r)));

    qs_ip_rank #(
        .IDLE_W   (IDLE_W),
        .ZQ_WAIT_W(WAIT_W)
    ) u_rank (
        .clk               (clk),
        .rst_n             (rst_n),
        .run               (run_q),
        .present           (rank_present[r]),
        .pd_idle           (cfg.pwr.pd_idle),
        .sr_idle           (cfg.pwr.sr_idle),
        .sr_req            (cfg.pwr.sr_req),
        .zq_interval       (cfg.pwr.zq_interval),
        .zq_cycles         (zq_cycles),
        .rank_busy         (cq_rank_busy[r]),
        .refresh_wanted    (refresh_wanted[r]),
        .mailbox_wanted    (mailbox_wanted[r]),
        .sre_block         (rh_ip_sre_block[r]),
        .ip_rank_req_valid (rank_req_valid[r]),
        .ip_rank_req_level (rank_req_level[r]),
        .ip_rank_req_cmd   (rank_req_cmd[r]),
        .ip_rank_req_mpc_op(rank_req_mpc_op[r]),
        .ack_valid         (rank_ack[r]),
        .ack_cmd           (maint_q.cmd),
        .ack_mpc_op        (maint_q.mpc_op),
        .ip_rank_awake     (rank_awake[r]),
        .ip_rank_hold      (rank_hold[r]),
        .ip_rank_asleep    (rank_asleep[r]),
        .ip_rank_act_block (rank_act_block[r]),
        .ip_rank_pwr       (ip_rank_pwr[r])
    );
  end

  // run-time request choice, highest level first, then the lower rank
  // a mailbox command waits while its rank sleeps, so it never holds the
  // request slot that the rank's exit needs
  assign mailbox_ready = mb_pending_q && !mb_issued_q && rank_awake[mb_req_q.rank];

  always_comb begin
    qs_ip_level_e best;
    best = LVL_IP_NONE;
    run_pick_valid = 1'b0;
    run_pick_mailbox = 1'b0;
    run_pick_rank = '0;
    if (mailbox_ready) begin
      best = LVL_IP_MAILBOX;
      run_pick_valid = 1'b1;
      run_pick_mailbox = 1'b1;
    end
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (rank_req_valid[r] && (rank_req_level[r] >= best)) begin
        best = rank_req_level[r];
        run_pick_valid = 1'b1;
        run_pick_mailbox = 1'b0;
        run_pick_rank = RANK_W'(unsigned'(r));
      end
    end
  end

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
        maint_load = run_pick_valid;
        if (run_pick_mailbox) begin
          maint_next.cmd = mb_req_q.is_read ? CMD_MRR : CMD_MRW;
          maint_next.rank = mb_req_q.rank;
          maint_next.mr_addr = mb_req_q.addr;
          maint_next.mr_data = mb_req_q.is_read ? '0 : mb_req_q.data;
        end else begin
          maint_next.cmd = rank_req_cmd[run_pick_rank];
          maint_next.rank = run_pick_rank;
          maint_next.mpc_op = rank_req_mpc_op[run_pick_rank];
        end
      end
      IP_IDLE, IP_RESET, IP_INIT_START, IP_CKE_WAIT, IP_ZQ_WAIT: maint_load = 1'b0;
      default: maint_load = 1'b0;
    endcase
  end

  // Commands chosen up to the cycle after cfg.start falls reach the DFI two cycles later, so
  // dfi_reset_n falls only in the fourth cycle of the stop, and the DRAM sees none of them in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stop_q <= '0;
    else stop_q <= {stop_q[1:0], !cfg.start};
  end

  // power-up sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= IP_IDLE;
      wait_q           <= '0;
      mr_index_q       <= '0;
      rank_q           <= '0;
      maint_q          <= '0;
      maint_mailbox_q  <= 1'b0;
      withdrawn_q      <= 1'b0;
      dfi_reset_n_q    <= 1'b0;
      dfi_init_start_q <= 1'b0;
      run_q            <= 1'b0;
      init_done_q      <= 1'b0;
    end else if (!cfg.start) begin
      state_q          <= IP_IDLE;
      maint_q          <= '0;
      maint_mailbox_q  <= 1'b0;
      withdrawn_q      <= 1'b0;
      dfi_reset_n_q    <= dfi_reset_n_q && !stop_q[2];
      dfi_init_start_q <= 1'b0;
      run_q            <= 1'b0;
      init_done_q      <= 1'b0;
    end else begin
      withdrawn_q <= maint_withdraw;
      if (maint_ack || maint_withdraw) begin
        maint_q.valid <= 1'b0;
      end else if (!maint_q.valid && !withdrawn_q && maint_load) begin
        maint_q         <= maint_next;
        maint_mailbox_q <= (state_q == IP_RUN) && run_pick_mailbox;
      end

      case (state_q)
        IP_IDLE: begin
          state_q       <= IP_RESET;
          wait_q        <= cfg.init.reset_cycles;
          dfi_reset_n_q <= 1'b0;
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
        IP_RUN:  state_q <= IP_RUN;
        default: state_q <= IP_IDLE;
      endcase
    end
  end

  // software mailbox
  // a command still open when the controller stops, or one to an absent rank, completes with
  // data 0, so BUSY cannot hang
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
      if (mb_accept && !rank_present[reg_sc_mr_req.rank]) begin
        rsp_q.done <= 1'b1;
        rsp_q.data <= '0;
      end else if (mb_accept) begin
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
        if (maint_load && run_pick_mailbox && !maint_q.valid && !withdrawn_q) mb_issued_q <= 1'b1;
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

  // power status and hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_entry_pulse_q <= 1'b0;
      sr_exit_pulse_q  <= 1'b0;
      hold_q           <= 1'b0;
    end else begin
      sr_entry_pulse_q <= (rank_ack != '0) && (maint_q.cmd == CMD_SRE);
      sr_exit_pulse_q  <= (rank_ack != '0) && (maint_q.cmd == CMD_SRX);
      hold_q           <= run_q && (rank_hold != '0);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      ip_sch_act_block[b] = rank_act_block[RANK_W'(b>>(BG_W+BA_W))];
    end
  end

  // bank state and the queue total are not needed by the power decisions
  assign unused_inputs = cq_empty ^ te_all_idle ^ mb_req_q.valid ^ mb_req_q.sc;
  assign ip_qa_hold = hold_q;
  assign ip_sr_active = (rank_asleep != '0);
  assign ip_rh_rank_asleep = rank_asleep;
  assign ip_sr_entry_pulse = sr_entry_pulse_q;
  assign ip_sr_exit_pulse = sr_exit_pulse_q;

  assign dfi_reset_n = dfi_reset_n_q;
  assign dfi_init_start = dfi_init_start_q;
  assign ip_sch_maint = maint_q;
  assign ip_run = run_q;
  assign ip_init_done = init_done_q;
  assign sc_reg_mr_rsp = rsp_q;

endmodule
