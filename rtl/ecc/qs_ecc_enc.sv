module qs_ecc_enc
  import qs_pkg::*;
  import qs_ecc_pkg::*;
  import qs_ecc_tables_pkg::*;
(
    input  logic [ LINE_W-1:0] line,
    output logic [CHECK_W-1:0] check
);

  logic [LINE_W-1:0] msg;

  assign msg = qs_ecc_line_to_msg(line);

  for (genvar row = 0; row < CHECK_W; row++) begin : g_check
    assign check[row] = ^(msg & ECC_ENC_MASK[row]);
  end

endmodule
