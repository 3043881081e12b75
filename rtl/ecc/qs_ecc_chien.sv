module qs_ecc_chien
  import qs_pkg::*;
  import qs_ecc_pkg::*;
  import qs_ecc_tables_pkg::*;
#(
    parameter int unsigned ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                    in_valid,
    output logic                    in_ready,
    input  qs_sym_t [LOC_TERMS-1:0] in_lambda,
    input  logic    [    LEN_W-1:0] in_length,
    input  logic                    in_erase,
    input  logic    [  CHECK_W-1:0] in_syndrome,
    input  logic    [     ID_W-1:0] in_id,

    output logic            out_valid,
    input  logic            out_ready,
    output logic [CW_W-1:0] out_error,
    output logic            out_fail,
    output logic [ID_W-1:0] out_id
);

  // eight positions per cycle, position p = 8 * group + lane, codeword index 79 - p
  localparam int unsigned LANES = 8;
  localparam int unsigned GROUPS = CW_SYMS / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned COUNT_W = $clog2(CW_SYMS + 1);
  localparam int unsigned DEG = LOC_TERMS - 1;
  localparam int unsigned DEG_W = $clog2(LOC_TERMS);

  typedef enum logic [2:0] {
    CH_IDLE,
    CH_OMEGA,
    CH_SEARCH,
    CH_DRAIN,
    CH_DONE
  } chien_state_e;

  // alpha^(-e)
  function automatic qs_sym_t alpha_inv_pow(int unsigned e);
    return ECC_GF_EXP[(GF_ORDER-(e%GF_ORDER))%GF_ORDER];
  endfunction

  chien_state_e state_q;
  logic [GROUP_W-1:0] group_q;
  qs_sym_t [DEG:0] lambda_q;
  qs_sym_t [DEG:0] lambda_term_q;
  qs_sym_t [DEG-1:0] omega_term_q;
  logic [DEG_W-1:0] degree_q;
  logic [LEN_W-1:0] length_q;
  logic [LEN_W-1:0] limit_q;
  logic [CHECK_W-1:0] syndrome_q;
  logic [ID_W-1:0] id_q;

  logic search_valid_q;
  logic [LANES-1:0] lane_root_q;
  qs_sym_t [LANES-1:0] lane_numerator_q;
  qs_sym_t [LANES-1:0] lane_odd_q;
  logic [CW_W-1:0] error_q;
  logic [COUNT_W-1:0] roots_q;
  logic repeated_q;
  logic fail_q;

  logic load;
  logic searching;
  logic omega_load;
  logic [DEG_W-1:0] degree_in;
  qs_sym_t [DEG-1:0] omega;
  qs_sym_t [LANES-1:0] lane_even;
  qs_sym_t [LANES-1:0] lane_odd;
  qs_sym_t [LANES-1:0] lane_numerator;
  qs_sym_t [LANES-1:0] lane_error;
  logic [COUNT_W-1:0] lane_root_count;
  logic lane_repeated;

  assign in_ready = (state_q == CH_IDLE);
  assign load = in_valid && in_ready;
  assign searching = (state_q == CH_SEARCH);
  assign omega_load = (state_q == CH_OMEGA);
  assign out_valid = (state_q == CH_DONE);

  always_comb begin
    degree_in = '0;
    for (int unsigned i = 1; i <= DEG; i++) begin
      if (in_lambda[i] != '0) degree_in = DEG_W'(i);
    end
  end

  // evaluator, omega(x) = s(x) lambda(x) mod x^12
  always_comb begin
    for (int unsigned k = 0; k < DEG; k++) begin
      omega[k] = '0;
      for (int unsigned i = 0; i <= k; i++) begin
        omega[k] = omega[k] ^ qs_gf_mul(lambda_q[i], syndrome_q[SYM_W*(k-i)+:SYM_W]);
      end
    end
  end

  // lane sums: lambda split into even and odd terms, and x * omega(x)
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_even[lane] = lambda_q[0];
      lane_odd[lane] = '0;
      lane_numerator[lane] = '0;
      for (int unsigned k = 1; k <= DEG; k++) begin
        if (k % 2 == 0) begin
          lane_even[lane] = lane_even[lane] ^ qs_gf_mul(lambda_term_q[k], alpha_inv_pow(k * lane));
        end else begin
          lane_odd[lane] = lane_odd[lane] ^ qs_gf_mul(lambda_term_q[k], alpha_inv_pow(k * lane));
        end
      end
      for (int unsigned k = 0; k < DEG; k++) begin
        lane_numerator[lane] = lane_numerator[lane] ^
            qs_gf_mul(omega_term_q[k], alpha_inv_pow((k + 1) * lane));
      end
    end
  end

  // forney, e = x omega(x) / (x lambda'(x)) at each root
  always_comb begin
    lane_root_count = '0;
    lane_repeated   = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_error[lane] = lane_root_q[lane] ?
          qs_gf_mul(lane_numerator_q[lane], ECC_GF_INV[lane_odd_q[lane]]) : '0;
      lane_root_count = lane_root_count + COUNT_W'(lane_root_q[lane]);
      if (lane_root_q[lane] && lane_odd_q[lane] == '0) lane_repeated = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CH_IDLE;
      group_q <= '0;
      search_valid_q <= 1'b0;
    end else begin
      case (state_q)
        CH_IDLE:   if (load) state_q <= CH_OMEGA;
        CH_OMEGA:  state_q <= CH_SEARCH;
        CH_SEARCH: if (group_q == GROUP_W'(GROUPS - 1)) state_q <= CH_DRAIN;
        CH_DRAIN:  if (!search_valid_q) state_q <= CH_DONE;
        CH_DONE:   if (out_ready) state_q <= CH_IDLE;
        default:   state_q <= CH_IDLE;
      endcase
      if (state_q == CH_OMEGA) group_q <= '0;
      else if (searching) group_q <= group_q + 1'b1;
      search_valid_q <= searching;
    end
  end

  // input capture and term registers
  always_ff @(posedge clk) begin
    if (load) begin
      lambda_q <= in_lambda;
      lambda_term_q <= in_lambda;
      degree_q <= degree_in;
      length_q <= in_length;
      limit_q <= in_erase ? LEN_W'(SYMS_PER_DEV + ERASE_T) : LEN_W'(ECC_T);
      syndrome_q <= in_syndrome;
      id_q <= in_id;
    end else if (searching) begin
      for (int unsigned k = 1; k <= DEG; k++) begin
        lambda_term_q[k] <= qs_gf_mul(lambda_term_q[k], alpha_inv_pow(LANES * k));
      end
    end
    if (omega_load) begin
      omega_term_q <= omega;
    end else if (searching) begin
      for (int unsigned k = 0; k < DEG; k++) begin
        omega_term_q[k] <= qs_gf_mul(omega_term_q[k], alpha_inv_pow(LANES * (k + 1)));
      end
    end
  end

  // root test
  always_ff @(posedge clk) begin
    if (searching) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        lane_root_q[lane] <= (lane_even[lane] == lane_odd[lane]);
      end
      lane_numerator_q <= lane_numerator;
      lane_odd_q <= lane_odd;
    end
  end

  // error values shift in from the bottom, so group 0 ends in the top symbols
  always_ff @(posedge clk) begin
    if (state_q == CH_OMEGA) begin
      roots_q <= '0;
      repeated_q <= 1'b0;
    end else if (search_valid_q) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        error_q[SYM_W*(LANES-1-lane)+:SYM_W] <= lane_error[lane];
      end
      error_q[CW_W-1:SYM_W*LANES] <= error_q[CW_W-SYM_W*LANES-1:0];
      roots_q <= roots_q + lane_root_count;
      repeated_q <= repeated_q || lane_repeated;
    end
    if (state_q == CH_DRAIN && !search_valid_q) begin
      fail_q <= (length_q > limit_q) || (LEN_W'(degree_q) != length_q) || (degree_q == '0)
          || (lambda_q[0] == '0) || (roots_q != COUNT_W'(degree_q)) || repeated_q;
    end
  end

  assign out_error = error_q;
  assign out_fail = fail_q;
  assign out_id = id_q;

endmodule
