module qs_host_port
  import qs_pkg::*;
#(
    parameter int unsigned ID_W = 8,
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input qs_cfg_t cfg,

    // axi write address
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [      ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [           3:0] s_axi_awqos,

    // axi write data
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,

    // axi write response
    output logic            s_axi_bvalid,
    input  logic            s_axi_bready,
    output logic [ID_W-1:0] s_axi_bid,
    output logic [     1:0] s_axi_bresp,

    // axi read address
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [      ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           3:0] s_axi_arqos,

    // line requests to admission, one fifo pair per subchannel
    output logic         [NUM_SC-1:0] hp_qa_rd_valid,
    input  logic         [NUM_SC-1:0] hp_qa_rd_ready,
    output qs_line_req_t [NUM_SC-1:0] hp_qa_rd_req,
    output logic         [NUM_SC-1:0] hp_qa_wr_valid,
    input  logic         [NUM_SC-1:0] hp_qa_wr_ready,
    output qs_line_req_t [NUM_SC-1:0] hp_qa_wr_req,

    // reorder-buffer allocation
    output logic                          hp_rr_alloc_valid,
    input  logic                          rr_hp_alloc_ready,
    output qs_rd_alloc_t                  hp_rr_alloc,
    output logic         [      ID_W-1:0] hp_rr_alloc_id,
    input  logic         [ROB_SLOT_W-1:0] rr_hp_alloc_slot,

    // write buffers
    input  qs_wbuf_ref_t  [NUM_SC-1:0] sc_hp_wbuf_rd,
    input  qs_wbuf_ref_t  [NUM_SC-1:0] sc_hp_wbuf_rel,
    output qs_wbuf_data_t [NUM_SC-1:0] hp_sc_wbuf_data,

    // nothing held in this port
    output logic hp_reg_idle
);

  import qs_host_pkg::*;

  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic [BEAT_CNT_W-1:0] beats;
    logic                  last;
    qs_host_map_t          map;
  } rd_line_t;

  localparam int unsigned RD_LINE_W = $bits(rd_line_t);
  localparam int unsigned WDESC_W = $bits(qs_host_wdesc_t);
  localparam int unsigned REQ_W = $bits(qs_line_req_t);
  localparam int unsigned MAP_CNT_W = $clog2(HP_MAP_FIFO_DEPTH + 1);
  localparam int unsigned DESC_CNT_W = $clog2(HP_DESC_FIFO_DEPTH + 1);
  localparam int unsigned REQ_CNT_W = $clog2(HP_REQ_FIFO_DEPTH + 1);

  logic accept_en_q;

  // exclusives are served as normal accesses and the other attributes are ignored. the line
  // count comes from the burst length, so wlast is not looked at.
  // verilator lint_off UNUSEDSIGNAL
  logic ignored_inputs;
  assign ignored_inputs = ^{
    cfg,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_wlast,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos
  };
  // verilator lint_on UNUSEDSIGNAL

  logic ar_split_valid;
  logic ar_split_ready;
  qs_host_line_t ar_split_line;
  logic [ID_W-1:0] ar_split_id;
  qs_host_map_t ar_split_map;
  rd_line_t ar_line;
  logic rd_line_valid;
  rd_line_t rd_line;
  logic [MAP_CNT_W-1:0] rd_line_count;
  logic alloc_fire;
  logic [NUM_SC-1:0] rd_push_valid;
  logic [NUM_SC-1:0] rd_push_ready;
  logic [NUM_SC-1:0][REQ_CNT_W-1:0] rd_fifo_count;
  qs_line_req_t rd_new_req;

  logic aw_tag_ready;
  logic [HP_TAG_W-1:0] aw_tag;
  logic aw_split_ready;
  logic aw_split_valid;
  qs_host_line_t aw_split_line;
  logic [HP_TAG_W-1:0] aw_split_tag;
  qs_host_map_t aw_split_map;
  qs_host_wdesc_t aw_desc;
  logic wdesc_valid;
  logic wdesc_ready;
  qs_host_wdesc_t wdesc;
  logic [DESC_CNT_W-1:0] wdesc_count;
  logic line_valid;
  logic [HP_TAG_W-1:0] line_tag;
  logic line_decerr;
  logic line_last;
  logic [NUM_SC-1:0][HP_TAG_W-1:0] wr_pop_tag;
  logic bresp_empty;
  logic wbuf_empty;

  // readies stay low until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q <= 1'b0;
    end else if (!accept_en_q) begin
      accept_en_q <= 1'b1;
    end
  end

  // read bursts into lines
  qs_host_split #(
      .CTX_W(ID_W)
  ) u_ar_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .accept_en(accept_en_q),
      .axi_valid(s_axi_arvalid),
      .axi_ready(s_axi_arready),
      .axi_addr (s_axi_araddr),
      .axi_len  (s_axi_arlen),
      .axi_size (s_axi_arsize),
      .axi_burst(s_axi_arburst),
      .axi_ctx  (s_axi_arid),
      .out_valid(ar_split_valid),
      .out_ready(ar_split_ready),
      .out_line (ar_split_line),
      .out_ctx  (ar_split_id)
  );

  qs_host_amap u_ar_amap (
      .amap   (cfg.amap),
      .rank2  (cfg.rank2),
      .density(cfg.density),
      .line   (ar_split_line.line),
      .map    (ar_split_map)
  );

  assign ar_line.id = ar_split_id;
  assign ar_line.beats = ar_split_line.beats;
  assign ar_line.last = ar_split_line.last;
  assign ar_line.map = ar_split_map;

  qs_fifo #(
      .DEPTH(HP_MAP_FIFO_DEPTH),
      .WIDTH(RD_LINE_W)
  ) u_ar_line_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ar_split_valid),
      .push_ready(ar_split_ready),
      .push_data (ar_line),
      .pop_valid (rd_line_valid),
      .pop_ready (alloc_fire),
      .pop_data  (rd_line),
      .count     (rd_line_count)
  );

  // reorder-buffer slot, then the line request
  assign hp_rr_alloc_valid = rd_line_valid && (rd_line.map.decerr || rd_push_ready[rd_line.map.sc]);
  assign hp_rr_alloc.sc = rd_line.map.sc;
  assign hp_rr_alloc.beats = rd_line.beats;
  assign hp_rr_alloc.last = rd_line.last;
  assign hp_rr_alloc.decerr = rd_line.map.decerr;
  assign hp_rr_alloc_id = rd_line.id;
  assign alloc_fire = hp_rr_alloc_valid && rr_hp_alloc_ready;

  always_comb begin
    rd_new_req.is_write = 1'b0;
    rd_new_req.full = 1'b0;
    rd_new_req.urgent = 1'b0;
    rd_new_req.cls = CLS_NORMAL;
    rd_new_req.src = SRC_W'(PORT_ID);
    rd_new_req.slot = rr_hp_alloc_slot;
    rd_new_req.addr = rd_line.map.addr;
  end

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_rd_sc
    assign rd_push_valid[sc] = alloc_fire && !rd_line.map.decerr &&
        (rd_line.map.sc == 1'(unsigned'(sc)));

    qs_fifo #(
        .DEPTH(HP_REQ_FIFO_DEPTH),
        .WIDTH(REQ_W)
    ) u_req_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rd_push_valid[sc]),
        .push_ready(rd_push_ready[sc]),
        .push_data (rd_new_req),
        .pop_valid (hp_qa_rd_valid[sc]),
        .pop_ready (hp_qa_rd_ready[sc]),
        .pop_data  (hp_qa_rd_req[sc]),
        .count     (rd_fifo_count[sc])
    );
  end

  // write bursts into lines
  qs_host_bresp #(
      .ID_W(ID_W)
  ) u_bresp (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (s_axi_awvalid && s_axi_awready),
      .alloc_ready (aw_tag_ready),
      .alloc_id    (s_axi_awid),
      .alloc_tag   (aw_tag),
      .line_valid  (line_valid),
      .line_tag    (line_tag),
      .line_decerr (line_decerr),
      .line_last   (line_last),
      .pop_valid   (hp_qa_wr_valid & hp_qa_wr_ready),
      .pop_tag     (wr_pop_tag),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid   (s_axi_bid),
      .s_axi_bresp (s_axi_bresp),
      .empty       (bresp_empty)
  );

  qs_host_split #(
      .CTX_W(HP_TAG_W)
  ) u_aw_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .accept_en(accept_en_q && aw_tag_ready),
      .axi_valid(s_axi_awvalid),
      .axi_ready(s_axi_awready),
      .axi_addr (s_axi_awaddr),
      .axi_len  (s_axi_awlen),
      .axi_size (s_axi_awsize),
      .axi_burst(s_axi_awburst),
      .axi_ctx  (aw_tag),
      .out_valid(aw_split_valid),
      .out_ready(aw_split_ready),
      .out_line (aw_split_line),
      .out_ctx  (aw_split_tag)
  );

  qs_host_amap u_aw_amap (
      .amap   (cfg.amap),
      .rank2  (cfg.rank2),
      .density(cfg.density),
      .line   (aw_split_line.line),
      .map    (aw_split_map)
  );

  assign aw_desc.tag   = aw_split_tag;
  assign aw_desc.beats = aw_split_line.beats;
  assign aw_desc.last  = aw_split_line.last;
  assign aw_desc.map   = aw_split_map;

  qs_fifo #(
      .DEPTH(HP_DESC_FIFO_DEPTH),
      .WIDTH(WDESC_W)
  ) u_aw_line_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_split_valid),
      .push_ready(aw_split_ready),
      .push_data (aw_desc),
      .pop_valid (wdesc_valid),
      .pop_ready (wdesc_ready),
      .pop_data  (wdesc),
      .count     (wdesc_count)
  );

  // write data, buffers and write requests
  qs_host_wbuf #(
      .PORT_ID(PORT_ID)
  ) u_wbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept_en      (accept_en_q),
      .desc_valid     (wdesc_valid),
      .desc_ready     (wdesc_ready),
      .desc           (wdesc),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .line_valid     (line_valid),
      .line_tag       (line_tag),
      .line_decerr    (line_decerr),
      .line_last      (line_last),
      .hp_qa_wr_valid (hp_qa_wr_valid),
      .hp_qa_wr_ready (hp_qa_wr_ready),
      .hp_qa_wr_req   (hp_qa_wr_req),
      .hp_qa_wr_tag   (wr_pop_tag),
      .sc_hp_wbuf_rd  (sc_hp_wbuf_rd),
      .sc_hp_wbuf_rel (sc_hp_wbuf_rel),
      .hp_sc_wbuf_data(hp_sc_wbuf_data),
      .empty          (wbuf_empty)
  );

  // idle
  assign hp_reg_idle = !ar_split_valid && (rd_line_count == '0) &&
      (rd_fifo_count[0] == '0) && (rd_fifo_count[1] == '0) &&
      !aw_split_valid && (wdesc_count == '0) && bresp_empty && wbuf_empty;

endmodule
