module fv_cmd_queue
  import qs_pkg::*;
#(
    parameter int unsigned READ_DEPTH  = 4,
    parameter int unsigned WRITE_DEPTH = 4
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input qs_cfg_t                                      cfg,
    input logic                                         insert_valid,
    input logic                                         insert_write,
    input logic                                         insert_full,
    input logic                                         insert_urgent,
    input qs_class_e                                    insert_cls,
    input logic           [       SRC_W-1:0]            insert_src,
    input logic           [             1:0]            insert_line,
    input qs_cas_issue_t                                cas,
    input qs_bank_evt_t   [NUM_BANK_EVT-1:0]            bank_evt,
    input logic           [   NUM_BANKS-1:0]            bank_open,
    input logic           [   NUM_BANKS-1:0][ROW_W-1:0] open_row,
    input qs_merge_done_t                               merge_done,
    input logic                                         fwd_grant,
    input logic                                         fwd_ready
);

  localparam int unsigned READ_INDEX_W = $clog2(READ_DEPTH);
  localparam int unsigned WRITE_INDEX_W = $clog2(WRITE_DEPTH);
  localparam int unsigned NUM_SLOTS_USED = 16;
  localparam int unsigned WINDOW = 3;

  localparam logic [1:0] PHASE_NEED_RD = 2'd0;
  localparam logic [1:0] PHASE_WAIT_MERGE = 2'd1;
  localparam logic [1:0] PHASE_NEED_WR = 2'd2;

  // three lines: one differs from line 0 in the column, the other in rank, bank and row
  function automatic qs_dram_addr_t line_addr(logic [1:0] line);
    qs_dram_addr_t addr;
    addr = '0;
    if (line == 2'd1) addr.col = COL_W'(1);
    if (line == 2'd2) begin
      addr.rank = 1'b1;
      addr.ba   = BA_W'(1);
      addr.row  = ROW_W'(1);
    end
    return addr;
  endfunction

  // a read takes its table index as reorder-buffer slot and a host write the next
  // write-buffer slot in turn, so tags name their entry without free choices
  logic [BUF_SLOT_W-1:0] insert_slot;
  qs_line_req_t insert;

  assign insert = '{
          is_write: insert_write,
          full: insert_full,
          urgent: insert_urgent,
          cls: insert_cls,
          src: insert_src,
          slot: insert_slot,
          addr: line_addr(insert_line)
      };

  qs_cq_entry_t [READ_DEPTH-1:0] rd_entry;
  qs_cq_entry_t [WRITE_DEPTH-1:0] wr_entry;
  logic rd_tag_valid;
  qs_rd_tag_t rd_tag;
  logic wr_tag_valid;
  qs_wr_tag_t wr_tag;
  qs_wbuf_ref_t fwd_wbuf_rd;
  qs_fwd_t fwd;
  qs_wbuf_ref_t wbuf_rel;
  qs_retire_t retire;
  logic [NUM_RANKS-1:0] rank_busy;
  logic empty;

  qs_cmd_queue #(
      .READ_DEPTH (READ_DEPTH),
      .WRITE_DEPTH(WRITE_DEPTH)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .qa_cq_insert_valid (insert_valid),
      .qa_cq_insert       (insert),
      .cq_sch_rd_entry    (rd_entry),
      .cq_sch_wr_entry    (wr_entry),
      .sch_cq_cas         (cas),
      .sch_cq_bank_evt    (bank_evt),
      .te_cq_bank_open    (bank_open),
      .te_cq_open_row     (open_row),
      .cq_phy_rd_tag_valid(rd_tag_valid),
      .cq_phy_rd_tag      (rd_tag),
      .cq_ecc_wr_tag_valid(wr_tag_valid),
      .cq_ecc_wr_tag      (wr_tag),
      .ecc_cq_merge_done  (merge_done),
      .cq_fwd_wbuf_rd     (fwd_wbuf_rd),
      .cq_ecc_fwd         (fwd),
      .fwd_grant          (fwd_grant),
      .ecc_cq_fwd_ready   (fwd_ready),
      .cq_hp_wbuf_rel     (wbuf_rel),
      .cq_qa_retire       (retire),
      .cq_rank_busy       (rank_busy),
      .cq_empty           (empty)
  );

  // reference of every entry, kept at the index the queue must give it. Age order is a
  // matrix of "inserted after" bits, which the solvers handle far better than counters.
  logic started_q = 1'b0;
  logic [READ_DEPTH-1:0] rd_live_q;
  logic [READ_DEPTH-1:0][BUF_SLOT_W-1:0] rd_slot_q;
  logic [READ_DEPTH-1:0][1:0] rd_line_q;
  logic [READ_DEPTH-1:0][SRC_W-1:0] rd_src_q;
  logic [READ_DEPTH-1:0] rd_fwd_q;
  logic [READ_DEPTH-1:0][WBUF_SLOT_W-1:0] rd_fwd_slot_q;
  logic [READ_DEPTH-1:0][PORT_W-1:0] rd_fwd_port_q;
  logic [READ_DEPTH-1:0][WRITE_DEPTH-1:0] rd_after_wr_q;
  logic [WRITE_DEPTH-1:0] wr_live_q;
  logic [WRITE_DEPTH-1:0][BUF_SLOT_W-1:0] wr_slot_q;
  logic [WRITE_DEPTH-1:0][1:0] wr_line_q;
  logic [WRITE_DEPTH-1:0][SRC_W-1:0] wr_src_q;
  logic [WRITE_DEPTH-1:0] wr_full_q;
  logic [WRITE_DEPTH-1:0][1:0] wr_phase_q;
  logic [WRITE_DEPTH-1:0][WRITE_DEPTH-1:0] wr_after_wr_q;
  logic [NUM_SLOTS_USED-1:0] slot_held_q;
  logic [NUM_SLOTS_USED-1:0][PORT_W-1:0] slot_port_q;
  qs_retire_t retire_expect_q;

  // cycles left in which the scheduler may still act on a cas_ok it has seen
  logic [READ_DEPTH-1:0][1:0] rd_window_q;
  logic [WRITE_DEPTH-1:0][1:0] rmw_window_q;
  logic [WRITE_DEPTH-1:0][1:0] wr_window_q;

  // cover bookkeeping
  logic [READ_DEPTH-1:0] rd_was_blocked_q;
  logic [READ_DEPTH-1:0] rd_used_q;
  logic [WRITE_DEPTH-1:0] wr_after_same_q;
  logic [WRITE_DEPTH-1:0] wr_after_rd_q;
  logic [NUM_SLOTS_USED-1:0] slot_forwarded_q;

  logic cas_rd;
  logic cas_rmw;
  logic cas_wr;
  logic [READ_INDEX_W-1:0] cas_rd_idx;
  logic [WRITE_INDEX_W-1:0] cas_wr_idx;
  logic [WRITE_INDEX_W-1:0] merge_idx;

  assign cas_rd = cas.valid && !cas.is_write_q && cas.is_rd;
  assign cas_rmw = cas.valid && cas.is_write_q && cas.is_rd;
  assign cas_wr = cas.valid && cas.is_write_q && !cas.is_rd;
  assign cas_rd_idx = cas.idx[READ_INDEX_W-1:0];
  assign cas_wr_idx = cas.idx[WRITE_INDEX_W-1:0];
  assign merge_idx = merge_done.wq_idx[WRITE_INDEX_W-1:0];

  // insert index, youngest older write and pending older entries
  logic [READ_INDEX_W-1:0] ins_rd_idx;
  logic [WRITE_INDEX_W-1:0] ins_wr_idx;
  logic [WRITE_DEPTH-1:0] ins_line_wr;
  logic ins_older_valid;
  logic [WRITE_INDEX_W-1:0] ins_older_idx;
  logic ins_younger;
  logic ins_older_rd;
  logic ins_fwd;
  logic [READ_DEPTH-1:0] rd_older_wr;
  logic [WRITE_DEPTH-1:0] wr_older_wr;
  logic [WRITE_DEPTH-1:0] wr_older_rd;
  logic fwd_found;
  logic [READ_INDEX_W-1:0] fwd_idx;

  always_comb begin
    ins_rd_idx = '0;
    for (int i = READ_DEPTH - 1; i >= 0; i--) begin
      if (!rd_live_q[i]) ins_rd_idx = READ_INDEX_W'(i);
    end
    ins_wr_idx = '0;
    for (int j = WRITE_DEPTH - 1; j >= 0; j--) begin
      if (!wr_live_q[j]) ins_wr_idx = WRITE_INDEX_W'(j);
    end

    // a write whose WR is applied in the insert cycle counts as gone
    for (int j = 0; j < WRITE_DEPTH; j++) begin
      ins_line_wr[j] = wr_live_q[j] && !(cas_wr && cas_wr_idx == WRITE_INDEX_W'(j)) &&
          wr_line_q[j] == insert_line;
    end
    ins_older_valid = |ins_line_wr;
    ins_older_idx   = '0;
    for (int j = 0; j < WRITE_DEPTH; j++) begin
      ins_younger = 1'b0;
      for (int k = 0; k < WRITE_DEPTH; k++) ins_younger |= ins_line_wr[k] && wr_after_wr_q[k][j];
      if (ins_line_wr[j] && !ins_younger) ins_older_idx = WRITE_INDEX_W'(j);
    end
    ins_fwd = ins_older_valid && wr_full_q[ins_older_idx] && insert_src != SRC_RAS;
    ins_older_rd = 1'b0;
    for (int i = 0; i < READ_DEPTH; i++) begin
      ins_older_rd |= rd_live_q[i] && rd_line_q[i] == insert_line;
    end

    rd_older_wr = '0;
    wr_older_rd = '0;
    wr_older_wr = '0;
    for (int i = 0; i < READ_DEPTH; i++) begin
      for (int j = 0; j < WRITE_DEPTH; j++) begin
        if (rd_live_q[i] && wr_live_q[j] && rd_line_q[i] == wr_line_q[j]) begin
          if (rd_after_wr_q[i][j]) rd_older_wr[i] = 1'b1;
          else wr_older_rd[j] = 1'b1;
        end
      end
    end
    for (int j = 0; j < WRITE_DEPTH; j++) begin
      for (int k = 0; k < WRITE_DEPTH; k++) begin
        if (wr_live_q[j] && wr_live_q[k] && wr_line_q[j] == wr_line_q[k] && wr_after_wr_q[j][k]) begin
          wr_older_wr[j] = 1'b1;
        end
      end
    end

    fwd_found = 1'b0;
    fwd_idx   = '0;
    for (int i = 0; i < READ_DEPTH; i++) begin
      if (rd_live_q[i] && rd_slot_q[i][ROB_SLOT_W-1:0] == fwd.rob_slot &&
          rd_src_q[i][PORT_W-1:0] == fwd.port) begin
        fwd_found = 1'b1;
        fwd_idx   = READ_INDEX_W'(i);
      end
    end
  end

  logic [3:0] wr_slot_next_q;

  assign insert_slot = insert_write ? BUF_SLOT_W'(wr_slot_next_q) : BUF_SLOT_W'(ins_rd_idx);

  // environment
  always_comb begin
    if (!started_q) assume (!rst_n);

    // admission: three lines, known sources, room in the table, a write-buffer slot
    // that is not held, and a RAS write is a zero-strobe write-back
    if (insert_valid) begin
      assume (insert_line != 2'd3);
      assume (insert_src <= SRC_RAS);
      assume ((insert_src == SRC_RAS) == (insert_cls == CLS_SCRUB));
      if (insert_write) begin
        assume (!(&wr_live_q));
        assume (!(insert_src == SRC_RAS && insert_full));
        if (insert_src != SRC_RAS) assume (!slot_held_q[wr_slot_next_q]);
      end else begin
        assume (!(&rd_live_q));
      end
    end

    // scheduler: a cas only for an entry whose summary showed cas_ok in the last
    // WINDOW cycles and that got no cas since
    if (cas.valid) begin
      if (!cas.is_write_q) begin
        assume (cas.is_rd);
        assume (cas.idx < RQ_IDX_W'(READ_DEPTH));
        assume (rd_window_q[cas_rd_idx] != '0);
      end else begin
        assume (cas.idx < RQ_IDX_W'(WRITE_DEPTH));
        if (cas.is_rd)
          assume (rmw_window_q[cas_wr_idx] != '0);
          else assume (wr_window_q[cas_wr_idx] != '0);
      end
    end

    // merge buffer: old data lands only for a write waiting for it
    if (merge_done.valid) begin
      assume (merge_done.wq_idx < WQ_IDX_W'(WRITE_DEPTH));
      assume (wr_live_q[merge_idx] && wr_phase_q[merge_idx] == PHASE_WAIT_MERGE);
    end
  end

  always_ff @(posedge clk) started_q <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_window_q  <= '0;
      rmw_window_q <= '0;
      wr_window_q  <= '0;
    end else begin
      for (int i = 0; i < READ_DEPTH; i++) begin
        if (cas_rd && cas_rd_idx == READ_INDEX_W'(i)) rd_window_q[i] <= '0;
        else if (rd_entry[i].valid && rd_entry[i].cas_ok) rd_window_q[i] <= 2'(WINDOW);
        else if (rd_window_q[i] != '0) rd_window_q[i] <= rd_window_q[i] - 1'b1;
      end
      for (int j = 0; j < WRITE_DEPTH; j++) begin
        if ((cas_rmw || cas_wr) && cas_wr_idx == WRITE_INDEX_W'(j)) begin
          rmw_window_q[j] <= '0;
          wr_window_q[j]  <= '0;
        end else begin
          if (wr_entry[j].valid && wr_entry[j].cas_ok && wr_entry[j].need_rd)
            rmw_window_q[j] <= 2'(WINDOW);
          else if (rmw_window_q[j] != '0) rmw_window_q[j] <= rmw_window_q[j] - 1'b1;
          if (wr_entry[j].valid && wr_entry[j].cas_ok && !wr_entry[j].need_rd)
            wr_window_q[j] <= 2'(WINDOW);
          else if (wr_window_q[j] != '0) wr_window_q[j] <= wr_window_q[j] - 1'b1;
        end
      end
    end
  end

  // reference updates
  qs_retire_t retire_next;

  always_comb begin
    retire_next = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      retire_next.rd_count[s] = 2'(cas_rd && rd_src_q[cas_rd_idx] == SRC_W'(s)) +
          2'(fwd.valid && fwd_found && rd_src_q[fwd_idx] == SRC_W'(s));
      retire_next.wr_count[s] = 2'(cas_wr && wr_src_q[cas_wr_idx] == SRC_W'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_live_q <= '0;
      rd_slot_q <= '0;
      rd_line_q <= '0;
      rd_src_q <= '0;
      rd_fwd_q <= '0;
      rd_fwd_slot_q <= '0;
      rd_fwd_port_q <= '0;
      rd_after_wr_q <= '0;
      wr_live_q <= '0;
      wr_slot_q <= '0;
      wr_line_q <= '0;
      wr_src_q <= '0;
      wr_full_q <= '0;
      wr_phase_q <= '0;
      wr_after_wr_q <= '0;
      slot_held_q <= '0;
      slot_port_q <= '0;
      wr_slot_next_q <= '0;
      retire_expect_q <= '0;
      rd_was_blocked_q <= '0;
      rd_used_q <= '0;
      wr_after_same_q <= '0;
      wr_after_rd_q <= '0;
      slot_forwarded_q <= '0;
    end else begin
      retire_expect_q <= retire_next;

      for (int i = 0; i < READ_DEPTH; i++) begin
        if (rd_entry[i].valid && rd_entry[i].rd_blocked) rd_was_blocked_q[i] <= 1'b1;
      end
      if (cas_rd) rd_live_q[cas_rd_idx] <= 1'b0;
      if (fwd.valid && fwd_found) begin
        rd_live_q[fwd_idx] <= 1'b0;
        slot_forwarded_q[rd_fwd_slot_q[fwd_idx][3:0]] <= 1'b1;
      end
      if (cas_rmw) wr_phase_q[cas_wr_idx] <= PHASE_WAIT_MERGE;
      if (merge_done.valid) wr_phase_q[merge_idx] <= PHASE_NEED_WR;
      if (cas_wr) wr_live_q[cas_wr_idx] <= 1'b0;
      if (wbuf_rel.valid) slot_held_q[wbuf_rel.slot[3:0]] <= 1'b0;

      if (insert_valid && insert_write) begin
        wr_live_q[ins_wr_idx] <= 1'b1;
        wr_slot_q[ins_wr_idx] <= insert_slot;
        wr_line_q[ins_wr_idx] <= insert_line;
        wr_src_q[ins_wr_idx] <= insert_src;
        wr_full_q[ins_wr_idx] <= insert_full;
        wr_phase_q[ins_wr_idx] <= insert_full ? PHASE_NEED_WR : PHASE_NEED_RD;
        wr_after_wr_q[ins_wr_idx] <= wr_live_q;
        for (int j = 0; j < WRITE_DEPTH; j++) wr_after_wr_q[j][ins_wr_idx] <= 1'b0;
        for (int i = 0; i < READ_DEPTH; i++) rd_after_wr_q[i][ins_wr_idx] <= 1'b0;
        wr_after_same_q[ins_wr_idx] <= ins_older_valid;
        wr_after_rd_q[ins_wr_idx]   <= ins_older_rd;
        if (insert_src != SRC_RAS) begin
          wr_slot_next_q <= wr_slot_next_q + 1'b1;
          slot_held_q[insert_slot[3:0]] <= 1'b1;
          slot_port_q[insert_slot[3:0]] <= insert_src[PORT_W-1:0];
          slot_forwarded_q[insert_slot[3:0]] <= 1'b0;
        end
      end
      if (insert_valid && !insert_write) begin
        rd_live_q[ins_rd_idx] <= 1'b1;
        rd_used_q[ins_rd_idx] <= 1'b1;
        rd_was_blocked_q[ins_rd_idx] <= 1'b0;
        rd_slot_q[ins_rd_idx] <= insert_slot;
        rd_line_q[ins_rd_idx] <= insert_line;
        rd_src_q[ins_rd_idx] <= insert_src;
        rd_fwd_q[ins_rd_idx] <= ins_fwd;
        rd_fwd_slot_q[ins_rd_idx] <= wr_slot_q[ins_older_idx][WBUF_SLOT_W-1:0];
        rd_fwd_port_q[ins_rd_idx] <= wr_src_q[ins_older_idx][PORT_W-1:0];
        rd_after_wr_q[ins_rd_idx] <= wr_live_q;
      end
    end
  end

  // a forward still needs its write's slot, and a released slot belongs to a write gone from the queue
  logic rel_needed;
  logic fwd_write_queued;

  always_comb begin
    fwd_write_queued = 1'b0;
    rel_needed = 1'b0;
    for (int j = 0; j < WRITE_DEPTH; j++) begin
      fwd_write_queued |= wr_live_q[j] && wr_src_q[j] != SRC_RAS &&
          wr_slot_q[j][WBUF_SLOT_W-1:0] == rd_fwd_slot_q[fwd_idx];
      rel_needed |= wr_live_q[j] && wr_src_q[j] != SRC_RAS &&
          wr_slot_q[j][WBUF_SLOT_W-1:0] == wbuf_rel.slot;
    end
    for (int i = 0; i < READ_DEPTH; i++) begin
      rel_needed |= rd_live_q[i] && rd_fwd_q[i] && rd_fwd_slot_q[i] == wbuf_rel.slot;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // a read issues only with no older write to its line queued, and never when it forwards
      if (cas_rd) begin
        assert (rd_live_q[cas_rd_idx]);
        assert (!rd_fwd_q[cas_rd_idx]);
        assert (!rd_older_wr[cas_rd_idx]);
        assert (rd_tag_valid && rd_tag.slot == rd_slot_q[cas_rd_idx]);
        assert (rd_tag.addr == line_addr(rd_line_q[cas_rd_idx]));
        assert (rd_tag.dst == ((rd_src_q[cas_rd_idx] == SRC_RAS) ? DST_SCRUB : DST_ROB));
      end

      // a forward serves a forwarding read from its youngest older write's slot
      if (fwd.valid) begin
        assert (fwd_found && rd_fwd_q[fwd_idx]);
        assert (fwd_wbuf_rd.valid && fwd_wbuf_rd.slot == rd_fwd_slot_q[fwd_idx]);
        assert (fwd_wbuf_rd.port == rd_fwd_port_q[fwd_idx]);
        assert (fwd_wbuf_rd.slot < WBUF_SLOT_W'(NUM_SLOTS_USED) && slot_held_q[fwd_wbuf_rd.slot[3:0]]);
      end

      // writes to a line reach the cas in queue order, and a WR waits for older reads
      if (cas_rmw) begin
        assert (wr_live_q[cas_wr_idx] && wr_phase_q[cas_wr_idx] == PHASE_NEED_RD);
        assert (!wr_older_wr[cas_wr_idx]);
        assert (rd_tag_valid && rd_tag.dst == DST_MERGE && rd_tag.wq_idx == WQ_IDX_W'(cas_wr_idx));
        assert (rd_tag.addr == line_addr(wr_line_q[cas_wr_idx]));
      end
      if (cas_wr) begin
        assert (wr_live_q[cas_wr_idx] && wr_phase_q[cas_wr_idx] == PHASE_NEED_WR);
        assert (!wr_older_wr[cas_wr_idx]);
        assert (!wr_older_rd[cas_wr_idx]);
        assert (wr_tag_valid && wr_tag.wbuf_slot == wr_slot_q[cas_wr_idx][WBUF_SLOT_W-1:0]);
        assert (wr_tag.full == wr_full_q[cas_wr_idx]);
        assert (wr_tag.addr == line_addr(wr_line_q[cas_wr_idx]));
      end

      // every entry stays in the summary until it retires, and nothing else shows
      for (int i = 0; i < READ_DEPTH; i++) begin
        assert (rd_entry[i].valid == (rd_live_q[i] && !rd_fwd_q[i]));
        if (rd_live_q[i] && !rd_fwd_q[i]) begin
          assert (rd_entry[i].addr == line_addr(rd_line_q[i]));
          assert (rd_entry[i].src == rd_src_q[i]);
          assert (rd_entry[i].cas_ok == !rd_older_wr[i]);
        end
      end
      for (int j = 0; j < WRITE_DEPTH; j++) begin
        assert (wr_entry[j].valid == wr_live_q[j]);
        if (wr_live_q[j]) begin
          assert (wr_entry[j].addr == line_addr(wr_line_q[j]));
          assert (wr_entry[j].src == wr_src_q[j]);
        end
      end

      // each retirement is reported once, to its source
      assert (retire == retire_expect_q);

      // a slot is released once, after its WR and after every forward from it
      if (wbuf_rel.valid) begin
        assert (wbuf_rel.slot < WBUF_SLOT_W'(NUM_SLOTS_USED));
        assert (slot_held_q[wbuf_rel.slot[3:0]] && slot_port_q[wbuf_rel.slot[3:0]] == wbuf_rel.port);
        assert (!rel_needed);
      end
    end
  end

  // the cases above are reachable
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (fwd.valid && fwd_found && !fwd_write_queued);
      cover (cas_rd && rd_was_blocked_q[cas_rd_idx]);
      cover (cas_wr && wr_after_same_q[cas_wr_idx] && wr_full_q[cas_wr_idx]);
      cover (cas_wr && wr_after_rd_q[cas_wr_idx]);
      cover (cas_wr && wr_src_q[cas_wr_idx] == SRC_RAS);
      cover (cas_wr && !wr_full_q[cas_wr_idx] && wr_after_same_q[cas_wr_idx]);
      cover (wbuf_rel.valid && slot_forwarded_q[wbuf_rel.slot[3:0]]);
      cover (insert_valid && !insert_write && rd_used_q[ins_rd_idx]);
      cover ((&rd_live_q) && (&wr_live_q));
    end
  end

endmodule
