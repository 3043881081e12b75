package qs_ecc_pkg;
  import qs_pkg::*;

  localparam int unsigned CW_SYMS = CW_W / SYM_W;
  localparam int unsigned CHECK_SYMS = CHECK_W / SYM_W;
  localparam int unsigned ECC_T = CHECK_SYMS / 2;
  localparam int unsigned ERASE_T = (CHECK_SYMS - SYMS_PER_DEV) / 2;
  localparam int unsigned LOC_TERMS = SYMS_PER_DEV + ERASE_T + 1;
  localparam int unsigned LEN_W = 5;
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned DQ_W = 32;
  localparam int unsigned GF_ORDER = 255;
  localparam logic [SYM_W-1:0] GF_POLY_LOW = 8'h1d;

  typedef logic [SYM_W-1:0] qs_sym_t;

  // burst wiring: codeword symbol 8d+j is symbol j of device d
  function automatic logic [CW_W-1:0] qs_ecc_burst_to_cw(logic [CW_W-1:0] burst);
    logic [CW_W-1:0] cw;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      for (int unsigned j = 0; j < SYMS_PER_DEV; j++) begin
        int unsigned sym;
        sym = SYMS_PER_DEV * d + j;
        cw[SYM_W*sym+:NIBBLE_W] = burst[BEAT_W*(2*j)+NIBBLE_W*d+:NIBBLE_W];
        cw[SYM_W*sym+NIBBLE_W+:NIBBLE_W] = burst[BEAT_W*(2*j+1)+NIBBLE_W*d+:NIBBLE_W];
      end
    end
    return cw;
  endfunction

  function automatic logic [CW_W-1:0] qs_ecc_cw_to_burst(logic [CW_W-1:0] cw);
    logic [CW_W-1:0] burst;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      for (int unsigned j = 0; j < SYMS_PER_DEV; j++) begin
        int unsigned sym;
        sym = SYMS_PER_DEV * d + j;
        burst[BEAT_W*(2*j)+NIBBLE_W*d+:NIBBLE_W] = cw[SYM_W*sym+:NIBBLE_W];
        burst[BEAT_W*(2*j+1)+NIBBLE_W*d+:NIBBLE_W] = cw[SYM_W*sym+NIBBLE_W+:NIBBLE_W];
      end
    end
    return burst;
  endfunction

  // line byte 4b+k travels on dq[8k+7:8k] in beat b
  function automatic logic [LINE_W-1:0] qs_ecc_burst_to_line(logic [CW_W-1:0] burst);
    logic [LINE_W-1:0] line;
    for (int unsigned b = 0; b < BURST_BEATS; b++) begin
      line[DQ_W*b+:DQ_W] = burst[BEAT_W*b+:DQ_W];
    end
    return line;
  endfunction

  // message symbols of a line, in codeword order
  function automatic logic [LINE_W-1:0] qs_ecc_line_to_msg(logic [LINE_W-1:0] line);
    logic [LINE_W-1:0] msg;
    for (int unsigned d = 0; d < NUM_DEV - 2; d++) begin
      for (int unsigned j = 0; j < SYMS_PER_DEV; j++) begin
        msg[SYM_W*(SYMS_PER_DEV*d+j)+:NIBBLE_W] = line[DQ_W*(2*j)+NIBBLE_W*d+:NIBBLE_W];
        msg[SYM_W*(SYMS_PER_DEV*d+j)+NIBBLE_W+:NIBBLE_W] = line[DQ_W*(2*j+1)+NIBBLE_W*d+:NIBBLE_W];
      end
    end
    return msg;
  endfunction

  function automatic qs_sym_t qs_gf_mul(qs_sym_t a, qs_sym_t b);
    qs_sym_t product;
    product = '0;
    for (int unsigned i = 0; i < SYM_W; i++) begin
      product = {product[SYM_W-2:0], 1'b0} ^ (product[SYM_W-1] ? GF_POLY_LOW : '0);
      if (b[SYM_W-1-i]) product = product ^ a;
    end
    return product;
  endfunction

endpackage
