module qs_cmd_queue_chk
  import qs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           qa_cq_insert_valid,
    input qs_line_req_t   qa_cq_insert,
    input qs_cas_issue_t  sch_cq_cas,
    input qs_merge_done_t ecc_cq_merge_done,
    input qs_fwd_t        cq_ecc_fwd,
    input qs_wbuf_ref_t   cq_fwd_wbuf_rd,
    input qs_wbuf_ref_t   cq_hp_wbuf_rel,

    input logic         [   RQ_DEPTH-1:0]      rd_valid_q,
    input logic         [   RQ_DEPTH-1:0][1:0] rd_state_q,
    input logic         [   WQ_DEPTH-1:0]      wr_valid_q,
    input logic         [   WQ_DEPTH-1:0][1:0] wr_state_q,
    input qs_cq_entry_t [   RQ_DEPTH-1:0]      cq_sch_rd_entry,
    input qs_cq_entry_t [   WQ_DEPTH-1:0]      cq_sch_wr_entry,
    input logic         [   RQ_IDX_W-1:0]      fwd_idx,
    input logic         [   RQ_IDX_W-1:0]      rd_free_idx,
    input logic         [   WQ_IDX_W-1:0]      wr_free_idx,
    input logic         [MERGE_DEPTH-1:0]      merge_free_q,
    input logic                                rel_push_ready
);

  localparam logic [1:0] RD_NEED_RD = 2'd0;
  localparam logic [1:0] RD_FWD = 2'd2;
  localparam logic [1:0] WR_NEED_RD = 2'd0;
  localparam logic [1:0] WR_WAIT_MERGE = 2'd1;
  localparam logic [1:0] WR_NEED_WR = 2'd2;
  localparam int unsigned SEQ_W = 32;

  // fields checked elsewhere
  logic unused_fields;

  assign unused_fields = ^{qa_cq_insert, sch_cq_cas.ap, ecc_cq_merge_done.poison, cq_ecc_fwd};

  logic                cas_rd;
  logic                cas_rmw;
  logic                cas_wr;
  logic [WQ_IDX_W-1:0] cas_wr_idx;

  assign cas_rd = sch_cq_cas.valid && !sch_cq_cas.is_write_q && sch_cq_cas.is_rd;
  assign cas_rmw = sch_cq_cas.valid && sch_cq_cas.is_write_q && sch_cq_cas.is_rd;
  assign cas_wr = sch_cq_cas.valid && sch_cq_cas.is_write_q && !sch_cq_cas.is_rd;
  assign cas_wr_idx = sch_cq_cas.idx[WQ_IDX_W-1:0];

  // checks start the cycle after reset so rst_n stays a purely asynchronous net
  logic check_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_en_q <= 1'b0;
    else check_en_q <= 1'b1;
  end

  // insertion order of every entry
  logic [   SEQ_W-1:0]            seq_q;
  logic [RQ_DEPTH-1:0][SEQ_W-1:0] rd_seq_q;
  logic [WQ_DEPTH-1:0][SEQ_W-1:0] wr_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
      rd_seq_q <= '0;
      wr_seq_q <= '0;
    end else if (qa_cq_insert_valid) begin
      seq_q <= seq_q + 1'b1;
      if (qa_cq_insert.is_write) wr_seq_q[wr_free_idx] <= seq_q;
      else rd_seq_q[rd_free_idx] <= seq_q;
    end
  end

  // an older entry to the same line that is still queued
  logic wr_order_bad;
  logic rmw_order_bad;

  always_comb begin
    wr_order_bad  = 1'b0;
    rmw_order_bad = 1'b0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (cas_wr && rd_valid_q[i] && (cq_sch_rd_entry[i].addr == cq_sch_wr_entry[cas_wr_idx].addr) &&
          (rd_seq_q[i] < wr_seq_q[cas_wr_idx])) begin
        wr_order_bad = 1'b1;
      end
    end
    for (int j = 0; j < WQ_DEPTH; j++) begin
      if ((cas_wr || cas_rmw) && wr_valid_q[j] && (j != int'(cas_wr_idx)) &&
          (cq_sch_wr_entry[j].addr == cq_sch_wr_entry[cas_wr_idx].addr) &&
          (wr_seq_q[j] < wr_seq_q[cas_wr_idx])) begin
        if (cas_wr) wr_order_bad = 1'b1;
        else rmw_order_bad = 1'b1;
      end
    end
  end

  // write-buffer slots held by queued host writes
  logic [NUM_PORTS-1:0][WBUF_DEPTH-1:0] slot_held_q;
  logic ins_host_wr;

  assign ins_host_wr = qa_cq_insert_valid && qa_cq_insert.is_write && (qa_cq_insert.src != SRC_RAS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held_q <= '0;
    end else begin
      if (cq_hp_wbuf_rel.valid) slot_held_q[cq_hp_wbuf_rel.port][cq_hp_wbuf_rel.slot] <= 1'b0;
      if (ins_host_wr) slot_held_q[qa_cq_insert.src[PORT_W-1:0]][qa_cq_insert.slot] <= 1'b1;
    end
  end

  // cas and forward targets
  a_cas_read :
  assert property (@(posedge clk) disable iff (!check_en_q)
      sch_cq_cas.valid && !sch_cq_cas.is_write_q |->
          sch_cq_cas.is_rd && rd_valid_q[sch_cq_cas.idx] && (rd_state_q[sch_cq_cas.idx] == RD_NEED_RD));

  a_cas_rmw :
  assert property (@(posedge clk) disable iff (!check_en_q)
      cas_rmw |-> wr_valid_q[cas_wr_idx] && (wr_state_q[cas_wr_idx] == WR_NEED_RD) && (merge_free_q != '0));

  a_cas_wr :
  assert property (@(posedge clk) disable iff (!check_en_q)
      cas_wr |-> wr_valid_q[cas_wr_idx] && (wr_state_q[cas_wr_idx] == WR_NEED_WR) && rel_push_ready);

  a_fwd_read :
  assert property (@(posedge clk) disable iff (!check_en_q)
      cq_ecc_fwd.valid |-> rd_valid_q[fwd_idx] && (rd_state_q[fwd_idx] == RD_FWD) &&
          !(cas_rd && (sch_cq_cas.idx == fwd_idx)));

  a_merge_done :
  assert property (@(posedge clk) disable iff (!check_en_q)
      ecc_cq_merge_done.valid |-> wr_valid_q[ecc_cq_merge_done.wq_idx] &&
          (wr_state_q[ecc_cq_merge_done.wq_idx] == WR_WAIT_MERGE));

  // ordering
  a_wr_order :
  assert property (@(posedge clk) disable iff (!check_en_q) !wr_order_bad);

  a_rmw_order :
  assert property (@(posedge clk) disable iff (!check_en_q) !rmw_order_bad);

  // slot ownership
  a_rel_once :
  assert property (@(posedge clk) disable iff (!check_en_q)
      cq_hp_wbuf_rel.valid |-> slot_held_q[cq_hp_wbuf_rel.port][cq_hp_wbuf_rel.slot]);

  a_fwd_held :
  assert property (@(posedge clk) disable iff (!check_en_q)
      cq_fwd_wbuf_rd.valid |-> slot_held_q[cq_fwd_wbuf_rd.port][cq_fwd_wbuf_rd.slot]);

  a_slot_fresh :
  assert property (@(posedge clk) disable iff (!check_en_q)
      ins_host_wr |-> !slot_held_q[qa_cq_insert.src[PORT_W-1:0]][qa_cq_insert.slot]);

  // admission never inserts into a full queue
  a_ins_room :
  assert property (@(posedge clk) disable iff (!check_en_q)
      qa_cq_insert_valid |-> (qa_cq_insert.is_write ? !(&wr_valid_q) : !(&rd_valid_q)));

endmodule
