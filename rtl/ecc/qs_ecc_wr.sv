module qs_ecc_wr
  import qs_pkg::*;
  import qs_ecc_pkg::*;
  import qs_ecc_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     cq_ecc_wr_tag_valid,
    input  qs_wr_tag_t               cq_ecc_wr_tag,
    output qs_wbuf_ref_t             ecc_wbuf_rd,
    input  qs_wbuf_data_t            hp_ecc_wbuf_data,
    output logic                     ecc_phy_wr_valid,
    output logic          [CW_W-1:0] ecc_phy_wr_burst,

    // merge-buffer fill from the read side
    input logic                   merge_wr_en,
    input logic [MERGE_IDX_W-1:0] merge_wr_slot,
    input logic [     LINE_W-1:0] merge_wr_line,
    input logic                   merge_wr_poison,

    output logic idle
);

  typedef struct packed {
    logic                   from_host;
    logic                   use_merge;
    logic [MERGE_IDX_W-1:0] merge_slot;
  } wr_ctl_t;

  logic wr_valid_s1_q;
  logic wr_valid_s2_q;
  logic wr_valid_s3_q;
  wr_ctl_t wr_ctl_s1_q;
  logic [WBUF_SLOT_W-1:0] wbuf_slot_s1_q;
  logic [PORT_W-1:0] port_s1_q;
  wr_ctl_t wr_ctl_s0;
  wr_ctl_t wr_ctl_s2_q;
  logic from_host_s3_q;
  logic use_merge_s3_q;
  logic poison_s3_q;
  logic [MERGE_DEPTH-1:0] merge_poison_q;
  logic [LINE_W-1:0] merge_old_s3;
  logic [LINE_W-1:0] merged_s3;
  logic [LINE_STRB_W-1:0] new_bytes_s3;
  qs_wbuf_data_t host_s3;
  logic [CHECK_W-1:0] check_s3;
  logic [CHECK_W-1:0] check_out_s3;
  logic phy_valid_s4_q;
  logic [CW_W-1:0] phy_burst_s4_q;

  // the write datapath needs neither the queue index nor the address of the tag
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WQ_IDX_W-1:0] unused_wq_idx;
  qs_dram_addr_t unused_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_wq_idx = cq_ecc_wr_tag.wq_idx;
  assign unused_addr = cq_ecc_wr_tag.addr;

  // a full write ignores the merge buffer
  assign wr_ctl_s0.from_host = cq_ecc_wr_tag.from_host;
  assign wr_ctl_s0.use_merge = cq_ecc_wr_tag.rmw && !cq_ecc_wr_tag.full;
  assign wr_ctl_s0.merge_slot = cq_ecc_wr_tag.merge_slot;

  // tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1_q  <= 1'b0;
      wr_valid_s2_q  <= 1'b0;
      wr_valid_s3_q  <= 1'b0;
      phy_valid_s4_q <= 1'b0;
    end else begin
      wr_valid_s1_q  <= cq_ecc_wr_tag_valid;
      wr_valid_s2_q  <= wr_valid_s1_q;
      wr_valid_s3_q  <= wr_valid_s2_q;
      phy_valid_s4_q <= wr_valid_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cq_ecc_wr_tag_valid) begin
      wr_ctl_s1_q <= wr_ctl_s0;
      wbuf_slot_s1_q <= cq_ecc_wr_tag.wbuf_slot;
      port_s1_q <= cq_ecc_wr_tag.port;
    end
    if (wr_valid_s1_q) wr_ctl_s2_q <= wr_ctl_s1_q;
    if (wr_valid_s2_q) begin
      from_host_s3_q <= wr_ctl_s2_q.from_host;
      use_merge_s3_q <= wr_ctl_s2_q.use_merge;
      poison_s3_q <= wr_ctl_s2_q.use_merge && merge_poison_q[wr_ctl_s2_q.merge_slot];
    end
  end

  // write-buffer fetch, data returns two cycles later
  assign ecc_wbuf_rd.valid = wr_valid_s1_q && wr_ctl_s1_q.from_host;
  assign ecc_wbuf_rd.port  = port_s1_q;
  assign ecc_wbuf_rd.slot  = wbuf_slot_s1_q;


  // merge buffer and its poison flags
  qs_ram_1r1w #(
      .DEPTH(MERGE_DEPTH),
      .WIDTH(LINE_W)
  ) u_merge_ram (
      .clk    (clk),
      .wr_en  (merge_wr_en),
      .wr_addr(merge_wr_slot),
      .wr_data(merge_wr_line),
      .rd_en  (wr_valid_s2_q && wr_ctl_s2_q.use_merge),
      .rd_addr(wr_ctl_s2_q.merge_slot),
      .rd_data(merge_old_s3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_poison_q <= '0;
    else if (merge_wr_en) merge_poison_q[merge_wr_slot] <= merge_wr_poison;
  end

  // merge by strobe
  assign host_s3 = hp_ecc_wbuf_data;

  always_comb begin
    if (!use_merge_s3_q) new_bytes_s3 = '1;
    else if (from_host_s3_q) new_bytes_s3 = host_s3.strb;
    else new_bytes_s3 = '0;
    for (int unsigned b = 0; b < LINE_STRB_W; b++) begin
      merged_s3[8*b+:8] = new_bytes_s3[b] ? host_s3.data[8*b+:8] : merge_old_s3[8*b+:8];
    end
  end

  // encode and poison
  qs_ecc_enc u_enc (
      .line (merged_s3),
      .check(check_s3)
  );

  assign check_out_s3 = check_s3 ^ (poison_s3_q ? ECC_POISON_CHECK : '0);

  always_ff @(posedge clk) begin
    if (wr_valid_s3_q) begin
      phy_burst_s4_q <= qs_ecc_cw_to_burst({check_out_s3, qs_ecc_line_to_msg(merged_s3)});
    end
  end

  assign ecc_phy_wr_valid = phy_valid_s4_q;
  assign ecc_phy_wr_burst = phy_burst_s4_q;
  assign idle = !(wr_valid_s1_q || wr_valid_s2_q || wr_valid_s3_q || phy_valid_s4_q);

endmodule
