module qs_ecc_dec
  import qs_pkg::*;
  import qs_ecc_pkg::*;
#(
    parameter int unsigned ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic     [CHECK_W-1:0] in_syndrome,
    input  qs_mark_t               in_erase,
    input  logic     [   ID_W-1:0] in_id,

    output logic            out_valid,
    input  logic            out_ready,
    output logic [CW_W-1:0] out_error,
    output logic            out_fail,
    output logic [ID_W-1:0] out_id,

    output logic idle
);

  logic bm_chien_valid;
  logic bm_chien_ready;
  qs_sym_t [LOC_TERMS-1:0] bm_chien_lambda;
  logic [LEN_W-1:0] bm_chien_length;
  logic bm_chien_erase;
  logic [CHECK_W-1:0] bm_chien_syndrome;
  logic [ID_W-1:0] bm_chien_id;

  qs_ecc_bm #(
      .ID_W(ID_W)
  ) u_bm (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_syndrome (in_syndrome),
      .in_erase    (in_erase),
      .in_id       (in_id),
      .out_valid   (bm_chien_valid),
      .out_ready   (bm_chien_ready),
      .out_lambda  (bm_chien_lambda),
      .out_length  (bm_chien_length),
      .out_erase   (bm_chien_erase),
      .out_syndrome(bm_chien_syndrome),
      .out_id      (bm_chien_id)
  );

  qs_ecc_chien #(
      .ID_W(ID_W)
  ) u_chien (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (bm_chien_valid),
      .in_ready   (bm_chien_ready),
      .in_lambda  (bm_chien_lambda),
      .in_length  (bm_chien_length),
      .in_erase   (bm_chien_erase),
      .in_syndrome(bm_chien_syndrome),
      .in_id      (bm_chien_id),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_error  (out_error),
      .out_fail   (out_fail),
      .out_id     (out_id)
  );

  assign idle = in_ready && !bm_chien_valid && bm_chien_ready && !out_valid;

endmodule
