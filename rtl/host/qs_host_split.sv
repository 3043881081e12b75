module qs_host_split
  import qs_pkg::*;
  import qs_host_pkg::*;
#(
    parameter int unsigned CTX_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic accept_en,

    // burst in
    input  logic                  axi_valid,
    output logic                  axi_ready,
    input  logic [AXI_ADDR_W-1:0] axi_addr,
    input  logic [ AXI_LEN_W-1:0] axi_len,
    input  logic [           2:0] axi_size,
    input  logic [           1:0] axi_burst,
    input  logic [     CTX_W-1:0] axi_ctx,

    // lines out
    output logic                      out_valid,
    input  logic                      out_ready,
    output qs_host_line_t             out_line,
    output logic          [CTX_W-1:0] out_ctx
);

  localparam int unsigned SPAN_W = LINE_OFFSET_W + 1;
  localparam int unsigned WRAP_LINES_W = 4;
  localparam int unsigned LOG_W = 4;
  localparam logic [SPAN_W-1:0] LINE_BYTES = SPAN_W'(AXI_STRB_W);
  localparam logic [AXI_LEN_W-1:0] LEN_2 = AXI_LEN_W'(1);
  localparam logic [AXI_LEN_W-1:0] LEN_4 = AXI_LEN_W'(3);
  localparam logic [AXI_LEN_W-1:0] LEN_8 = AXI_LEN_W'(7);
  localparam logic [AXI_LEN_W-1:0] LEN_16 = AXI_LEN_W'(15);

  logic busy_q;
  logic whole_q;
  logic wrap_q;
  logic [WRAP_LINES_W-1:0] wrap_mask_q;
  logic [LINE_ADDR_W-1:0] line_q;
  logic [LINE_OFFSET_W-1:0] offset_q;
  logic [BEAT_CNT_W-1:0] remain_q;
  logic [2:0] size_q;
  logic [CTX_W-1:0] ctx_q;

  logic burst_fire;
  logic line_fire;
  logic line_last;
  logic [SPAN_W-1:0] line_fit;
  logic [BEAT_CNT_W-1:0] line_beats;
  logic [LINE_ADDR_W-1:0] line_inc;
  logic [LINE_ADDR_W-1:0] wrap_mask_ext;
  logic [LINE_ADDR_W-1:0] line_next;

  logic [LOG_W-1:0] len_log;
  logic len_wrap_ok;
  logic [LOG_W-1:0] region_log;
  logic burst_fixed;
  logic burst_wrap;
  logic burst_whole;
  logic [WRAP_LINES_W-1:0] burst_wrap_mask;
  logic [LINE_OFFSET_W-1:0] burst_offset;
  logic [2:0] burst_size;

  // current line
  assign line_fit = LINE_BYTES - SPAN_W'(offset_q);
  assign line_last = whole_q || (remain_q <= BEAT_CNT_W'(line_fit >> size_q));
  assign line_beats = line_last ? remain_q : BEAT_CNT_W'(line_fit >> size_q);

  assign out_valid = busy_q;
  assign out_line.line = line_q;
  assign out_line.beats = line_beats;
  assign out_line.last = line_last;
  assign out_ctx = ctx_q;

  assign line_fire = out_valid && out_ready;
  assign axi_ready = accept_en && (!busy_q || (line_fire && line_last));
  assign burst_fire = axi_valid && axi_ready;

  // next line, wrapping inside the wrap region
  assign line_inc = line_q + 1'b1;
  assign wrap_mask_ext = wrap_q ? LINE_ADDR_W'(wrap_mask_q) : '1;
  assign line_next = (line_q & ~wrap_mask_ext) | (line_inc & wrap_mask_ext);

  // burst shape
  always_comb begin
    len_wrap_ok = 1'b1;
    case (axi_len)
      LEN_2:  len_log = LOG_W'(1);
      LEN_4:  len_log = LOG_W'(2);
      LEN_8:  len_log = LOG_W'(3);
      LEN_16: len_log = LOG_W'(4);
      default: begin
        len_log = '0;
        len_wrap_ok = 1'b0;
      end
    endcase
  end

  // size 7 does not fit the bus and is taken as 6, so a line never holds zero beats
  assign burst_size = (axi_size > 3'(LINE_OFFSET_W)) ? 3'(LINE_OFFSET_W) : axi_size;

  // a wrap burst with an illegal length is treated as incr, like the reserved burst type
  assign burst_fixed = (axi_burst == AXI_BURST_FIXED);
  assign burst_wrap = (axi_burst == AXI_BURST_WRAP) && len_wrap_ok;
  assign region_log = LOG_W'(burst_size) + len_log;
  assign burst_whole = burst_fixed || (burst_wrap && (region_log <= LOG_W'(LINE_OFFSET_W)));
  assign burst_wrap_mask = {WRAP_LINES_W{1'b1}} >>
      (LOG_W'(LINE_OFFSET_W + WRAP_LINES_W) - region_log);
  assign burst_offset = axi_addr[LINE_OFFSET_W-1:0] & ({LINE_OFFSET_W{1'b1}} << burst_size);

  // burst state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (burst_fire || line_fire) begin
      busy_q <= burst_fire || !line_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_q <= 1'b0;
      wrap_q <= 1'b0;
      wrap_mask_q <= '0;
      line_q <= '0;
      offset_q <= '0;
      remain_q <= '0;
      size_q <= '0;
      ctx_q <= '0;
    end else if (burst_fire) begin
      whole_q <= burst_whole;
      wrap_q <= burst_wrap && !burst_whole;
      wrap_mask_q <= burst_wrap_mask;
      line_q <= axi_addr[AXI_ADDR_W-1:LINE_OFFSET_W];
      offset_q <= burst_offset;
      remain_q <= BEAT_CNT_W'(axi_len) + 1'b1;
      size_q <= burst_size;
      ctx_q <= axi_ctx;
    end else if (line_fire) begin
      line_q   <= line_next;
      offset_q <= '0;
      remain_q <= remain_q - line_beats;
    end
  end

endmodule
