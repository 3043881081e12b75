module qs_host_bresp
  import qs_pkg::*;
  import qs_host_pkg::*;
#(
    parameter int unsigned ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    // burst accepted on aw
    input  logic                alloc_valid,
    output logic                alloc_ready,
    input  logic [    ID_W-1:0] alloc_id,
    output logic [HP_TAG_W-1:0] alloc_tag,

    // line written into a buffer, or dropped as decerr
    input logic                line_valid,
    input logic [HP_TAG_W-1:0] line_tag,
    input logic                line_decerr,
    input logic                line_last,

    // line requests taken by admission
    input logic [NUM_SC-1:0]               pop_valid,
    input logic [NUM_SC-1:0][HP_TAG_W-1:0] pop_tag,

    // axi write response
    output logic            s_axi_bvalid,
    input  logic            s_axi_bready,
    output logic [ID_W-1:0] s_axi_bid,
    output logic [     1:0] s_axi_bresp,

    output logic empty
);

  localparam int unsigned COUNT_W = HP_TAG_W + 1;

  logic [HP_TAG_DEPTH-1:0][ID_W-1:0] id_q;
  logic [HP_TAG_DEPTH-1:0][HP_PEND_W-1:0] pending_q;
  logic [HP_TAG_DEPTH-1:0] issued_q;
  logic [HP_TAG_DEPTH-1:0] decerr_q;
  logic [HP_TAG_W-1:0] head_q;
  logic [HP_TAG_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;

  logic alloc_fire;
  logic head_done;
  logic b_load;
  logic b_valid_q;
  logic [ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;

  assign alloc_ready = (count_q != COUNT_W'(HP_TAG_DEPTH));
  assign alloc_fire  = alloc_valid && alloc_ready;
  assign alloc_tag   = tail_q;

  // per-burst line accounting
  for (genvar t = 0; t < HP_TAG_DEPTH; t++) begin : g_tag
    logic start;
    logic line_hit;
    logic inc;
    logic [HP_PEND_W-1:0] dec;

    assign start = alloc_fire && (tail_q == HP_TAG_W'(unsigned'(t)));
    assign line_hit = line_valid && (line_tag == HP_TAG_W'(unsigned'(t)));
    assign inc = line_hit && !line_decerr;

    always_comb begin
      dec = '0;
      for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
        dec = dec + HP_PEND_W'(pop_valid[sc] && (pop_tag[sc] == HP_TAG_W'(unsigned'(t))));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[t] <= '0;
        issued_q[t]  <= 1'b0;
        decerr_q[t]  <= 1'b0;
      end else if (start) begin
        pending_q[t] <= '0;
        issued_q[t]  <= 1'b0;
        decerr_q[t]  <= 1'b0;
      end else begin
        if (inc || (dec != '0)) pending_q[t] <= pending_q[t] + HP_PEND_W'(inc) - dec;
        if (line_hit && line_last) issued_q[t] <= 1'b1;
        if (line_hit && line_decerr) decerr_q[t] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (start) id_q[t] <= alloc_id;
    end
  end

  // responses in aw order
  assign head_done = (count_q != '0) && issued_q[head_q] && (pending_q[head_q] == '0);
  assign b_load = head_done && (!b_valid_q || s_axi_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (alloc_fire) tail_q <= tail_q + 1'b1;
      if (b_load) head_q <= head_q + 1'b1;
      if (alloc_fire != b_load) count_q <= alloc_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_load || s_axi_bready) begin
      b_valid_q <= b_load;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_id_q   <= id_q[head_q];
      b_resp_q <= decerr_q[head_q] ? AXI_RESP_DECERR : AXI_RESP_OKAY;
    end
  end

  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bid = b_id_q;
  assign s_axi_bresp = b_resp_q;
  assign empty = (count_q == '0) && !b_valid_q;

endmodule
