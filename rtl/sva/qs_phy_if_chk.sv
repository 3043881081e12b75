module qs_phy_if_chk
  import qs_pkg::*;
  import qs_sch_pkg::*;
#(
    parameter int unsigned WR_DEPTH  = 64,
    parameter int unsigned TAG_DEPTH = 64,
    parameter int unsigned WR_CNT_W  = $clog2(WR_DEPTH + 1),
    parameter int unsigned TAG_CNT_W = $clog2(TAG_DEPTH + 1)
) (
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input qs_dfi_cmd_t [NUM_SLOTS-1:0] il_phy_slots,
    input logic cq_phy_rd_tag_valid,
    input logic cas_rd_valid,
    input logic cas_wr_valid,
    input logic target_push_ready,
    input logic target_pop_valid,
    input logic [7:0] target_cycle,
    input logic [7:0] cycle_q,
    input logic burst_ram_write,
    input logic [WR_CNT_W-1:0] burst_ram_count_q,
    input logic burst_inflight_q,
    input logic [2:0] prefetch_count_q,
    input logic wr_late,
    input logic [NUM_SLOTS-1:0] wr_head_en,
    input logic [NUM_SLOTS-1:0] wr_tail_en,
    input logic [TAG_CNT_W-1:0] tag_count_q,
    input logic tag_push,
    input logic rd_done
);

  localparam logic [7:0] MAX_TARGET_AHEAD = 8'd64;

  logic [3:0] wr_count;
  logic [3:0] rd_count;
  logic [3:0] mrr_count;
  logic [3:0] cas_count;
  logic [NUM_SLOTS-1:0] two_slot;
  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS-1:0] wrong_slot;

  always_comb begin
    wr_count = '0;
    rd_count = '0;
    mrr_count = '0;
    cas_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_valid[s] = il_phy_slots[s].valid;
      two_slot[s] = il_phy_slots[s].valid && (il_phy_slots[s].cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MRW, CMD_MRR});
      if (il_phy_slots[s].valid && il_phy_slots[s].cmd == CMD_WR) wr_count++;
      if (il_phy_slots[s].valid && il_phy_slots[s].cmd == CMD_RD) rd_count++;
      if (il_phy_slots[s].valid && il_phy_slots[s].cmd == CMD_MRR) mrr_count++;
      case (il_phy_slots[s].cmd)
        CMD_RD, CMD_WR, CMD_MRR: wrong_slot[s] = il_phy_slots[s].valid && (s != int'(SLOT_CAS));
        CMD_ACT: wrong_slot[s] = il_phy_slots[s].valid && (s != int'(SLOT_ACT));
        CMD_PRE: wrong_slot[s] = il_phy_slots[s].valid && (s != int'(SLOT_PRE));
        default: wrong_slot[s] = il_phy_slots[s].valid && (s != int'(SLOT_MAINT));
      endcase
    end
    cas_count = wr_count + rd_count + mrr_count;
  end

  // fixed slots, one cas per cycle
  a_fixed_slot: assert property (@(posedge clk) disable iff (!rst_n) wrong_slot == '0)
    else $error("command outside its fixed slot");
  a_one_cas: assert property (@(posedge clk) disable iff (!rst_n) cas_count <= 4'd1)
    else $error("more than one RD, WR or MRR in a cycle");
  a_second_slot_empty: assert property (@(posedge clk) disable iff (!rst_n)
      ((two_slot[NUM_SLOTS-2:0] & slot_valid[NUM_SLOTS-1:1]) == '0) && !two_slot[NUM_SLOTS-1])
    else $error("slot after a two-slot command is not empty");
  a_tag_with_rd: assert property (@(posedge clk) disable iff (!rst_n) cq_phy_rd_tag_valid == cas_rd_valid)
    else $error("read tag and RD do not match");

  // write path
  a_target_room: assert property (@(posedge clk) disable iff (!rst_n) cas_wr_valid |-> target_push_ready)
    else $error("write target FIFO overflow");
  a_burst_room: assert property (@(posedge clk) disable iff (!rst_n) burst_ram_write |-> int'(burst_ram_count_q) < WR_DEPTH)
    else $error("write burst ram overflow");
  a_prefetch_room: assert property (@(posedge clk) disable iff (!rst_n)
      (4'(prefetch_count_q) + 4'(burst_inflight_q)) <= 4'd4)
    else $error("write prefetch overflow");
  a_burst_in_time: assert property (@(posedge clk) disable iff (!rst_n) !wr_late)
    else $error("write burst arrived after its start phase");
  a_target_ahead: assert property (@(posedge clk) disable iff (!rst_n)
      target_pop_valid |-> (8'(target_cycle - cycle_q - 8'd1) < MAX_TARGET_AHEAD))
    else $error("write start phase already passed");
  a_no_overlap: assert property (@(posedge clk) disable iff (!rst_n) (wr_head_en & wr_tail_en) == '0)
    else $error("write bursts overlap");

  // read tags
  a_tag_room: assert property (@(posedge clk) disable iff (!rst_n)
      (int'(tag_count_q) + int'(tag_push)) <= TAG_DEPTH)
    else $error("read tag FIFO overflow");
  a_tag_present: assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> (tag_count_q != '0))
    else $error("read burst without a tag");

endmodule
