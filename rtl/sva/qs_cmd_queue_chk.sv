module qs_cmd_queue_chk
  import qs_pkg::*;
#(
    parameter int unsigned READ_DEPTH  = RQ_DEPTH,
    parameter int unsigned WRITE_DEPTH = WQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic           qa_cq_insert_valid,
    input qs_line_req_t   qa_cq_insert,
    input qs_cas_issue_t  sch_cq_cas,
    input qs_merge_done_t ecc_cq_merge_done,
    input qs_fwd_t        cq_ecc_fwd,
    input qs_wbuf_ref_t   cq_fwd_wbuf_rd,
    input qs_wbuf_ref_t   cq_hp_wbuf_rel,
    input qs_retire_t     cq_qa_retire,

    input logic         [         READ_DEPTH-1:0]      rd_valid_q,
    input logic         [         READ_DEPTH-1:0][1:0] rd_state_q,
    input logic         [        WRITE_DEPTH-1:0]      wr_valid_q,
    input logic         [        WRITE_DEPTH-1:0][1:0] wr_state_q,
    input qs_cq_entry_t [         READ_DEPTH-1:0]      cq_sch_rd_entry,
    input qs_cq_entry_t [        WRITE_DEPTH-1:0]      cq_sch_wr_entry,
    input logic         [ $clog2(READ_DEPTH)-1:0]      fwd_idx,
    input logic         [ $clog2(READ_DEPTH)-1:0]      rd_free_idx,
    input logic         [$clog2(WRITE_DEPTH)-1:0]      wr_free_idx,
    input logic         [        MERGE_DEPTH-1:0]      merge_free_q,
    input logic                                        rel_push_ready
);

  localparam int unsigned READ_INDEX_W = $clog2(READ_DEPTH);
  localparam int unsigned WRITE_INDEX_W = $clog2(WRITE_DEPTH);
  localparam logic [1:0] RD_NEED_RD = 2'd0;
  localparam logic [1:0] RD_FWD = 2'd2;
  localparam logic [1:0] WR_NEED_RD = 2'd0;
  localparam logic [1:0] WR_WAIT_MERGE = 2'd1;
  localparam logic [1:0] WR_NEED_WR = 2'd2;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned COUNT_W = 8;

  // fields checked elsewhere
  logic unused_fields;

  assign unused_fields = ^{qa_cq_insert.urgent, qa_cq_insert.cls, sch_cq_cas.ap,
                           ecc_cq_merge_done.poison, cq_ecc_fwd.port, cq_ecc_fwd.rob_slot};

  logic                     cas_rd;
  logic                     cas_rmw;
  logic                     cas_wr;
  logic [ READ_INDEX_W-1:0] cas_rd_idx;
  logic [WRITE_INDEX_W-1:0] cas_wr_idx;

  assign cas_rd = sch_cq_cas.valid && !sch_cq_cas.is_write_q && sch_cq_cas.is_rd;
  assign cas_rmw = sch_cq_cas.valid && sch_cq_cas.is_write_q && sch_cq_cas.is_rd;
  assign cas_wr = sch_cq_cas.valid && sch_cq_cas.is_write_q && !sch_cq_cas.is_rd;
  assign cas_rd_idx = sch_cq_cas.idx[READ_INDEX_W-1:0];
  assign cas_wr_idx = sch_cq_cas.idx[WRITE_INDEX_W-1:0];

  // checks start the cycle after reset. rst_n is tested as well, because a reset that is low
  // from time zero has no falling edge, so the first clock edge may still see random state.
  logic check_en_q;
  logic check_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_en_q <= 1'b0;
    else check_en_q <= 1'b1;
  end

  assign check_off = !rst_n || !check_en_q;

  // youngest older write to the inserted line, leaving out one whose WR is applied now
  logic                                     ins_older_valid;
  logic [WRITE_INDEX_W-1:0]                 ins_older_idx;
  logic [        SEQ_W-1:0]                 ins_older_seq;

  logic [        SEQ_W-1:0]                 seq_q;
  logic [   READ_DEPTH-1:0][     SEQ_W-1:0] rd_seq_q;
  logic [  WRITE_DEPTH-1:0][     SEQ_W-1:0] wr_seq_q;
  logic [  WRITE_DEPTH-1:0]                 wr_full_q;
  logic [  WRITE_DEPTH-1:0][     SRC_W-1:0] wr_src_q;
  logic [  WRITE_DEPTH-1:0][BUF_SLOT_W-1:0] wr_slot_q;

  always_comb begin
    ins_older_valid = 1'b0;
    ins_older_idx   = '0;
    ins_older_seq   = '0;
    for (int j = 0; j < WRITE_DEPTH; j++) begin
      if (wr_valid_q[j] && !(cas_wr && (j == int'(cas_wr_idx))) &&
          (cq_sch_wr_entry[j].addr == qa_cq_insert.addr) &&
          (!ins_older_valid || (wr_seq_q[j] > ins_older_seq))) begin
        ins_older_valid = 1'b1;
        ins_older_idx   = WRITE_INDEX_W'(j);
        ins_older_seq   = wr_seq_q[j];
      end
    end
  end

  // insertion order and insert fields of every entry
  logic [READ_DEPTH-1:0] rd_fwd_want_q;
  logic [READ_DEPTH-1:0][PORT_W-1:0] rd_fwd_port_q;
  logic [READ_DEPTH-1:0][WBUF_SLOT_W-1:0] rd_fwd_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
      rd_seq_q <= '0;
      wr_seq_q <= '0;
      wr_full_q <= '0;
      wr_src_q <= '0;
      wr_slot_q <= '0;
      rd_fwd_want_q <= '0;
      rd_fwd_port_q <= '0;
      rd_fwd_slot_q <= '0;
    end else if (qa_cq_insert_valid) begin
      seq_q <= seq_q + 1'b1;
      if (qa_cq_insert.is_write) begin
        wr_seq_q[wr_free_idx]  <= seq_q;
        wr_full_q[wr_free_idx] <= qa_cq_insert.full;
        wr_src_q[wr_free_idx]  <= qa_cq_insert.src;
        wr_slot_q[wr_free_idx] <= qa_cq_insert.slot;
      end else begin
        rd_seq_q[rd_free_idx] <= seq_q;
        rd_fwd_want_q[rd_free_idx] <= ins_older_valid && wr_full_q[ins_older_idx] &&
            (qa_cq_insert.src != SRC_RAS);
        rd_fwd_port_q[rd_free_idx] <= wr_src_q[ins_older_idx][PORT_W-1:0];
        rd_fwd_slot_q[rd_free_idx] <= wr_slot_q[ins_older_idx][WBUF_SLOT_W-1:0];
      end
    end
  end

  // older entries to the same line that are still queued
  logic [READ_DEPTH-1:0] rd_older_wr;
  logic                  wr_order_bad;
  logic                  rmw_order_bad;
  logic                  rd_state_bad;

  always_comb begin
    rd_older_wr   = '0;
    wr_order_bad  = 1'b0;
    rmw_order_bad = 1'b0;
    for (int i = 0; i < READ_DEPTH; i++) begin
      for (int j = 0; j < WRITE_DEPTH; j++) begin
        if (wr_valid_q[j] && (cq_sch_wr_entry[j].addr == cq_sch_rd_entry[i].addr) &&
            (wr_seq_q[j] < rd_seq_q[i])) begin
          rd_older_wr[i] = 1'b1;
        end
      end
      if (cas_wr && rd_valid_q[i] && (cq_sch_rd_entry[i].addr == cq_sch_wr_entry[cas_wr_idx].addr) &&
          (rd_seq_q[i] < wr_seq_q[cas_wr_idx])) begin
        wr_order_bad = 1'b1;
      end
    end
    for (int j = 0; j < WRITE_DEPTH; j++) begin
      if ((cas_wr || cas_rmw) && wr_valid_q[j] && (j != int'(cas_wr_idx)) &&
          (cq_sch_wr_entry[j].addr == cq_sch_wr_entry[cas_wr_idx].addr) &&
          (wr_seq_q[j] < wr_seq_q[cas_wr_idx])) begin
        if (cas_wr) wr_order_bad = 1'b1;
        else rmw_order_bad = 1'b1;
      end
    end

    // a read forwards, waits while an older write to its line is queued, or may issue
    rd_state_bad = 1'b0;
    for (int i = 0; i < READ_DEPTH; i++) begin
      if (rd_valid_q[i]) begin
        if (rd_fwd_want_q[i]) rd_state_bad |= (rd_state_q[i] != RD_FWD);
        else rd_state_bad |= ((rd_state_q[i] == RD_NEED_RD) == rd_older_wr[i]);
      end
    end
  end

  // entries held, and retirements per source for the next cycle's report
  logic       [COUNT_W-1:0] rd_held_q;
  logic       [COUNT_W-1:0] wr_held_q;
  qs_retire_t               retire_next;
  qs_retire_t               retire_expect_q;
  logic       [  SRC_W-1:0] cas_src;

  assign cas_src = cas_rd ? cq_sch_rd_entry[cas_rd_idx].src : cq_sch_wr_entry[cas_wr_idx].src;

  always_comb begin
    retire_next = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      retire_next.rd_count[s] = 2'(cas_rd && (cas_src == SRC_W'(s))) +
          2'(cq_ecc_fwd.valid && (cq_sch_rd_entry[fwd_idx].src == SRC_W'(s)));
      retire_next.wr_count[s] = 2'(cas_wr && (cas_src == SRC_W'(s)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_held_q <= '0;
      wr_held_q <= '0;
      retire_expect_q <= '0;
    end else begin
      rd_held_q <= rd_held_q + COUNT_W'(qa_cq_insert_valid && !qa_cq_insert.is_write) -
          COUNT_W'(cas_rd) - COUNT_W'(cq_ecc_fwd.valid);
      wr_held_q <= wr_held_q + COUNT_W'(qa_cq_insert_valid && qa_cq_insert.is_write) -
          COUNT_W'(cas_wr);
      retire_expect_q <= retire_next;
    end
  end

  // write-buffer slots held by queued host writes
  logic [NUM_PORTS-1:0][WBUF_DEPTH-1:0] slot_held_q;
  logic ins_host_wr;
  logic rel_queued;

  assign ins_host_wr = qa_cq_insert_valid && qa_cq_insert.is_write && (qa_cq_insert.src != SRC_RAS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held_q <= '0;
    end else begin
      if (cq_hp_wbuf_rel.valid) slot_held_q[cq_hp_wbuf_rel.port][cq_hp_wbuf_rel.slot] <= 1'b0;
      if (ins_host_wr) slot_held_q[qa_cq_insert.src[PORT_W-1:0]][qa_cq_insert.slot] <= 1'b1;
    end
  end

  always_comb begin
    rel_queued = 1'b0;
    for (int j = 0; j < WRITE_DEPTH; j++) begin
      rel_queued |= wr_valid_q[j] && (wr_src_q[j] != SRC_RAS) &&
          (wr_src_q[j][PORT_W-1:0] == cq_hp_wbuf_rel.port) &&
          (wr_slot_q[j][WBUF_SLOT_W-1:0] == cq_hp_wbuf_rel.slot);
    end
  end

  // cas and forward targets
  a_cas_read :
  assert property (@(posedge clk) disable iff (check_off)
      sch_cq_cas.valid && !sch_cq_cas.is_write_q |->
          sch_cq_cas.is_rd && rd_valid_q[cas_rd_idx] && (rd_state_q[cas_rd_idx] == RD_NEED_RD));

  a_cas_rmw :
  assert property (@(posedge clk) disable iff (check_off)
      cas_rmw |-> wr_valid_q[cas_wr_idx] && (wr_state_q[cas_wr_idx] == WR_NEED_RD) && (merge_free_q != '0));

  a_cas_wr :
  assert property (@(posedge clk) disable iff (check_off)
      cas_wr |-> wr_valid_q[cas_wr_idx] && (wr_state_q[cas_wr_idx] == WR_NEED_WR) && rel_push_ready);

  a_fwd_read :
  assert property (@(posedge clk) disable iff (check_off)
      cq_ecc_fwd.valid |-> rd_valid_q[fwd_idx] && (rd_state_q[fwd_idx] == RD_FWD) &&
          !(cas_rd && (cas_rd_idx == fwd_idx)));

  a_merge_done :
  assert property (@(posedge clk) disable iff (check_off)
      ecc_cq_merge_done.valid |-> wr_valid_q[ecc_cq_merge_done.wq_idx[WRITE_INDEX_W-1:0]] &&
          (wr_state_q[ecc_cq_merge_done.wq_idx[WRITE_INDEX_W-1:0]] == WR_WAIT_MERGE));

  // ordering
  a_rd_state :
  assert property (@(posedge clk) disable iff (check_off) !rd_state_bad);

  a_rd_order :
  assert property (@(posedge clk) disable iff (check_off)
      cas_rd |-> !rd_older_wr[cas_rd_idx] && !rd_fwd_want_q[cas_rd_idx]);

  a_fwd_source :
  assert property (@(posedge clk) disable iff (check_off)
      cq_ecc_fwd.valid |-> rd_fwd_want_q[fwd_idx] && cq_fwd_wbuf_rd.valid &&
          (cq_fwd_wbuf_rd.port == rd_fwd_port_q[fwd_idx]) &&
          (cq_fwd_wbuf_rd.slot == rd_fwd_slot_q[fwd_idx]));

  a_wr_order :
  assert property (@(posedge clk) disable iff (check_off) !wr_order_bad);

  a_rmw_order :
  assert property (@(posedge clk) disable iff (check_off) !rmw_order_bad);

  // every entry retires once and is reported once
  a_rd_held :
  assert property (@(posedge clk) disable iff (check_off) rd_held_q == COUNT_W'($countones(
      rd_valid_q
  )));

  a_wr_held :
  assert property (@(posedge clk) disable iff (check_off) wr_held_q == COUNT_W'($countones(
      wr_valid_q
  )));

  a_retire_report :
  assert property (@(posedge clk) disable iff (check_off) cq_qa_retire == retire_expect_q);

  // slot ownership
  a_rel_once :
  assert property (@(posedge clk) disable iff (check_off)
      cq_hp_wbuf_rel.valid |-> slot_held_q[cq_hp_wbuf_rel.port][cq_hp_wbuf_rel.slot]);

  a_rel_after_wr :
  assert property (@(posedge clk) disable iff (check_off) cq_hp_wbuf_rel.valid |-> !rel_queued);

  a_fwd_held :
  assert property (@(posedge clk) disable iff (check_off)
      cq_fwd_wbuf_rd.valid |-> slot_held_q[cq_fwd_wbuf_rd.port][cq_fwd_wbuf_rd.slot]);

  a_slot_fresh :
  assert property (@(posedge clk) disable iff (check_off)
      ins_host_wr |-> !slot_held_q[qa_cq_insert.src[PORT_W-1:0]][qa_cq_insert.slot]);

  // admission never inserts into a full queue
  a_ins_room :
  assert property (@(posedge clk) disable iff (check_off)
      qa_cq_insert_valid |-> (qa_cq_insert.is_write ? !(&wr_valid_q) : !(&rd_valid_q)));

endmodule
