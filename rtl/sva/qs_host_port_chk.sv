module qs_host_port_chk
  import qs_pkg::*;
#(
    parameter int unsigned ID_W = 8,
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [      ID_W-1:0] s_axi_awid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [      ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [      ID_W-1:0] s_axi_arid,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [ AXI_LEN_W-1:0] s_axi_arlen,
    input logic [           2:0] s_axi_arsize,
    input logic [           1:0] s_axi_arburst,

    input logic         [NUM_SC-1:0] hp_qa_rd_valid,
    input logic         [NUM_SC-1:0] hp_qa_rd_ready,
    input qs_line_req_t [NUM_SC-1:0] hp_qa_rd_req,
    input logic         [NUM_SC-1:0] hp_qa_wr_valid,
    input logic         [NUM_SC-1:0] hp_qa_wr_ready,
    input qs_line_req_t [NUM_SC-1:0] hp_qa_wr_req,

    input logic                    hp_rr_alloc_valid,
    input logic                    rr_hp_alloc_ready,
    input qs_rd_alloc_t            hp_rr_alloc,
    input logic         [ID_W-1:0] hp_rr_alloc_id,

    // internal fifo pushes and slot bookkeeping
    input logic [NUM_SC-1:0] rd_push_valid,
    input logic [NUM_SC-1:0] rd_push_ready,
    input logic [NUM_SC-1:0] wr_push_valid,
    input logic [NUM_SC-1:0] wr_push_ready,
    input logic [NUM_SC-1:0][WBUF_SLOT_W-1:0] wr_push_slot,
    input logic [NUM_SC-1:0][WBUF_DEPTH-1:0] wbuf_free,
    input qs_wbuf_ref_t [NUM_SC-1:0] sc_hp_wbuf_rd,
    input qs_wbuf_ref_t [NUM_SC-1:0] sc_hp_wbuf_rel
);

  // the properties sample rst_n on clk while the design uses it as an asynchronous reset
  // verilator lint_off SYNCASYNCNET

  // axi handshakes hold until taken
  property p_hold(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(
      s_axi_awvalid,
      s_axi_awready,
      1024'({
        s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst
      })
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb}
  ));
  a_ar_hold :
  assert property (p_hold(
      s_axi_arvalid,
      s_axi_arready,
      1024'({
        s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst
      })
  ));
  a_b_hold :
  assert property (p_hold(s_axi_bvalid, s_axi_bready, 1024'({s_axi_bid, s_axi_bresp})));
  a_alloc_hold :
  assert property (p_hold(
      hp_rr_alloc_valid, rr_hp_alloc_ready, 1024'({hp_rr_alloc, hp_rr_alloc_id})
  ));

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    a_rd_req_hold :
    assert property (p_hold(hp_qa_rd_valid[sc], hp_qa_rd_ready[sc], 1024'(hp_qa_rd_req[sc])));
    a_wr_req_hold :
    assert property (p_hold(hp_qa_wr_valid[sc], hp_qa_wr_ready[sc], 1024'(hp_qa_wr_req[sc])));

    // request fifos never overflow
    a_rd_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n) rd_push_valid[sc] |-> rd_push_ready[sc]);
    a_wr_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n) wr_push_valid[sc] |-> wr_push_ready[sc]);

    // a slot is taken only while free, and read or released only while taken
    a_slot_take_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_push_valid[sc] |-> wbuf_free[sc][wr_push_slot[sc]]);
    a_slot_read_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        sc_hp_wbuf_rd[sc].valid && (sc_hp_wbuf_rd[sc].port == PORT_W'(PORT_ID)) |->
        !wbuf_free[sc][sc_hp_wbuf_rd[sc].slot]);
    a_slot_release_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        sc_hp_wbuf_rel[sc].valid && (sc_hp_wbuf_rel[sc].port == PORT_W'(PORT_ID)) |->
        !wbuf_free[sc][sc_hp_wbuf_rel[sc].slot]);

    a_rd_req_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        hp_qa_rd_valid[sc] |-> !hp_qa_rd_req[sc].is_write);
    a_wr_req_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        hp_qa_wr_valid[sc] |-> hp_qa_wr_req[sc].is_write);
  end

  a_alloc_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      hp_rr_alloc_valid |-> (hp_rr_alloc.beats != '0) &&
      !(hp_rr_alloc.beats[BEAT_CNT_W-1] && (hp_rr_alloc.beats[BEAT_CNT_W-2:0] != '0)));

  // no ready while the port is in reset; simulation applies an asynchronous
  // reset held from time zero only at the first clock edge, so that edge is skipped
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);

  // write-buffer slots: a request never hands out a slot that is still held,
  // and a read of a held slot returns the strobes and strobed bytes of the
  // line gathered from W for it
  logic [NUM_SC-1:0][WBUF_DEPTH-1:0] held_q;
  logic [LINE_W-1:0] gather_data_q;
  logic [LINE_STRB_W-1:0] gather_strb_q;
  logic gather_open_q;
  logic [LINE_W-1:0] gather_data;
  logic [LINE_STRB_W-1:0] gather_strb;
  logic [LINE_W-1:0] slot_data_q[NUM_SC][WBUF_DEPTH];
  logic [LINE_STRB_W-1:0] slot_strb_q[NUM_SC][WBUF_DEPTH];
  logic [NUM_SC-1:0][1:0] check_q;
  logic [LINE_W-1:0] expect_data_q[NUM_SC][2];
  logic [LINE_STRB_W-1:0] expect_strb_q[NUM_SC][2];
  logic [NUM_SC-1:0] rd_mine;
  logic [NUM_SC-1:0] rel_mine;
  logic [NUM_SC-1:0] req_pop;
  logic w_fire;

  assign w_fire = s_axi_wvalid && s_axi_wready;

  always_comb begin
    gather_strb = (gather_open_q ? gather_strb_q : '0) | s_axi_wstrb;
    for (int b = 0; b < LINE_STRB_W; b++) begin
      gather_data[8*b+:8] = s_axi_wstrb[b] ? s_axi_wdata[8*b+:8] : gather_data_q[8*b+:8];
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      rd_mine[sc] = sc_hp_wbuf_rd[sc].valid && sc_hp_wbuf_rd[sc].port == PORT_W'(PORT_ID);
      rel_mine[sc] = sc_hp_wbuf_rel[sc].valid && sc_hp_wbuf_rel[sc].port == PORT_W'(PORT_ID);
      req_pop[sc] = hp_qa_wr_valid[sc] && hp_qa_wr_ready[sc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      gather_open_q <= 1'b0;
      check_q <= '0;
    end else begin
      if (w_fire) begin
        gather_open_q <= !qs_host_port.u_wbuf.line_valid;
        gather_data_q <= gather_data;
        gather_strb_q <= gather_strb;
      end
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (wr_push_valid[sc]) begin
          slot_data_q[sc][wr_push_slot[sc]] <= gather_data;
          slot_strb_q[sc][wr_push_slot[sc]] <= gather_strb;
        end
        if (req_pop[sc]) held_q[sc][hp_qa_wr_req[sc].slot] <= 1'b1;
        if (rel_mine[sc]) held_q[sc][sc_hp_wbuf_rel[sc].slot] <= 1'b0;
        check_q[sc] <= {check_q[sc][0], rd_mine[sc] && held_q[sc][sc_hp_wbuf_rd[sc].slot]};
        expect_data_q[sc][0] <= slot_data_q[sc][sc_hp_wbuf_rd[sc].slot];
        expect_strb_q[sc][0] <= slot_strb_q[sc][sc_hp_wbuf_rd[sc].slot];
        expect_data_q[sc][1] <= expect_data_q[sc][0];
        expect_strb_q[sc][1] <= expect_strb_q[sc][0];
      end
    end
  end

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_slot_data
    logic [LINE_W-1:0] seen_mask;

    always_comb begin
      for (int b = 0; b < LINE_STRB_W; b++) seen_mask[8*b+:8] = {8{expect_strb_q[sc][1][b]}};
    end

    a_slot_not_held :
    assert property (@(posedge clk) disable iff (!rst_n) req_pop[sc] |-> !held_q[sc][hp_qa_wr_req[sc].slot])
    else $error("write request hands out slot %0d while it is held", hp_qa_wr_req[sc].slot);
    a_slot_read_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_q[sc][1] |-> qs_host_port.hp_sc_wbuf_data[sc].strb == expect_strb_q[sc][1] &&
        (qs_host_port.hp_sc_wbuf_data[sc].data & seen_mask) == (expect_data_q[sc][1] & seen_mask))
    else $error("write-buffer read returned other data than the line stored in its slot");
  end

  // verilator lint_on SYNCASYNCNET

endmodule
