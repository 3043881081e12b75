module qs_ecc_syn
  import qs_pkg::*;
  import qs_ecc_pkg::*;
  import qs_ecc_tables_pkg::*;
(
    input  logic [   CW_W-1:0] burst,
    output logic [CHECK_W-1:0] syndrome
);

  logic [CW_W-1:0] cw;

  assign cw = qs_ecc_burst_to_cw(burst);

  for (genvar row = 0; row < CHECK_W; row++) begin : g_syndrome
    assign syndrome[row] = ^(cw & ECC_SYN_MASK[row]);
  end

endmodule
