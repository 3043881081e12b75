module qs_ecc_rd
  import qs_pkg::*;
  import qs_ecc_pkg::*;
  import qs_ecc_tables_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input qs_ecc_mode_e                 ecc_mode,
    input qs_mark_t     [NUM_RANKS-1:0] ras_sc_mark,

    input logic                  phy_ecc_rd_valid,
    input logic       [CW_W-1:0] phy_ecc_rd_burst,
    input qs_rd_tag_t            phy_ecc_rd_tag,

    output logic ecc_sch_rd_credit_ok,
    input  logic sch_ecc_rd_issue,

    output qs_merge_done_t ecc_cq_merge_done,

    input  qs_fwd_t              cq_ecc_fwd,
    output logic                 ecc_cq_fwd_ready,
    input  logic    [LINE_W-1:0] hp_ecc_wbuf_line,

    output qs_ret_data_t   sc_rr_data,
    output qs_ret_status_t sc_rr_status,
    output qs_ecc_event_t  sc_ras_event,

    // merge-buffer fill toward the write side
    output logic                   merge_wr_en,
    output logic [MERGE_IDX_W-1:0] merge_wr_slot,
    output logic [     LINE_W-1:0] merge_wr_line,
    output logic                   merge_wr_poison,

    output logic idle
);

  localparam int unsigned TAG_W = $bits(qs_rd_tag_t);
  localparam int unsigned MARK_W = $bits(qs_mark_t);
  localparam int unsigned DEC_ID_W = CBUF_IDX_W + MARK_W + TAG_W;
  localparam int unsigned CREDIT_W = CBUF_IDX_W + 1;
  localparam int unsigned FWD_DEPTH = 4;
  localparam int unsigned FWD_CNT_W = $clog2(FWD_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDITS_ALL = CREDIT_W'(CBUF_DEPTH);
  localparam logic [CREDIT_W-1:0] CREDITS_MIN = CREDIT_W'(2);

  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [ROB_SLOT_W-1:0] slot;
    logic [LINE_W-1:0]     data;
  } fwd_entry_t;

  // arrival stage
  logic in_use;
  logic [CHECK_W-1:0] in_syndrome;

  // erasure stage output, the line that enters the verdict stage
  logic ev_valid;
  qs_rd_tag_t ev_tag;
  logic [CW_W-1:0] ev_burst;
  logic [LINE_W-1:0] ev_line;
  logic [CHECK_W-1:0] ev_syndrome;
  qs_mark_t ev_mark;
  logic ev_erase_ok;
  logic ev_erase_poison;
  logic [DEV_SYM_CNT_W-1:0] ev_erase_syms;
  logic ev_data_busy;
  logic erase_busy;

  // verdict stage
  logic s1_valid_q;
  qs_rd_tag_t s1_tag_q;
  logic [CW_W-1:0] s1_burst_q;
  logic [CHECK_W-1:0] s1_syndrome_q;
  qs_mark_t s1_mark_q;
  logic s1_erase_ok_q;
  logic s1_erase_poison_q;
  logic [DEV_SYM_CNT_W-1:0] s1_erase_syms_q;
  logic s1_zero;
  logic s1_poison;
  logic s1_fixed;
  logic s1_decode;
  logic s1_release;
  logic s1_merge_poison;
  logic [NUM_DEV-1:0][DEV_SYM_CNT_W-1:0] s1_dev_syms;

  // correction buffer
  logic [CBUF_DEPTH-1:0] cbuf_free_q;
  logic [CBUF_IDX_W-1:0] cbuf_alloc_slot;
  logic [CW_W-1:0] cbuf_rd_data;
  logic [MARK_W+CHECK_W+TAG_W-1:0] syn_rd_data;
  logic slot_fifo_valid;
  logic [CBUF_IDX_W-1:0] slot_fifo_head;

  // both fifos are sized never to refuse a push, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic slot_fifo_ready;
  logic fwd_fifo_ready;
  logic [CBUF_IDX_W:0] slot_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // decoder feed and result
  logic feed_read;
  logic feed_valid_q;
  logic [CBUF_IDX_W-1:0] feed_slot_q;
  logic dec_in_ready;
  logic dec_out_valid;
  logic dec_out_ready;
  logic [CW_W-1:0] dec_out_error;
  logic dec_out_fail;
  logic [DEC_ID_W-1:0] dec_out_id;
  logic dec_idle;
  logic fix_valid_q;
  logic [CW_W-1:0] fix_error_q;
  logic fix_fail_q;
  logic [CBUF_IDX_W-1:0] fix_slot_q;
  qs_rd_tag_t fix_tag_q;
  logic fix_move;
  qs_mark_t fix_mark_q;
  logic [NUM_DEV-1:0][DEV_SYM_CNT_W-1:0] fix_dev_syms;
  logic fix_beyond_mark;
  logic res_valid_q;
  logic [CW_W-1:0] res_burst_q;
  logic res_fail_q;
  logic [CBUF_IDX_W-1:0] res_slot_q;
  qs_rd_tag_t res_tag_q;
  logic [NUM_DEV-1:0][DEV_SYM_CNT_W-1:0] res_dev_syms_q;
  logic res_beyond_mark_q;
  logic [LINE_W-1:0] res_line;
  logic fire;

  // forwards
  qs_fwd_t fwd_s1_q;
  qs_fwd_t fwd_s2_q;
  fwd_entry_t fwd_push_entry;
  fwd_entry_t fwd_head;
  logic fwd_fifo_valid;
  logic [FWD_CNT_W-1:0] fwd_count;
  logic fwd_pop;
  logic fwd_active_q;

  // credits
  logic [CREDIT_W-1:0] credits_q;
  logic [CREDIT_W-1:0] credits_next;
  logic credit_ok_q;

  // outputs
  logic rr_data_valid_q;
  qs_ret_data_t rr_data_q;
  qs_ret_data_t rr_data_next;
  qs_ret_status_t rr_status_q;
  qs_ret_status_t rr_status_next;
  qs_ecc_event_t event_q;
  qs_ecc_event_t event_next;
  qs_merge_done_t merge_done_q;
  qs_merge_done_t merge_done_next;
  logic merge_wr_en_q;
  logic merge_wr_dram_q;
  logic merge_wr_poison_q;
  logic [MERGE_IDX_W-1:0] merge_wr_slot_q;
  logic [LINE_W-1:0] merge_wr_line_q;
  logic merge_wr_en_next;
  logic [MERGE_IDX_W-1:0] merge_wr_slot_next;
  logic [LINE_W-1:0] merge_wr_line_next;

  // arrival
  assign in_use = phy_ecc_rd_valid && (phy_ecc_rd_tag.dst != DST_MRR);

  qs_ecc_syn u_syn (
      .burst   (phy_ecc_rd_burst),
      .syndrome(in_syndrome)
  );

  qs_ecc_erase u_erase (
      .clk             (clk),
      .rst_n           (rst_n),
      .ecc_mode        (ecc_mode),
      .ras_sc_mark     (ras_sc_mark),
      .in_valid        (in_use),
      .in_tag          (phy_ecc_rd_tag),
      .in_burst        (phy_ecc_rd_burst),
      .in_syndrome     (in_syndrome),
      .out_valid       (ev_valid),
      .out_tag         (ev_tag),
      .out_burst       (ev_burst),
      .out_line        (ev_line),
      .out_syndrome    (ev_syndrome),
      .out_mark        (ev_mark),
      .out_erase_ok    (ev_erase_ok),
      .out_erase_poison(ev_erase_poison),
      .out_erase_syms  (ev_erase_syms),
      .busy            (erase_busy)
  );

  assign ev_data_busy = ev_valid && (ev_tag.dst inside {DST_ROB, DST_MERGE});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid_q <= 1'b0;
    else s1_valid_q <= ev_valid;
  end

  always_ff @(posedge clk) begin
    if (ev_valid) begin
      s1_tag_q <= ev_tag;
      s1_burst_q <= ev_burst;
      s1_syndrome_q <= ev_syndrome;
      s1_mark_q <= ev_mark;
      s1_erase_ok_q <= ev_erase_ok;
      s1_erase_poison_q <= ev_erase_poison;
      s1_erase_syms_q <= ev_erase_syms;
    end
  end

  // syndrome verdict, a line whose residual is zero once the marked device is erased
  // needs no decoder
  assign s1_zero = (s1_syndrome_q == '0);
  assign s1_poison = (s1_syndrome_q == ECC_POISON_SYN) || s1_erase_poison_q;
  assign s1_fixed = s1_erase_ok_q && !s1_zero;
  assign s1_decode = s1_valid_q && (ecc_mode == ECC_CORRECT) && !s1_zero && !s1_poison && !s1_fixed;
  assign s1_release = s1_valid_q && !s1_decode;
  assign s1_merge_poison = (ecc_mode != ECC_OFF) && !s1_zero && !s1_fixed;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      s1_dev_syms[d] = (s1_fixed && s1_mark_q.dev == DEV_W'(d)) ? s1_erase_syms_q : '0;
    end
  end

  // lowest free correction-buffer slot
  always_comb begin
    cbuf_alloc_slot = '0;
    for (int unsigned i = 0; i < CBUF_DEPTH; i++) begin
      if (cbuf_free_q[CBUF_DEPTH-1-i]) cbuf_alloc_slot = CBUF_IDX_W'(CBUF_DEPTH - 1 - i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cbuf_free_q <= '1;
    else begin
      if (s1_decode) cbuf_free_q[cbuf_alloc_slot] <= 1'b0;
      if (fire) cbuf_free_q[res_slot_q] <= 1'b1;
    end
  end

  qs_ram_1r1w #(
      .DEPTH(CBUF_DEPTH),
      .WIDTH(CW_W)
  ) u_cbuf_ram (
      .clk    (clk),
      .wr_en  (s1_decode),
      .wr_addr(cbuf_alloc_slot),
      .wr_data(s1_burst_q),
      .rd_en  (dec_out_valid && dec_out_ready),
      .rd_addr(dec_out_id[DEC_ID_W-1-:CBUF_IDX_W]),
      .rd_data(cbuf_rd_data)
  );

  qs_ram_1r1w #(
      .DEPTH(CBUF_DEPTH),
      .WIDTH(MARK_W + CHECK_W + TAG_W)
  ) u_syn_ram (
      .clk    (clk),
      .wr_en  (s1_decode),
      .wr_addr(cbuf_alloc_slot),
      .wr_data({s1_mark_q, s1_syndrome_q, s1_tag_q}),
      .rd_en  (feed_read),
      .rd_addr(slot_fifo_head),
      .rd_data(syn_rd_data)
  );

  // decode order
  qs_fifo #(
      .DEPTH(CBUF_DEPTH),
      .WIDTH(CBUF_IDX_W)
  ) u_slot_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s1_decode),
      .push_ready(slot_fifo_ready),
      .push_data (cbuf_alloc_slot),
      .pop_valid (slot_fifo_valid),
      .pop_ready (feed_read),
      .pop_data  (slot_fifo_head),
      .count     (slot_fifo_count)
  );

  // decoder feed, the syndrome ram output is held until the decoder takes it
  assign feed_read = slot_fifo_valid && (!feed_valid_q || dec_in_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) feed_valid_q <= 1'b0;
    else if (feed_read) feed_valid_q <= 1'b1;
    else if (dec_in_ready) feed_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (feed_read) feed_slot_q <= slot_fifo_head;
  end

  qs_ecc_dec #(
      .ID_W(DEC_ID_W)
  ) u_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (feed_valid_q),
      .in_ready   (dec_in_ready),
      .in_syndrome(syn_rd_data[TAG_W+:CHECK_W]),
      .in_erase   (syn_rd_data[TAG_W+CHECK_W+:MARK_W]),
      .in_id      ({feed_slot_q, syn_rd_data[TAG_W+CHECK_W+:MARK_W], syn_rd_data[TAG_W-1:0]}),
      .out_valid  (dec_out_valid),
      .out_ready  (dec_out_ready),
      .out_error  (dec_out_error),
      .out_fail   (dec_out_fail),
      .out_id     (dec_out_id),
      .idle       (dec_idle)
  );

  // apply the correction, the buffered burst arrives one cycle after the decoder hands over
  assign dec_out_ready = !fix_valid_q || fix_move;
  assign fix_move = fix_valid_q && (!res_valid_q || fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_q <= 1'b0;
      res_valid_q <= 1'b0;
    end else begin
      if (dec_out_valid && dec_out_ready) fix_valid_q <= 1'b1;
      else if (fix_move) fix_valid_q <= 1'b0;
      if (fix_move) res_valid_q <= 1'b1;
      else if (fire) res_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_out_valid && dec_out_ready) begin
      fix_error_q <= dec_out_error;
      fix_fail_q  <= dec_out_fail;
      fix_slot_q  <= dec_out_id[DEC_ID_W-1-:CBUF_IDX_W];
      fix_tag_q   <= dec_out_id[TAG_W-1:0];
      fix_mark_q  <= dec_out_id[TAG_W+:MARK_W];
    end
  end

  // corrected symbols per device, and whether any lie outside the marked device
  always_comb begin
    fix_beyond_mark = 1'b0;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      fix_dev_syms[d] = '0;
      for (int unsigned j = 0; j < SYMS_PER_DEV; j++) begin
        if (!fix_fail_q && fix_error_q[SYM_W*(SYMS_PER_DEV*d+j)+:SYM_W] != '0) begin
          fix_dev_syms[d] = fix_dev_syms[d] + 1'b1;
        end
      end
      if (fix_dev_syms[d] != '0 && !(fix_mark_q.valid && fix_mark_q.dev == DEV_W'(d))) begin
        fix_beyond_mark = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fix_move) begin
      res_burst_q <= cbuf_rd_data ^ (fix_fail_q ? '0 : qs_ecc_cw_to_burst(fix_error_q));
      res_fail_q <= fix_fail_q;
      res_slot_q <= fix_slot_q;
      res_tag_q <= fix_tag_q;
      res_dev_syms_q <= fix_dev_syms;
      res_beyond_mark_q <= fix_beyond_mark;
    end
  end

  assign res_line = qs_ecc_burst_to_line(res_burst_q);

  // a decoded line leaves in a cycle with no line entering or in the verdict stage
  assign fire = res_valid_q && !ev_valid && !s1_valid_q;

  // forwards, the write-buffer data arrives two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_s1_q <= '0;
      fwd_s2_q <= '0;
    end else begin
      fwd_s1_q <= cq_ecc_fwd;
      fwd_s2_q <= fwd_s1_q;
    end
  end

  assign fwd_push_entry.port = fwd_s2_q.port;
  assign fwd_push_entry.slot = fwd_s2_q.rob_slot;
  assign fwd_push_entry.data = hp_ecc_wbuf_line;

  qs_fifo #(
      .DEPTH(FWD_DEPTH),
      .WIDTH($bits(fwd_entry_t))
  ) u_fwd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fwd_s2_q.valid),
      .push_ready(fwd_fifo_ready),
      .push_data (fwd_push_entry),
      .pop_valid (fwd_fifo_valid),
      .pop_ready (fwd_pop),
      .pop_data  (fwd_head),
      .count     (fwd_count)
  );

  assign fwd_pop = fwd_fifo_valid && !ev_data_busy && !fire;
  // forwards are refused until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fwd_active_q <= 1'b0;
    else fwd_active_q <= 1'b1;
  end

  assign ecc_cq_fwd_ready = fwd_active_q
      && ((32'(fwd_count) + 32'(fwd_s1_q.valid) + 32'(fwd_s2_q.valid)) < FWD_DEPTH);

  // credits, one rd pick may still be unaccounted, so two free slots are needed
  assign credits_next = credits_q - CREDIT_W'(sch_ecc_rd_issue) + CREDIT_W'(s1_release || fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q   <= CREDITS_ALL;
      credit_ok_q <= 1'b0;
    end else begin
      credits_q   <= credits_next;
      credit_ok_q <= (credits_next >= CREDITS_MIN);
    end
  end

  assign ecc_sch_rd_credit_ok = credit_ok_q;

  // return data and merge-buffer writes
  always_comb begin
    rr_data_next = '0;
    rr_data_next.status = LST_OK;
    rr_data_next.done = 1'b1;
    merge_wr_en_next = 1'b0;
    merge_wr_slot_next = res_tag_q.slot[MERGE_IDX_W-1:0];
    merge_wr_line_next = res_line;
    if (ev_valid && ev_tag.dst == DST_ROB) begin
      rr_data_next.valid = 1'b1;
      rr_data_next.port  = ev_tag.src[PORT_W-1:0];
      rr_data_next.slot  = ev_tag.slot;
      rr_data_next.done  = (ecc_mode == ECC_OFF);
      rr_data_next.data  = ev_line;
    end else if (fire && res_tag_q.dst == DST_ROB && !res_fail_q) begin
      rr_data_next.valid = 1'b1;
      rr_data_next.port  = res_tag_q.src[PORT_W-1:0];
      rr_data_next.slot  = res_tag_q.slot;
      rr_data_next.data  = res_line;
    end else if (fwd_pop) begin
      rr_data_next.valid = 1'b1;
      rr_data_next.port  = fwd_head.port;
      rr_data_next.slot  = fwd_head.slot;
      rr_data_next.data  = fwd_head.data;
    end
    if (ev_valid && ev_tag.dst == DST_MERGE) begin
      merge_wr_en_next   = 1'b1;
      merge_wr_slot_next = ev_tag.slot[MERGE_IDX_W-1:0];
      merge_wr_line_next = ev_line;
    end else if (fire && res_tag_q.dst == DST_MERGE) begin
      merge_wr_en_next = 1'b1;
    end
  end

  // status, merge done and events
  always_comb begin
    rr_status_next = '0;
    merge_done_next = '0;
    event_next = '0;
    if (s1_valid_q) begin
      rr_status_next.port = s1_tag_q.src[PORT_W-1:0];
      rr_status_next.slot = s1_tag_q.slot;
      rr_status_next.status = (s1_zero || s1_fixed) ? LST_OK : (s1_poison ? LST_POISON : LST_ERR);
      rr_status_next.valid = (ecc_mode != ECC_OFF) && !s1_decode && (s1_tag_q.dst == DST_ROB);
      merge_done_next.valid = !s1_decode && (s1_tag_q.dst == DST_MERGE);
      merge_done_next.wq_idx = s1_tag_q.wq_idx;
      merge_done_next.poison = s1_merge_poison;
      event_next.valid = (ecc_mode != ECC_OFF) && !s1_decode && !s1_zero;
      event_next.kind = s1_poison ? EV_POISON : (s1_fixed ? EV_CORRECTED : EV_DETECTED);
      event_next.dst = s1_tag_q.dst;
      event_next.src = s1_tag_q.src;
      event_next.addr = s1_tag_q.addr;
      event_next.dev_syms = s1_dev_syms;
    end else if (fire) begin
      rr_status_next.valid = res_fail_q && (res_tag_q.dst == DST_ROB);
      rr_status_next.port = res_tag_q.src[PORT_W-1:0];
      rr_status_next.slot = res_tag_q.slot;
      rr_status_next.status = LST_POISON;
      merge_done_next.valid = (res_tag_q.dst == DST_MERGE);
      merge_done_next.wq_idx = res_tag_q.wq_idx;
      merge_done_next.poison = res_fail_q;
      event_next.valid = 1'b1;
      event_next.kind = res_fail_q ? EV_UNCORR : EV_CORRECTED;
      event_next.dst = res_tag_q.dst;
      event_next.src = res_tag_q.src;
      event_next.addr = res_tag_q.addr;
      event_next.dev_syms = res_dev_syms_q;
      event_next.beyond_mark = res_beyond_mark_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_data_valid_q <= 1'b0;
      rr_status_q <= '0;
      event_q <= '0;
      merge_done_q <= '0;
      merge_wr_en_q <= 1'b0;
    end else begin
      rr_data_valid_q <= rr_data_next.valid;
      rr_status_q <= rr_status_next;
      event_q <= event_next;
      merge_done_q <= merge_done_next;
      merge_wr_en_q <= merge_wr_en_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rr_data_next.valid) rr_data_q <= rr_data_next;
    if (merge_wr_en_next) begin
      merge_wr_dram_q   <= ev_valid;
      merge_wr_poison_q <= res_fail_q;
      merge_wr_slot_q   <= merge_wr_slot_next;
      merge_wr_line_q   <= merge_wr_line_next;
    end
  end

  always_comb begin
    sc_rr_data = rr_data_q;
    sc_rr_data.valid = rr_data_valid_q;
  end
  assign sc_rr_status = rr_status_q;
  assign sc_ras_event = event_q;
  assign ecc_cq_merge_done = merge_done_q;

  // a line from dram learns its poison flag in the cycle its data is written
  assign merge_wr_en = merge_wr_en_q;
  assign merge_wr_slot = merge_wr_slot_q;
  assign merge_wr_line = merge_wr_line_q;
  assign merge_wr_poison = merge_wr_dram_q ? s1_merge_poison : merge_wr_poison_q;

  assign idle = (credits_q == CREDITS_ALL) && !erase_busy && !s1_valid_q && !feed_valid_q && !slot_fifo_valid
      && dec_idle && !fix_valid_q && !res_valid_q
      && !fwd_s1_q.valid && !fwd_s2_q.valid && !fwd_fifo_valid
      && !rr_data_valid_q && !rr_status_q.valid && !event_q.valid
      && !merge_done_q.valid && !merge_wr_en_q;

endmodule
