module qs_ecc_bm
  import qs_pkg::*;
  import qs_ecc_pkg::*;
#(
    parameter int unsigned ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic               in_valid,
    output logic               in_ready,
    input  logic [CHECK_W-1:0] in_syndrome,
    input  logic [   ID_W-1:0] in_id,

    output logic                  out_valid,
    input  logic                  out_ready,
    output qs_sym_t [    ECC_T:0] out_lambda,
    output logic    [        4:0] out_length,
    output logic    [CHECK_W-1:0] out_syndrome,
    output logic    [   ID_W-1:0] out_id
);

  // reformulated inversionless berlekamp-massey, one step per cycle
  localparam int unsigned NUM_PE = 3 * ECC_T + 1;
  localparam int unsigned ROUNDS = 2 * ECC_T;
  localparam int unsigned ROUND_W = $clog2(ROUNDS);

  typedef enum logic [1:0] {
    BM_IDLE,
    BM_RUN,
    BM_DONE
  } bm_state_e;

  bm_state_e state_q;
  logic [ROUND_W-1:0] round_q;
  qs_sym_t [NUM_PE-1:0] delta_q;
  qs_sym_t [NUM_PE-1:0] theta_q;
  qs_sym_t gamma_q;
  logic signed [5:0] order_q;
  logic [4:0] length_q;
  logic [CHECK_W-1:0] syndrome_q;
  logic [ID_W-1:0] id_q;

  qs_sym_t [NUM_PE-1:0] delta_next;
  qs_sym_t [NUM_PE-1:0] theta_next;
  qs_sym_t [NUM_PE-1:0] delta_load;
  qs_sym_t [NUM_PE-1:0] theta_load;
  logic swap;
  logic load;
  logic step;

  assign in_ready = (state_q == BM_IDLE);
  assign load = in_valid && in_ready;
  assign step = (state_q == BM_RUN);
  assign out_valid = (state_q == BM_DONE);
  assign swap = (delta_q[0] != '0) && !order_q[5];

  // processing elements
  always_comb begin
    for (int unsigned i = 0; i < NUM_PE; i++) begin
      delta_next[i] = qs_gf_mul(gamma_q, (i < NUM_PE - 1) ? delta_q[(i+1)%NUM_PE] : '0) ^
          qs_gf_mul(delta_q[0], theta_q[i]);
      if (swap) theta_next[i] = (i < NUM_PE - 1) ? delta_q[(i+1)%NUM_PE] : '0;
      else theta_next[i] = theta_q[i];
    end
  end

  // initial state from the syndromes
  always_comb begin
    delta_load = '0;
    for (int unsigned i = 0; i < CHECK_SYMS; i++) begin
      delta_load[i] = in_syndrome[SYM_W*i+:SYM_W];
    end
    delta_load[NUM_PE-1] = 8'd1;
    theta_load = delta_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BM_IDLE;
      round_q <= '0;
    end else begin
      case (state_q)
        BM_IDLE: if (load) state_q <= BM_RUN;
        BM_RUN:  if (round_q == ROUND_W'(ROUNDS - 1)) state_q <= BM_DONE;
        BM_DONE: if (out_ready) state_q <= BM_IDLE;
        default: state_q <= BM_IDLE;
      endcase
      if (load) round_q <= '0;
      else if (step) round_q <= round_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      delta_q <= delta_load;
      theta_q <= theta_load;
      gamma_q <= 8'd1;
      order_q <= '0;
      length_q <= '0;
      syndrome_q <= in_syndrome;
      id_q <= in_id;
    end else if (step) begin
      delta_q <= delta_next;
      theta_q <= theta_next;
      if (swap) begin
        gamma_q  <= delta_q[0];
        order_q  <= -order_q - 6'sd1;
        length_q <= 5'(round_q) + 5'd1 - length_q;
      end else begin
        order_q <= order_q + 6'sd1;
      end
    end
  end

  for (genvar i = 0; i <= ECC_T; i++) begin : g_lambda
    assign out_lambda[i] = delta_q[ECC_T+i];
  end
  assign out_length = length_q;
  assign out_syndrome = syndrome_q;
  assign out_id = id_q;

endmodule
