module fv_host_wbuf
  import qs_pkg::*;
  import qs_host_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   accept_en,
    input logic                                   desc_valid,
    input qs_host_wdesc_t                         desc,
    input logic                                   wvalid,
    input logic           [                 7:0]  wdata_low,
    input logic           [                 7:0]  wdata_high,
    input logic                                   wstrb_low,
    input logic                                   wstrb_high,
    input logic           [          NUM_SC-1:0]  req_ready,
    input qs_wbuf_ref_t   [          NUM_SC-1:0]  wbuf_rd,
    input qs_wbuf_ref_t   [          NUM_SC-1:0]  wbuf_rel,
    input logic                                   watch_sc,
    input logic           [     WBUF_SLOT_W-1:0]  watch_slot
);

  // the first and last byte lanes carry data and the lanes between are tied
  // off, which keeps the buffer words small enough for the solver
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;

  assign wdata = {wdata_high, (AXI_DATA_W - 16)'(0), wdata_low};
  assign wstrb = {wstrb_high, (AXI_STRB_W - 2)'(0), wstrb_low};

  logic desc_ready;
  logic wready;
  logic line_valid;
  logic [HP_TAG_W-1:0] line_tag;
  logic line_decerr;
  logic line_last;
  logic [NUM_SC-1:0] req_valid;
  qs_line_req_t [NUM_SC-1:0] req;
  logic [NUM_SC-1:0][HP_TAG_W-1:0] req_tag;
  qs_wbuf_data_t [NUM_SC-1:0] wbuf_data;
  logic empty;

  // request fifos of four entries, which a short bound can fill
  localparam int unsigned REQ_DEPTH = 4;

  qs_host_wbuf #(
      .PORT_ID  (0),
      .REQ_DEPTH(REQ_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept_en      (accept_en),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc           (desc),
      .s_axi_wvalid   (wvalid),
      .s_axi_wready   (wready),
      .s_axi_wdata    (wdata),
      .s_axi_wstrb    (wstrb),
      .line_valid     (line_valid),
      .line_tag       (line_tag),
      .line_decerr    (line_decerr),
      .line_last      (line_last),
      .hp_qa_wr_valid (req_valid),
      .hp_qa_wr_ready (req_ready),
      .hp_qa_wr_req   (req),
      .hp_qa_wr_tag   (req_tag),
      .sc_hp_wbuf_rd  (wbuf_rd),
      .sc_hp_wbuf_rel (wbuf_rel),
      .hp_sc_wbuf_data(wbuf_data),
      .empty          (empty)
  );

  logic started_q = 1'b0;
  logic watch_sc_q;
  logic [WBUF_SLOT_W-1:0] watch_slot_q;

  // slots handed out by a request and not yet released
  logic [NUM_SC-1:0][WBUF_DEPTH-1:0] held_q;

  // the line being gathered, and the watched slot's line
  logic [LINE_W-1:0] line_data_q;
  logic [LINE_STRB_W-1:0] line_strb_q;
  logic [LINE_W-1:0] line_data;
  logic [LINE_STRB_W-1:0] line_strb;
  logic [BEAT_CNT_W-1:0] beat_q;
  logic [LINE_W-1:0] watch_data_q;
  logic [LINE_STRB_W-1:0] watch_strb_q;
  logic [1:0] check_q;
  logic [1:0] watch_uses_q;
  logic [LINE_W-1:0] expect_data_q[2];
  logic [LINE_STRB_W-1:0] expect_strb_q[2];

  // lines in request order per subchannel, to know what a popped request holds
  logic [LINE_W-1:0] queue_data_q[NUM_SC][REQ_DEPTH];
  logic [LINE_STRB_W-1:0] queue_strb_q[NUM_SC][REQ_DEPTH];
  logic [2:0] queue_count_q[NUM_SC];

  logic [NUM_SC-1:0] queue_push;
  logic [2:0] queue_base[NUM_SC];
  logic w_fire;
  logic line_end;
  logic [NUM_SC-1:0] pop;
  logic [NUM_SC-1:0] rd_mine;
  logic [NUM_SC-1:0] rel_mine;
  logic watch_read;
  logic [LINE_W-1:0] byte_mask;
  logic [LINE_W-1:0] seen_mask;

  assign w_fire = wvalid && wready;
  assign line_end = beat_q + 1'b1 == desc.beats;
  assign pop = req_valid & req_ready;

  always_comb begin
    line_strb = ((beat_q == '0) ? '0 : line_strb_q) | wstrb;
    for (int b = 0; b < LINE_STRB_W; b++) begin
      line_data[8*b+:8] = wstrb[b] ? wdata[8*b+:8] : line_data_q[8*b+:8];
      byte_mask[8*b+:8] = {8{watch_strb_q[b]}};
      seen_mask[8*b+:8] = {8{expect_strb_q[1][b]}};
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      queue_push[sc] = w_fire && line_end && !desc.map.decerr && desc.map.sc == 1'(sc);
      queue_base[sc] = queue_count_q[sc] - 3'(pop[sc]);
      rd_mine[sc] = wbuf_rd[sc].valid && wbuf_rd[sc].port == '0;
      rel_mine[sc] = wbuf_rel[sc].valid && wbuf_rel[sc].port == '0;
    end
    watch_read = rd_mine[watch_sc] && wbuf_rd[watch_sc].slot == watch_slot && held_q[watch_sc][watch_slot];
  end

  // environment: short lines, and the subchannels read and release only
  // slots that a popped request handed out
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) begin
      assume (watch_sc == watch_sc_q);
      assume (watch_slot == watch_slot_q);
    end
    if (desc_valid) assume (desc.beats == 9'd1 || desc.beats == 9'd2);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (rd_mine[sc]) assume (held_q[sc][wbuf_rd[sc].slot]);
      if (rel_mine[sc]) assume (held_q[sc][wbuf_rel[sc].slot]);
    end
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watch_sc_q <= watch_sc;
    watch_slot_q <= watch_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      beat_q <= '0;
      line_data_q <= '0;
      line_strb_q <= '0;
      watch_data_q <= '0;
      watch_strb_q <= '0;
      check_q <= '0;
      watch_uses_q <= '0;
      expect_data_q <= '{default: '0};
      expect_strb_q <= '{default: '0};
    end else begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (pop[sc]) held_q[sc][req[sc].slot] <= 1'b1;
        if (rel_mine[sc]) held_q[sc][wbuf_rel[sc].slot] <= 1'b0;
      end

      if (w_fire) begin
        beat_q <= line_end ? '0 : beat_q + 1'b1;
        line_data_q <= line_data;
        line_strb_q <= line_strb;
      end

      if (pop[watch_sc] && req[watch_sc].slot == watch_slot) begin
        if (watch_uses_q != '1) watch_uses_q <= watch_uses_q + 1'b1;
        watch_data_q <= queue_data_q[watch_sc][0];
        watch_strb_q <= queue_strb_q[watch_sc][0];
      end

      check_q <= {check_q[0], watch_read};
      expect_data_q[0] <= watch_data_q;
      expect_strb_q[0] <= watch_strb_q;
      expect_data_q[1] <= expect_data_q[0] & byte_mask;
      expect_strb_q[1] <= expect_strb_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_data_q <= '{default: '{default: '0}};
      queue_strb_q <= '{default: '{default: '0}};
      queue_count_q <= '{default: '0};
    end else begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (pop[sc]) begin
          for (int k = 0; k < REQ_DEPTH - 1; k++) begin
            queue_data_q[sc][k] <= queue_data_q[sc][k+1];
            queue_strb_q[sc][k] <= queue_strb_q[sc][k+1];
          end
        end
        if (queue_push[sc]) begin
          queue_data_q[sc][queue_base[sc]] <= line_data;
          queue_strb_q[sc][queue_base[sc]] <= line_strb;
        end
        queue_count_q[sc] <= queue_base[sc] + 3'(queue_push[sc]);
      end
    end
  end

  // a store never lands on a held slot, and a read of the watched slot
  // returns the strobes and the strobed bytes of the line that took it
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (pop[sc]) assert (!held_q[sc][req[sc].slot]);
      end
      if (check_q[1]) begin
        assert (wbuf_data[watch_sc].strb == expect_strb_q[1]);
        assert ((wbuf_data[watch_sc].data & seen_mask) == expect_data_q[1]);
      end
    end
  end

  // the cases above are reachable
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (check_q[1] && watch_uses_q == 2'd2);
      cover (check_q[1] && expect_strb_q[1] != '0 && expect_strb_q[1] != '1);
    end
  end

endmodule
