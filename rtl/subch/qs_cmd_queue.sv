module qs_cmd_queue
  import qs_pkg::*;
#(
    parameter int unsigned READ_DEPTH  = RQ_DEPTH,
    parameter int unsigned WRITE_DEPTH = WQ_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input qs_cfg_t cfg,

    // insert from admission
    input logic         qa_cq_insert_valid,
    input qs_line_req_t qa_cq_insert,

    // entry summaries to the scheduler
    output qs_cq_entry_t [ READ_DEPTH-1:0] cq_sch_rd_entry,
    output qs_cq_entry_t [WRITE_DEPTH-1:0] cq_sch_wr_entry,

    // issue and bank broadcasts
    input qs_cas_issue_t                               sch_cq_cas,
    input qs_bank_evt_t  [NUM_BANK_EVT-1:0]            sch_cq_bank_evt,
    input logic          [   NUM_BANKS-1:0]            te_cq_bank_open,
    input logic          [   NUM_BANKS-1:0][ROW_W-1:0] te_cq_open_row,

    // tags of issued cas commands
    output logic       cq_phy_rd_tag_valid,
    output qs_rd_tag_t cq_phy_rd_tag,
    output logic       cq_ecc_wr_tag_valid,
    output qs_wr_tag_t cq_ecc_wr_tag,

    // read-modify-write old data landed
    input qs_merge_done_t ecc_cq_merge_done,

    // forwarding from the write buffers
    output qs_wbuf_ref_t cq_fwd_wbuf_rd,
    output qs_fwd_t      cq_ecc_fwd,
    input  logic         fwd_grant,
    input  logic         ecc_cq_fwd_ready,

    // write-buffer slot release
    output qs_wbuf_ref_t cq_hp_wbuf_rel,

    // accounting and status
    output qs_retire_t                 cq_qa_retire,
    output logic       [NUM_RANKS-1:0] cq_rank_busy,
    output logic                       cq_empty
);

  localparam int unsigned READ_INDEX_W = $clog2(READ_DEPTH);
  localparam int unsigned WRITE_INDEX_W = $clog2(WRITE_DEPTH);
  localparam int unsigned REL_DEPTH = 8;
  localparam int unsigned REL_CNT_W = 4;
  localparam int unsigned WAIT_W = $bits(cfg.sched.esc_age);

  typedef enum logic [1:0] {
    RD_NEED_RD = 2'd0,
    RD_BLOCKED = 2'd1,
    RD_FWD     = 2'd2
  } rd_state_e;

  typedef enum logic [1:0] {
    WR_NEED_RD    = 2'd0,
    WR_WAIT_MERGE = 2'd1,
    WR_NEED_WR    = 2'd2
  } wr_state_e;

  // fields written once at insert
  typedef struct packed {
    logic                   urgent;
    qs_class_e              cls;
    logic [SRC_W-1:0]       src;
    logic [BUF_SLOT_W-1:0]  slot;
    qs_dram_addr_t          addr;
    logic [PORT_W-1:0]      fwd_port;
    logic [WBUF_SLOT_W-1:0] fwd_slot;
  } rd_info_t;

  typedef struct packed {
    logic                  urgent;
    logic                  full;
    qs_class_e             cls;
    logic [SRC_W-1:0]      src;
    logic [BUF_SLOT_W-1:0] slot;
    qs_dram_addr_t         addr;
  } wr_info_t;

  typedef struct packed {
    logic                   wbuf_valid;
    logic [PORT_W-1:0]      port;
    logic [WBUF_SLOT_W-1:0] slot;
    logic                   merge_valid;
    logic [MERGE_IDX_W-1:0] merge_slot;
  } rel_rec_t;

  typedef struct packed {
    logic                    valid;
    logic [READ_INDEX_W-1:0] idx;
    logic [SRC_W-1:0]        src;
    logic [PORT_W-1:0]       wbuf_port;
    logic [WBUF_SLOT_W-1:0]  wbuf_slot;
    logic [ROB_SLOT_W-1:0]   rob_slot;
  } fwd_req_t;

  // read table
  logic         [   READ_DEPTH-1:0]                    rd_valid_q;
  rd_state_e    [   READ_DEPTH-1:0]                    rd_state_q;
  rd_info_t     [   READ_DEPTH-1:0]                    rd_info_q;
  logic         [   READ_DEPTH-1:0][WRITE_INDEX_W-1:0] rd_dep_q;
  logic         [   READ_DEPTH-1:0]                    rd_next_valid_q;
  logic         [   READ_DEPTH-1:0][WRITE_INDEX_W-1:0] rd_next_wr_q;
  logic         [   READ_DEPTH-1:0]                    rd_row_hit_q;
  logic         [   READ_DEPTH-1:0][       WAIT_W-1:0] rd_age_q;
  logic         [   READ_DEPTH-1:0]                    rd_sch_valid_q;
  logic         [   READ_DEPTH-1:0]                    rd_cas_ok_q;
  logic         [   READ_DEPTH-1:0]                    rd_blocked_q;
  logic         [   READ_DEPTH-1:0]                    rd_urgent_q;
  logic         [   READ_DEPTH-1:0][    CQ_TIER_W-1:0] rd_tier_q;

  // write table
  logic         [  WRITE_DEPTH-1:0]                    wr_valid_q;
  wr_state_e    [  WRITE_DEPTH-1:0]                    wr_state_q;
  wr_info_t     [  WRITE_DEPTH-1:0]                    wr_info_q;
  logic         [  WRITE_DEPTH-1:0]                    wr_prev_valid_q;
  logic         [  WRITE_DEPTH-1:0][WRITE_INDEX_W-1:0] wr_prev_q;
  logic         [  WRITE_DEPTH-1:0]                    wr_younger_q;
  logic         [  WRITE_DEPTH-1:0][  MERGE_IDX_W-1:0] wr_merge_slot_q;
  logic         [  WRITE_DEPTH-1:0]                    wr_row_hit_q;
  logic         [  WRITE_DEPTH-1:0][       WAIT_W-1:0] wr_age_q;
  logic         [  WRITE_DEPTH-1:0]                    wr_need_rd_q;
  logic         [  WRITE_DEPTH-1:0]                    wr_cas_ok_q;
  logic         [  WRITE_DEPTH-1:0]                    wr_rd_wait_q;
  logic         [  WRITE_DEPTH-1:0]                    wr_dep_q;
  logic         [  WRITE_DEPTH-1:0]                    wr_urgent_q;
  logic         [  WRITE_DEPTH-1:0][    CQ_TIER_W-1:0] wr_tier_q;
  logic         [  WRITE_DEPTH-1:0][      NUM_SRC-1:0] wr_dep_srcs_q;

  logic         [  MERGE_DEPTH-1:0]                    merge_free_q;
  fwd_req_t                                            fwd_req_q;
  qs_wbuf_ref_t                                        rel_out_q;
  qs_retire_t                                          retire_q;
  logic         [    NUM_RANKS-1:0]                    rank_busy_q;
  logic                                                empty_q;

  // cas decode
  logic                                                cas_rd;
  logic                                                cas_rmw;
  logic                                                cas_wr;
  logic         [ READ_INDEX_W-1:0]                    cas_rd_idx;
  logic         [WRITE_INDEX_W-1:0]                    cas_wr_idx;
  rd_info_t                                            cas_rd_info;
  wr_info_t                                            cas_wr_info;
  logic         [   READ_DEPTH-1:0]                    rd_retire;
  logic         [  WRITE_DEPTH-1:0]                    wr_retire;
  logic                                                fwd_fire;

  assign cas_rd = sch_cq_cas.valid && !sch_cq_cas.is_write_q && sch_cq_cas.is_rd;
  assign cas_rmw = sch_cq_cas.valid && sch_cq_cas.is_write_q && sch_cq_cas.is_rd;
  assign cas_wr = sch_cq_cas.valid && sch_cq_cas.is_write_q && !sch_cq_cas.is_rd;
  assign cas_rd_idx = sch_cq_cas.idx[READ_INDEX_W-1:0];
  assign cas_wr_idx = sch_cq_cas.idx[WRITE_INDEX_W-1:0];
  assign cas_rd_info = rd_info_q[cas_rd_idx];
  assign cas_wr_info = wr_info_q[cas_wr_idx];
  assign fwd_fire = fwd_req_q.valid && ecc_cq_fwd_ready && fwd_grant;

  always_comb begin
    rd_retire = '0;
    wr_retire = '0;
    if (cas_rd) rd_retire[cas_rd_idx] = 1'b1;
    if (fwd_fire) rd_retire[fwd_req_q.idx] = 1'b1;
    if (cas_wr) wr_retire[cas_wr_idx] = 1'b1;
  end

  // merge slot for an rmw read
  logic [MERGE_IDX_W-1:0] merge_alloc_idx;
  logic [MERGE_DEPTH-1:0] merge_alloc;

  always_comb begin
    merge_alloc_idx = '0;
    for (int m = MERGE_DEPTH - 1; m >= 0; m--) begin
      if (merge_free_q[m]) merge_alloc_idx = MERGE_IDX_W'(unsigned'(m));
    end
    merge_alloc = '0;
    if (cas_rmw) merge_alloc[merge_alloc_idx] = 1'b1;
  end

  // cas tags, combinational from the registered cas
  logic [WQ_IDX_W-1:0] cas_wr_tag_idx;

  always_comb begin
    cas_wr_tag_idx = '0;
    cas_wr_tag_idx[WRITE_INDEX_W-1:0] = cas_wr_idx;

    cq_phy_rd_tag_valid = cas_rd || cas_rmw;
    cq_phy_rd_tag = '0;
    if (cas_rmw) begin
      cq_phy_rd_tag.dst = DST_MERGE;
      cq_phy_rd_tag.src = cas_wr_info.src;
      cq_phy_rd_tag.slot = BUF_SLOT_W'(merge_alloc_idx);
      cq_phy_rd_tag.wq_idx = cas_wr_tag_idx;
      cq_phy_rd_tag.addr = cas_wr_info.addr;
    end else begin
      cq_phy_rd_tag.dst  = (cas_rd_info.src == SRC_RAS) ? DST_SCRUB : DST_ROB;
      cq_phy_rd_tag.src  = cas_rd_info.src;
      cq_phy_rd_tag.slot = cas_rd_info.slot;
      cq_phy_rd_tag.addr = cas_rd_info.addr;
    end

    cq_ecc_wr_tag_valid = cas_wr;
    cq_ecc_wr_tag.from_host = (cas_wr_info.src != SRC_RAS);
    cq_ecc_wr_tag.rmw = !cas_wr_info.full;
    cq_ecc_wr_tag.port = cas_wr_info.src[PORT_W-1:0];
    cq_ecc_wr_tag.wbuf_slot = cas_wr_info.slot[WBUF_SLOT_W-1:0];
    cq_ecc_wr_tag.full = cas_wr_info.full;
    cq_ecc_wr_tag.merge_slot = wr_merge_slot_q[cas_wr_idx];
    cq_ecc_wr_tag.wq_idx = cas_wr_tag_idx;
    cq_ecc_wr_tag.addr = cas_wr_info.addr;
  end

  // insert compare against both tables
  logic                          ins_rd;
  logic                          ins_wr;
  logic                          ins_scrub;
  logic      [   READ_DEPTH-1:0] rd_line_match;
  logic      [  WRITE_DEPTH-1:0] wr_youngest;
  logic                          youngest_valid;
  logic      [WRITE_INDEX_W-1:0] youngest_idx;
  logic                          youngest_full;
  logic      [        SRC_W-1:0] youngest_src;
  logic      [   BUF_SLOT_W-1:0] youngest_slot;
  logic      [ READ_INDEX_W-1:0] rd_free_idx;
  logic      [WRITE_INDEX_W-1:0] wr_free_idx;
  logic      [   READ_DEPTH-1:0] rd_insert;
  logic      [  WRITE_DEPTH-1:0] wr_insert;
  logic      [   READ_DEPTH-1:0] rd_link;
  rd_state_e                     ins_rd_state;

  assign ins_rd = qa_cq_insert_valid && !qa_cq_insert.is_write;
  assign ins_wr = qa_cq_insert_valid && qa_cq_insert.is_write;
  assign ins_scrub = (qa_cq_insert.src == SRC_RAS);

  always_comb begin
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      rd_line_match[i] = rd_valid_q[i] && (rd_info_q[i].addr == qa_cq_insert.addr);
    end
    // an entry whose WR is applied this cycle counts as gone, or a read
    // would block on a write that can no longer release it
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      wr_youngest[j] = wr_valid_q[j] && !wr_younger_q[j] && !wr_retire[j] &&
          (wr_info_q[j].addr == qa_cq_insert.addr);
    end
  end

  always_comb begin
    youngest_valid = |wr_youngest;
    youngest_idx   = '0;
    youngest_full  = 1'b0;
    youngest_src   = '0;
    youngest_slot  = '0;
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      youngest_idx |= wr_youngest[j] ? WRITE_INDEX_W'(unsigned'(j)) : '0;
      youngest_full |= wr_youngest[j] && wr_info_q[j].full;
      youngest_src |= wr_youngest[j] ? wr_info_q[j].src : '0;
      youngest_slot |= wr_youngest[j] ? wr_info_q[j].slot : '0;
    end
  end

  always_comb begin
    rd_free_idx = '0;
    for (int i = READ_DEPTH - 1; i >= 0; i--) begin
      if (!rd_valid_q[i]) rd_free_idx = READ_INDEX_W'(unsigned'(i));
    end
    wr_free_idx = '0;
    for (int j = WRITE_DEPTH - 1; j >= 0; j--) begin
      if (!wr_valid_q[j]) wr_free_idx = WRITE_INDEX_W'(unsigned'(j));
    end
    rd_insert = '0;
    wr_insert = '0;
    if (ins_rd) rd_insert[rd_free_idx] = 1'b1;
    if (ins_wr) wr_insert[wr_free_idx] = 1'b1;
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      rd_link[i] = ins_wr && rd_line_match[i] && !rd_next_valid_q[i] && !rd_retire[i];
    end
  end

  // scrub reads never forward because they carry no reorder-buffer slot
  always_comb begin
    if (youngest_valid && youngest_full && !ins_scrub) ins_rd_state = RD_FWD;
    else if (youngest_valid) ins_rd_state = RD_BLOCKED;
    else ins_rd_state = RD_NEED_RD;
  end

  // row hit at insert from the bank table and this cycle's events
  logic          ins_row_hit;
  qs_bank_addr_t ins_bank;

  assign ins_bank = '{
          rank: qa_cq_insert.addr.rank,
          bg: qa_cq_insert.addr.bg,
          ba: qa_cq_insert.addr.ba
      };

  function automatic logic row_hit_update(logic hit, qs_bank_addr_t bank, logic [ROW_W-1:0] row,
                                          qs_bank_evt_t [NUM_BANK_EVT-1:0] evt);
    logic result;
    logic same_bank;
    result = hit;
    for (int unsigned k = 0; k < NUM_BANK_EVT; k++) begin
      same_bank = (evt[k].bank == bank);
      if (evt[k].valid) begin
        case (evt[k].kind)
          BEV_ACT: begin
            if (same_bank) result = (evt[k].row == row);
          end
          BEV_PRE: begin
            if (same_bank) result = 1'b0;
          end
          BEV_PRE_RANK: begin
            if (evt[k].bank.rank == bank.rank) result = 1'b0;
          end
          default: ;
        endcase
      end
    end
    return result;
  endfunction

  // a stop closes every bank, so no entry keeps a row hit across it
  logic ins_row_hit_kept;

  assign ins_row_hit = cfg.start && ins_row_hit_kept;
  assign ins_row_hit_kept = row_hit_update(
      te_cq_bank_open[qs_bank_index(
          ins_bank
      )] && (te_cq_open_row[qs_bank_index(
          ins_bank
      )] == qa_cq_insert.addr.row),
      ins_bank,
      qa_cq_insert.addr.row,
      sch_cq_bank_evt
  );

  // dependency reductions over the read table
  logic [WRITE_DEPTH-1:0] wr_rd_wait;
  logic [WRITE_DEPTH-1:0] wr_dep_read;
  logic [WRITE_DEPTH-1:0] wr_dep_first;
  logic [WRITE_DEPTH-1:0] wr_dep_join;
  logic [NUM_SRC-1:0] ins_src_bit;

  always_comb begin
    wr_rd_wait  = '0;
    wr_dep_read = '0;
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      if (rd_valid_q[i] && rd_next_valid_q[i]) wr_rd_wait[rd_next_wr_q[i]] = 1'b1;
      if (rd_valid_q[i] && (rd_state_q[i] == RD_BLOCKED)) wr_dep_read[rd_dep_q[i]] = 1'b1;
    end
    // every source with a read waiting on a write is billed for its turnaround, and the first
    // such read starts a new set
    wr_dep_join = '0;
    if (ins_rd && (ins_rd_state == RD_BLOCKED)) wr_dep_join[youngest_idx] = 1'b1;
    wr_dep_first = wr_dep_join & ~wr_dep_read;
    ins_src_bit  = (qa_cq_insert.src < SRC_W'(NUM_SRC)) ? NUM_SRC'(1) << qa_cq_insert.src : '0;
  end

  // release records
  rel_rec_t                 rel_push_rec;
  rel_rec_t                 rel_head;
  logic                     rel_head_valid;
  logic                     rel_push_ready;
  logic                     rel_fwd_named;
  logic                     rel_pop;
  logic     [REL_CNT_W-1:0] rel_count;
  logic     [REL_CNT_W-1:0] rel_count_next;

  assign rel_push_rec = '{
          wbuf_valid: (cas_wr_info.src != SRC_RAS),
          port: cas_wr_info.src[PORT_W-1:0],
          slot: cas_wr_info.slot[WBUF_SLOT_W-1:0],
          merge_valid: !cas_wr_info.full,
          merge_slot: wr_merge_slot_q[cas_wr_idx]
      };

  always_comb begin
    rel_fwd_named = 1'b0;
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      rel_fwd_named |= rd_valid_q[i] && (rd_state_q[i] == RD_FWD) &&
          (rd_info_q[i].fwd_port == rel_head.port) && (rd_info_q[i].fwd_slot == rel_head.slot);
    end
  end

  assign rel_pop = rel_head_valid && !(rel_head.wbuf_valid && rel_fwd_named);
  assign rel_count_next = rel_count + REL_CNT_W'(cas_wr) - REL_CNT_W'(rel_pop);

  // a record pushed in the tag cycle reaches the head one cycle later, so
  // slots are released from the second cycle after the tag
  qs_fifo #(
      .DEPTH(REL_DEPTH),
      .WIDTH($bits(rel_rec_t)),
      .CNT_W(REL_CNT_W)
  ) u_rel_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cas_wr),
      .push_ready(rel_push_ready),
      .push_data (rel_push_rec),
      .pop_valid (rel_head_valid),
      .pop_ready (rel_pop),
      .pop_data  (rel_head),
      .count     (rel_count)
  );

  logic [MERGE_DEPTH-1:0] merge_free_next;
  logic                   merge_ok_next;
  logic [MERGE_DEPTH-1:0] merge_free_less1;
  logic [MERGE_DEPTH-1:0] merge_free_less2;
  logic [MERGE_DEPTH-1:0] merge_free_less3;
  logic                   rel_ok_next;

  always_comb begin
    merge_free_next = merge_free_q & ~merge_alloc;
    if (rel_pop && rel_head.merge_valid) merge_free_next[rel_head.merge_slot] = 1'b1;
  end

  // a cas_ok seen here can reach the queue as a CAS four cycles later, because stage one may
  // hold a winner for a second cycle. Keep four merge slots and four release records in reserve.
  assign merge_free_less1 = merge_free_next & (merge_free_next - 1'b1);
  assign merge_free_less2 = merge_free_less1 & (merge_free_less1 - 1'b1);
  assign merge_free_less3 = merge_free_less2 & (merge_free_less2 - 1'b1);
  assign merge_ok_next = |merge_free_less3;
  assign rel_ok_next = (rel_count_next <= REL_CNT_W'(REL_DEPTH - 4));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_free_q <= '1;
    else if (cas_rmw || rel_pop) merge_free_q <= merge_free_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rel_out_q <= '0;
    else
      rel_out_q <= '{
          valid: rel_pop && rel_head.wbuf_valid,
          port: rel_head.port,
          slot: rel_head.slot
      };
  end

  assign cq_hp_wbuf_rel = rel_out_q;

  // read entries
  qs_bank_addr_t [READ_DEPTH-1:0] rd_bank;
  logic [READ_DEPTH-1:0] rd_valid_next;
  rd_state_e [READ_DEPTH-1:0] rd_state_next;
  logic [READ_DEPTH-1:0] rd_row_hit_next;
  logic [READ_DEPTH-1:0][WAIT_W-1:0] rd_age_next;

  always_comb begin
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      rd_bank[i] = '{
          rank: rd_info_q[i].addr.rank,
          bg: rd_info_q[i].addr.bg,
          ba: rd_info_q[i].addr.ba
      };
      rd_valid_next[i] = rd_insert[i] || (rd_valid_q[i] && !rd_retire[i]);
      rd_state_next[i] = rd_state_q[i];
      if (rd_insert[i]) begin
        rd_state_next[i] = ins_rd_state;
      end else if (cas_wr && (rd_state_q[i] == RD_BLOCKED) && (rd_dep_q[i] == cas_wr_idx)) begin
        rd_state_next[i] = RD_NEED_RD;
      end
      if (rd_insert[i]) begin
        rd_row_hit_next[i] = ins_row_hit;
        rd_age_next[i] = '0;
      end else begin
        rd_row_hit_next[i] = cfg.start &&
            row_hit_update(rd_row_hit_q[i], rd_bank[i], rd_info_q[i].addr.row, sch_cq_bank_evt);
        rd_age_next[i] = rd_age_q[i] + WAIT_W'(rd_age_q[i] != '1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
      rd_next_valid_q <= '0;
      rd_sch_valid_q <= '0;
      rd_cas_ok_q <= '0;
      rd_blocked_q <= '0;
      rd_urgent_q <= '0;
      rd_tier_q <= '0;
    end else begin
      rd_valid_q <= rd_valid_next;
      for (int unsigned i = 0; i < READ_DEPTH; i++) begin
        if (rd_insert[i] || rd_link[i] || rd_retire[i]) rd_next_valid_q[i] <= rd_link[i];
        rd_sch_valid_q[i] <= rd_valid_next[i] && (rd_state_next[i] != RD_FWD);
        rd_cas_ok_q[i] <= rd_valid_next[i] && (rd_state_next[i] == RD_NEED_RD);
        rd_blocked_q[i] <= rd_valid_next[i] && (rd_state_next[i] == RD_BLOCKED);
        rd_urgent_q[i] <= (rd_insert[i] ? qa_cq_insert.urgent : rd_info_q[i].urgent) ||
            (rd_age_next[i] >= cfg.sched.esc_age);
        rd_tier_q[i] <= age_tier(rd_age_next[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      if (rd_insert[i]) begin
        rd_info_q[i] <= '{
            urgent: qa_cq_insert.urgent,
            cls: qa_cq_insert.cls,
            src: qa_cq_insert.src,
            slot: qa_cq_insert.slot,
            addr: qa_cq_insert.addr,
            fwd_port: youngest_src[PORT_W-1:0],
            fwd_slot: youngest_slot[WBUF_SLOT_W-1:0]
        };
        rd_dep_q[i] <= youngest_idx;
      end
      if (rd_link[i]) rd_next_wr_q[i] <= wr_free_idx;
      if (rd_valid_next[i]) begin
        rd_state_q[i] <= rd_state_next[i];
        rd_row_hit_q[i] <= rd_row_hit_next[i];
        rd_age_q[i] <= rd_age_next[i];
      end
    end
  end

  // write entries
  qs_bank_addr_t [WRITE_DEPTH-1:0] wr_bank;
  logic [WRITE_DEPTH-1:0] wr_valid_next;
  wr_state_e [WRITE_DEPTH-1:0] wr_state_next;
  logic [WRITE_DEPTH-1:0] wr_prev_valid_next;
  logic [WRITE_DEPTH-1:0] wr_row_hit_next;
  logic [WRITE_DEPTH-1:0][WAIT_W-1:0] wr_age_next;
  logic [WRITE_DEPTH-1:0] wr_merge_done;

  always_comb begin
    wr_merge_done = '0;
    if (ecc_cq_merge_done.valid) wr_merge_done[ecc_cq_merge_done.wq_idx[WRITE_INDEX_W-1:0]] = 1'b1;
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      wr_bank[j] = '{
          rank: wr_info_q[j].addr.rank,
          bg: wr_info_q[j].addr.bg,
          ba: wr_info_q[j].addr.ba
      };
      wr_valid_next[j] = wr_insert[j] || (wr_valid_q[j] && !wr_retire[j]);
      wr_state_next[j] = wr_state_q[j];
      wr_prev_valid_next[j] = wr_prev_valid_q[j] && !(cas_wr && (wr_prev_q[j] == cas_wr_idx));
      if (wr_insert[j]) begin
        wr_state_next[j] = qa_cq_insert.full ? WR_NEED_WR : WR_NEED_RD;
        wr_prev_valid_next[j] = youngest_valid;
      end else if (cas_rmw && (cas_wr_idx == WRITE_INDEX_W'(unsigned'(j)))) begin
        wr_state_next[j] = WR_WAIT_MERGE;
      end else if (wr_merge_done[j] && (wr_state_q[j] == WR_WAIT_MERGE)) begin
        wr_state_next[j] = WR_NEED_WR;
      end
      if (wr_insert[j]) begin
        wr_row_hit_next[j] = ins_row_hit;
        wr_age_next[j] = '0;
      end else begin
        wr_row_hit_next[j] = cfg.start &&
            row_hit_update(wr_row_hit_q[j], wr_bank[j], wr_info_q[j].addr.row, sch_cq_bank_evt);
        wr_age_next[j] = wr_age_q[j] + WAIT_W'(wr_age_q[j] != '1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= '0;
      wr_younger_q <= '0;
      wr_prev_valid_q <= '0;
      wr_need_rd_q <= '0;
      wr_cas_ok_q <= '0;
      wr_rd_wait_q <= '0;
      wr_dep_q <= '0;
      wr_urgent_q <= '0;
      wr_tier_q <= '0;
      wr_dep_srcs_q <= '0;
    end else begin
      wr_valid_q <= wr_valid_next;
      wr_prev_valid_q <= wr_prev_valid_next & wr_valid_next;
      for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
        if (wr_insert[j]) wr_younger_q[j] <= 1'b0;
        else if (ins_wr && wr_youngest[j]) wr_younger_q[j] <= 1'b1;
        wr_need_rd_q[j] <= wr_valid_next[j] && (wr_state_next[j] == WR_NEED_RD);
        // a write inserted this cycle is not yet linked from its older reads,
        // so it waits one cycle before it can be picked
        wr_cas_ok_q[j] <= wr_valid_next[j] && !wr_insert[j] && !wr_prev_valid_next[j] &&
            (((wr_state_next[j] == WR_NEED_RD) && merge_ok_next) ||
             ((wr_state_next[j] == WR_NEED_WR) && !wr_rd_wait[j] && rel_ok_next));
        wr_rd_wait_q[j] <= wr_valid_next[j] && (wr_insert[j] ? |rd_link : wr_rd_wait[j]);
        wr_dep_q[j] <= wr_valid_next[j] && !wr_insert[j] && wr_dep_read[j];
        wr_urgent_q[j] <= (wr_insert[j] ? qa_cq_insert.urgent : wr_info_q[j].urgent) ||
            (wr_age_next[j] >= cfg.sched.esc_age);
        wr_tier_q[j] <= age_tier(wr_age_next[j]);
        if (wr_dep_join[j]) wr_dep_srcs_q[j] <= (wr_dep_first[j] ? '0 : wr_dep_srcs_q[j]) | ins_src_bit;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      if (wr_insert[j]) begin
        wr_info_q[j] <= '{
            urgent: qa_cq_insert.urgent,
            full: qa_cq_insert.full,
            cls: qa_cq_insert.cls,
            src: qa_cq_insert.src,
            slot: qa_cq_insert.slot,
            addr: qa_cq_insert.addr
        };
        wr_prev_q[j] <= youngest_idx;
      end
      if (cas_rmw && (cas_wr_idx == WRITE_INDEX_W'(unsigned'(j))))
        wr_merge_slot_q[j] <= merge_alloc_idx;
      if (wr_valid_next[j]) begin
        wr_state_q[j] <= wr_state_next[j];
        wr_row_hit_q[j] <= wr_row_hit_next[j];
        wr_age_q[j] <= wr_age_next[j];
      end
    end
  end

  // forward requests, one in flight
  fwd_req_t fwd_next;
  logic     fwd_load;

  assign fwd_load = !fwd_req_q.valid || fwd_fire;

  always_comb begin
    fwd_next = '0;
    for (int i = READ_DEPTH - 1; i >= 0; i--) begin
      if (rd_valid_q[i] && (rd_state_q[i] == RD_FWD) &&
          !(fwd_req_q.valid && (fwd_req_q.idx == READ_INDEX_W'(unsigned'(i))))) begin
        fwd_next = '{
            valid: 1'b1,
            idx: READ_INDEX_W'(unsigned'(i)),
            src: rd_info_q[i].src,
            wbuf_port: rd_info_q[i].fwd_port,
            wbuf_slot: rd_info_q[i].fwd_slot,
            rob_slot: rd_info_q[i].slot[ROB_SLOT_W-1:0]
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fwd_req_q <= '0;
    else if (fwd_load) fwd_req_q <= fwd_next;
  end

  assign cq_fwd_wbuf_rd = '{
          valid: fwd_req_q.valid && ecc_cq_fwd_ready,
          port: fwd_req_q.wbuf_port,
          slot: fwd_req_q.wbuf_slot
      };
  assign cq_ecc_fwd = '{
          valid: fwd_fire,
          port: fwd_req_q.src[PORT_W-1:0],
          rob_slot: fwd_req_q.rob_slot
      };

  // a tier per fourfold age from 32 cycles
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CQ_TIER_W-1:0] age_tier(logic [WAIT_W-1:0] age);
    /* verilator lint_on UNUSEDSIGNAL */
    if (age[WAIT_W-1:9] != '0) return CQ_TIER_W'(3);
    if (age[8:7] != '0) return CQ_TIER_W'(2);
    if (age[6:5] != '0) return CQ_TIER_W'(1);
    return '0;
  endfunction

  // summaries
  always_comb begin
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      cq_sch_rd_entry[i] = '{
          valid: rd_sch_valid_q[i],
          need_rd: rd_sch_valid_q[i],
          cas_ok: rd_cas_ok_q[i],
          row_hit: rd_row_hit_q[i],
          wr_dep: 1'b0,
          rd_dep: rd_next_valid_q[i],
          rd_blocked: rd_blocked_q[i],
          urgent: rd_urgent_q[i],
          high: rd_info_q[i].cls == CLS_HIGH,
          tier: rd_tier_q[i],
          src: rd_info_q[i].src,
          dep_srcs: '0,
          addr: rd_info_q[i].addr
      };
    end
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      cq_sch_wr_entry[j] = '{
          valid: wr_valid_q[j],
          need_rd: wr_need_rd_q[j],
          cas_ok: wr_cas_ok_q[j],
          row_hit: wr_row_hit_q[j],
          wr_dep: wr_dep_q[j],
          rd_dep: 1'b0,
          rd_blocked: wr_rd_wait_q[j],
          urgent: wr_urgent_q[j],
          high: wr_info_q[j].cls == CLS_HIGH,
          tier: wr_tier_q[j],
          src: wr_info_q[j].src,
          dep_srcs: wr_dep_srcs_q[j],
          addr: wr_info_q[j].addr
      };
    end
  end

  // retire counts and status
  qs_retire_t                 retire_next;
  logic       [NUM_RANKS-1:0] rank_busy_next;
  logic                       empty_next;

  always_comb begin
    retire_next = '0;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      retire_next.rd_count[s] = 2'(cas_rd && (cas_rd_info.src == SRC_W'(s))) +
          2'(fwd_fire && (fwd_req_q.src == SRC_W'(s)));
      retire_next.wr_count[s] = 2'(cas_wr && (cas_wr_info.src == SRC_W'(s)));
    end
    rank_busy_next = '0;
    if (qa_cq_insert_valid) rank_busy_next[qa_cq_insert.addr.rank] = 1'b1;
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      if (rd_valid_q[i]) rank_busy_next[rd_info_q[i].addr.rank] = 1'b1;
    end
    for (int unsigned j = 0; j < WRITE_DEPTH; j++) begin
      if (wr_valid_q[j]) rank_busy_next[wr_info_q[j].addr.rank] = 1'b1;
    end
    empty_next = !qa_cq_insert_valid && !(|rd_valid_q) && !(|wr_valid_q) &&
        (rel_count == '0) && !rel_out_q.valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= '0;
      rank_busy_q <= '0;
      empty_q <= 1'b1;
    end else begin
      retire_q <= retire_next;
      rank_busy_q <= rank_busy_next;
      empty_q <= empty_next;
    end
  end

  // auto-precharge, poison, push_ready and most of cfg belong to other units
  // or to the checker
  logic unused_inputs;

  assign unused_inputs = ^{cfg, sch_cq_cas.ap, ecc_cq_merge_done.poison, rel_push_ready,
                           cas_rd_info.urgent, cas_rd_info.cls, cas_rd_info.fwd_port,
                           cas_rd_info.fwd_slot, cas_wr_info.urgent, cas_wr_info.cls};

  assign cq_qa_retire = retire_q;
  assign cq_rank_busy = rank_busy_q;
  assign cq_empty = empty_q;

endmodule
