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

  // verilator lint_on SYNCASYNCNET

endmodule
