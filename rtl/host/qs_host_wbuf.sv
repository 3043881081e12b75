module qs_host_wbuf
  import qs_pkg::*;
  import qs_host_pkg::*;
#(
    parameter int unsigned PORT_ID   = 0,
    parameter int unsigned REQ_DEPTH = HP_REQ_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic accept_en,

    // write lines in aw order
    input  logic           desc_valid,
    output logic           desc_ready,
    input  qs_host_wdesc_t desc,

    // axi write data
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,

    // line complete, to the response tracker
    output logic                line_valid,
    output logic [HP_TAG_W-1:0] line_tag,
    output logic                line_decerr,
    output logic                line_last,

    // line requests to admission
    output logic         [NUM_SC-1:0]               hp_qa_wr_valid,
    input  logic         [NUM_SC-1:0]               hp_qa_wr_ready,
    output qs_line_req_t [NUM_SC-1:0]               hp_qa_wr_req,
    output logic         [NUM_SC-1:0][HP_TAG_W-1:0] hp_qa_wr_tag,

    // buffer reads and releases from the subchannels
    input  qs_wbuf_ref_t  [NUM_SC-1:0] sc_hp_wbuf_rd,
    input  qs_wbuf_ref_t  [NUM_SC-1:0] sc_hp_wbuf_rel,
    output qs_wbuf_data_t [NUM_SC-1:0] hp_sc_wbuf_data,

    output logic empty
);

  localparam int unsigned WORD_W = LINE_STRB_W + LINE_W;
  localparam int unsigned WREQ_W = $bits(qs_host_wreq_t);
  localparam int unsigned FIFO_CNT_W = $clog2(REQ_DEPTH + 1);

  logic [BEAT_CNT_W-1:0] beat_q;
  logic [LINE_W-1:0] stage_data_q;
  logic [LINE_STRB_W-1:0] stage_strb_q;
  logic [LINE_W-1:0] merged_data;
  logic [LINE_STRB_W-1:0] merged_strb;

  logic w_fire;
  logic line_end;
  logic line_store;
  logic [NUM_SC-1:0] slot_avail;
  logic [NUM_SC-1:0] fifo_push_ready;
  logic [NUM_SC-1:0] fifo_empty;
  logic [NUM_SC-1:0] slots_all_free;
  logic [NUM_SC-1:0][WBUF_SLOT_W-1:0] free_slot;
  logic [NUM_SC-1:0][WBUF_DEPTH-1:0] free_map;
  logic [NUM_SC-1:0] slot_store;
  qs_host_wreq_t new_req;

  // data beats
  assign s_axi_wready = accept_en && desc_valid &&
      (desc.map.decerr || (slot_avail[desc.map.sc] && fifo_push_ready[desc.map.sc]));
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign line_end = ((beat_q + 1'b1) == desc.beats);
  assign line_store = w_fire && line_end && !desc.map.decerr;
  assign desc_ready = w_fire && line_end;

  // later beats overwrite earlier bytes
  always_comb begin
    merged_strb = ((beat_q == '0) ? '0 : stage_strb_q) | s_axi_wstrb;
    for (int unsigned b = 0; b < LINE_STRB_W; b++) begin
      merged_data[8*b+:8] = s_axi_wstrb[b] ? s_axi_wdata[8*b+:8] : stage_data_q[8*b+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= line_end ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire && !line_end) begin
      stage_data_q <= merged_data;
      stage_strb_q <= merged_strb;
    end
  end

  assign line_valid = w_fire && line_end;
  assign line_tag = desc.tag;
  assign line_decerr = desc.map.decerr;
  assign line_last = desc.last;

  // line request
  always_comb begin
    new_req.tag = desc.tag;
    new_req.req.is_write = 1'b1;
    new_req.req.full = &merged_strb;
    new_req.req.urgent = 1'b0;
    new_req.req.cls = CLS_NORMAL;
    new_req.req.src = SRC_W'(PORT_ID);
    new_req.req.slot = free_slot[desc.map.sc];
    new_req.req.addr = desc.map.addr;
  end

  // one buffer, free list and request fifo per subchannel
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    logic [WBUF_DEPTH-1:0] free_q;
    logic [WBUF_DEPTH-1:0] free_take;
    logic [WBUF_DEPTH-1:0] free_give;
    logic store;
    logic rd_hit;
    logic rd_hit_q;
    logic [WORD_W-1:0] rd_word;
    logic [FIFO_CNT_W-1:0] fifo_count;
    qs_host_wreq_t fifo_head;

    assign store = line_store && (desc.map.sc == 1'(unsigned'(sc)));
    assign slot_store[sc] = store;
    assign free_map[sc] = free_q;

    // lowest free slot
    always_comb begin
      free_slot[sc] = '0;
      for (int s = WBUF_DEPTH - 1; s >= 0; s--) begin
        if (free_q[s]) free_slot[sc] = WBUF_SLOT_W'(unsigned'(s));
      end
    end

    assign slot_avail[sc] = |free_q;
    assign slots_all_free[sc] = &free_q;
    assign free_take = store ? (WBUF_DEPTH'(1) << free_slot[sc]) : '0;
    assign free_give = (sc_hp_wbuf_rel[sc].valid && (sc_hp_wbuf_rel[sc].port == PORT_W'(PORT_ID))) ?
        (WBUF_DEPTH'(1) << sc_hp_wbuf_rel[sc].slot) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q <= '1;
      end else if (store || (free_give != '0)) begin
        free_q <= (free_q & ~free_take) | free_give;
      end
    end

    qs_ram_1r1w #(
        .DEPTH(WBUF_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (store),
        .wr_addr(free_slot[sc]),
        .wr_data({merged_strb, merged_data}),
        .rd_en  (rd_hit),
        .rd_addr(sc_hp_wbuf_rd[sc].slot),
        .rd_data(rd_word)
    );

    // read port, ram read plus one output register
    assign rd_hit = sc_hp_wbuf_rd[sc].valid && (sc_hp_wbuf_rd[sc].port == PORT_W'(PORT_ID));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_hit_q <= 1'b0;
      end else begin
        rd_hit_q <= rd_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_hit_q) hp_sc_wbuf_data[sc] <= rd_word;
    end

    qs_fifo #(
        .DEPTH(REQ_DEPTH),
        .WIDTH(WREQ_W)
    ) u_req_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(store),
        .push_ready(fifo_push_ready[sc]),
        .push_data (new_req),
        .pop_valid (hp_qa_wr_valid[sc]),
        .pop_ready (hp_qa_wr_ready[sc]),
        .pop_data  (fifo_head),
        .count     (fifo_count)
    );

    assign hp_qa_wr_req[sc] = fifo_head.req;
    assign hp_qa_wr_tag[sc] = fifo_head.tag;
    assign fifo_empty[sc]   = (fifo_count == '0);
  end

  assign empty = (beat_q == '0) && (&fifo_empty) && (&slots_all_free);

endmodule
