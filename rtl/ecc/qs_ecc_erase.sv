module qs_ecc_erase
  import qs_pkg::*;
  import qs_ecc_pkg::*;
  import qs_ecc_tables_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input qs_ecc_mode_e                 ecc_mode,
    input qs_mark_t     [NUM_RANKS-1:0] ras_sc_mark,

    // line from the phy interface with its syndrome
    input logic                     in_valid,
    input qs_rd_tag_t               in_tag,
    input logic       [   CW_W-1:0] in_burst,
    input logic       [CHECK_W-1:0] in_syndrome,

    // line toward the verdict stage, straight from the input while no mark is set
    output logic                           out_valid,
    output qs_rd_tag_t                     out_tag,
    output logic       [         CW_W-1:0] out_burst,
    output logic       [       LINE_W-1:0] out_line,
    output logic       [      CHECK_W-1:0] out_syndrome,
    output qs_mark_t                       out_mark,
    output logic                           out_erase_ok,
    output logic                           out_erase_poison,
    output logic       [DEV_SYM_CNT_W-1:0] out_erase_syms,

    output logic busy
);

  localparam int unsigned HALF_W = CHECK_W / 2;
  localparam int unsigned DEV_CW_W = SYM_W * SYMS_PER_DEV;

  // table rows by device number, zero past the last device
  function automatic logic [CHECK_W-1:0] scale_row(logic [DEV_W-1:0] dev);
    scale_row = '0;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      if (dev == DEV_W'(d)) scale_row = ECC_ERASE_SCALE[d];
    end
  endfunction

  function automatic logic [HALF_W-1:0] poison_row(logic [DEV_W-1:0] dev);
    poison_row = '0;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      if (dev == DEV_W'(d)) poison_row = ECC_ERASE_POISON_RES[d];
    end
  endfunction

  logic any_mark;
  logic long_path;
  qs_mark_t in_mark;

  logic e1_valid_q;
  qs_rd_tag_t e1_tag_q;
  logic [CW_W-1:0] e1_burst_q;
  logic [CHECK_W-1:0] e1_syndrome_q;
  qs_mark_t e1_mark_q;
  logic [CHECK_W-1:0] e1_scale;
  logic [CHECK_W-1:0] e1_scaled;

  logic e2_valid_q;
  qs_rd_tag_t e2_tag_q;
  logic [CW_W-1:0] e2_burst_q;
  logic [CHECK_W-1:0] e2_syndrome_q;
  logic [CHECK_W-1:0] e2_scaled_q;
  qs_mark_t e2_mark_q;
  logic [DEV_CW_W-1:0] e2_value;
  logic [HALF_W-1:0] e2_residual;
  logic [CW_W-1:0] e2_error_cw;
  logic [CW_W-1:0] e2_fixed_burst;
  logic e2_apply;
  logic [DEV_SYM_CNT_W-1:0] e2_syms;

  // mark of the line's rank, sampled in its arrival cycle
  always_comb begin
    any_mark = 1'b0;
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      if (ras_sc_mark[r].valid && ras_sc_mark[r].dev < DEV_W'(NUM_DEV)) any_mark = 1'b1;
    end
    in_mark = ras_sc_mark[in_tag.addr.rank];
    in_mark.valid = in_mark.valid && (in_mark.dev < DEV_W'(NUM_DEV));
  end

  // a line takes the short path only when no line is left in the two stages, so a
  // cleared mark returns to zero added latency at the first gap of two cycles
  assign long_path = any_mark || e1_valid_q || e2_valid_q;

  // stage e1: scale the syndromes onto the powers of device 9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= in_valid && long_path;
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && long_path) begin
      e1_tag_q <= in_tag;
      e1_burst_q <= in_burst;
      e1_syndrome_q <= in_syndrome;
      e1_mark_q <= in_mark;
    end
  end

  always_comb begin
    e1_scale = scale_row(e1_mark_q.dev);
    for (int unsigned k = 0; k < CHECK_SYMS; k++) begin
      e1_scaled[SYM_W*k+:SYM_W] =
          qs_gf_mul(e1_syndrome_q[SYM_W*k+:SYM_W], e1_scale[SYM_W*k+:SYM_W]);
    end
  end

  // stage e2: erased symbols and the residual syndrome
  always_ff @(posedge clk) begin
    if (e1_valid_q) begin
      e2_tag_q <= e1_tag_q;
      e2_burst_q <= e1_burst_q;
      e2_syndrome_q <= e1_syndrome_q;
      e2_scaled_q <= e1_scaled;
      e2_mark_q <= e1_mark_q;
    end
  end

  for (genvar row = 0; row < DEV_CW_W; row++) begin : g_value
    assign e2_value[row] = ^(e2_scaled_q[HALF_W-1:0] & ECC_ERASE_VALUE_MASK[row]);
    assign e2_residual[row] = e2_scaled_q[HALF_W+row]
        ^ (^(e2_scaled_q[HALF_W-1:0] & ECC_ERASE_IMPLIED_MASK[row]));
  end

  assign e2_apply = e2_mark_q.valid && (ecc_mode == ECC_CORRECT);

  always_comb begin
    e2_error_cw = '0;
    e2_syms = '0;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      if (e2_apply && e2_mark_q.dev == DEV_W'(d)) e2_error_cw[DEV_CW_W*d+:DEV_CW_W] = e2_value;
    end
    for (int unsigned j = 0; j < SYMS_PER_DEV; j++) begin
      if (e2_value[SYM_W*j+:SYM_W] != '0) e2_syms = e2_syms + 1'b1;
    end
    e2_fixed_burst = e2_burst_q ^ qs_ecc_cw_to_burst(e2_error_cw);
  end

  // output select
  always_comb begin
    if (e2_valid_q) begin
      out_valid = 1'b1;
      out_tag = e2_tag_q;
      out_burst = e2_burst_q;
      out_line = qs_ecc_burst_to_line(e2_fixed_burst);
      out_syndrome = e2_syndrome_q;
      out_mark = e2_mark_q;
      out_erase_ok = e2_apply && (e2_residual == '0);
      out_erase_poison = e2_apply && (e2_residual == poison_row(e2_mark_q.dev));
      out_erase_syms = e2_syms;
    end else begin
      out_valid = in_valid && !long_path;
      out_tag = in_tag;
      out_burst = in_burst;
      out_line = qs_ecc_burst_to_line(in_burst);
      out_syndrome = in_syndrome;
      out_mark = '0;
      out_erase_ok = 1'b0;
      out_erase_poison = 1'b0;
      out_erase_syms = '0;
    end
  end

  assign busy = e1_valid_q || e2_valid_q;

endmodule
