module qs_ecc_bm
  import qs_pkg::*;
  import qs_ecc_pkg::*;
  import qs_ecc_tables_pkg::*;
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

    output logic                    out_valid,
    input  logic                    out_ready,
    output qs_sym_t [LOC_TERMS-1:0] out_lambda,
    output logic    [    LEN_W-1:0] out_length,
    output logic                    out_erase,
    output logic    [  CHECK_W-1:0] out_syndrome,
    output logic    [     ID_W-1:0] out_id
);

  // inversionless berlekamp-massey, one round per cycle. with a device marked the
  // locator and its shadow start as the device's erasure locator, at round eight and
  // length eight, so the last eight rounds add at most four error positions
  localparam int unsigned ROUNDS = CHECK_SYMS;
  localparam int unsigned ROUND_W = $clog2(ROUNDS);
  localparam int unsigned WINDOW = LOC_TERMS;

  typedef enum logic [1:0] {
    BM_IDLE,
    BM_RUN,
    BM_DONE
  } bm_state_e;

  bm_state_e state_q;
  logic [ROUND_W-1:0] round_q;
  qs_sym_t [LOC_TERMS-1:0] lambda_q;
  qs_sym_t [LOC_TERMS-1:0] shadow_q;
  qs_sym_t [WINDOW-1:0] window_q;
  qs_sym_t [CHECK_SYMS-1:0] upcoming_q;
  qs_sym_t gamma_q;
  logic [LEN_W-1:0] length_q;
  logic erase_q;
  logic [CHECK_W-1:0] syndrome_q;
  logic [ID_W-1:0] id_q;

  logic load;
  logic step;
  logic last_round;
  logic swap;
  qs_sym_t delta;
  qs_sym_t [LOC_TERMS-1:0] lambda_next;
  qs_sym_t [LOC_TERMS-1:0] shadow_shift;
  qs_sym_t [WINDOW-1:0] window_next;
  qs_sym_t [CHECK_SYMS-1:0] upcoming_next;
  qs_sym_t [LOC_TERMS-1:0] locator_in;
  qs_sym_t [WINDOW-1:0] window_in;
  qs_sym_t [CHECK_SYMS-1:0] upcoming_in;
  logic [ROUND_W-1:0] first_round;
  logic [LEN_W-1:0] erasures;

  function automatic qs_sym_t [LOC_TERMS-1:0] erase_locator(logic [DEV_W-1:0] dev);
    erase_locator = '0;
    for (int unsigned d = 0; d < NUM_DEV; d++) begin
      if (dev == DEV_W'(d)) begin
        for (int unsigned i = 0; i <= SYMS_PER_DEV; i++) begin
          erase_locator[i] = ECC_ERASE_LOCATOR[d][SYM_W*i+:SYM_W];
        end
      end
    end
  endfunction

  assign in_ready = (state_q == BM_IDLE);
  assign load = in_valid && in_ready;
  assign step = (state_q == BM_RUN);
  assign last_round = (round_q == ROUND_W'(ROUNDS - 1));
  assign out_valid = (state_q == BM_DONE);
  assign erasures = erase_q ? LEN_W'(SYMS_PER_DEV) : '0;

  // start state, window[i] holds S(r + 1 - i) for the first round r
  always_comb begin
    first_round = in_erase.valid ? ROUND_W'(SYMS_PER_DEV) : '0;
    locator_in = '0;
    locator_in[0] = 8'd1;
    if (in_erase.valid) locator_in = erase_locator(in_erase.dev);
    window_in   = '0;
    upcoming_in = '0;
    for (int unsigned i = 0; i < WINDOW; i++) begin
      if (!in_erase.valid && i == 0) window_in[i] = in_syndrome[0+:SYM_W];
      if (in_erase.valid && i <= SYMS_PER_DEV) begin
        window_in[i] = in_syndrome[SYM_W*(SYMS_PER_DEV-i)+:SYM_W];
      end
    end
    for (int unsigned k = 0; k < CHECK_SYMS - 1; k++) begin
      if (!in_erase.valid) upcoming_in[k] = in_syndrome[SYM_W*(k+1)+:SYM_W];
      else if (k + SYMS_PER_DEV + 1 < CHECK_SYMS) begin
        upcoming_in[k] = in_syndrome[SYM_W*(k+SYMS_PER_DEV+1)+:SYM_W];
      end
    end
  end

  // window, pending syndromes and shadow move by one term per round
  always_comb begin
    window_next[0] = upcoming_q[0];
    for (int unsigned i = 1; i < WINDOW; i++) window_next[i] = window_q[i-1];
    for (int unsigned k = 0; k < CHECK_SYMS - 1; k++) upcoming_next[k] = upcoming_q[k+1];
    upcoming_next[CHECK_SYMS-1] = '0;
    shadow_shift[0] = '0;
    for (int unsigned i = 1; i < LOC_TERMS; i++) shadow_shift[i] = shadow_q[i-1];
  end

  // discrepancy and locator update
  always_comb begin
    delta = '0;
    for (int unsigned i = 0; i < LOC_TERMS; i++) begin
      delta = delta ^ qs_gf_mul(lambda_q[i], window_q[i]);
    end
    for (int unsigned i = 0; i < LOC_TERMS; i++) begin
      lambda_next[i] = qs_gf_mul(gamma_q, lambda_q[i]) ^ qs_gf_mul(delta, shadow_shift[i]);
    end
    swap = (delta != '0) && ({length_q, 1'b0} <= ({1'b0, LEN_W'(round_q)} + {1'b0, erasures}));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BM_IDLE;
      round_q <= '0;
    end else begin
      case (state_q)
        BM_IDLE: if (load) state_q <= BM_RUN;
        BM_RUN:  if (last_round) state_q <= BM_DONE;
        BM_DONE: if (out_ready) state_q <= BM_IDLE;
        default: state_q <= BM_IDLE;
      endcase
      if (load) round_q <= first_round;
      else if (step) round_q <= round_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      lambda_q <= locator_in;
      shadow_q <= locator_in;
      window_q <= window_in;
      upcoming_q <= upcoming_in;
      gamma_q <= 8'd1;
      length_q <= in_erase.valid ? LEN_W'(SYMS_PER_DEV) : '0;
      erase_q <= in_erase.valid;
      syndrome_q <= in_syndrome;
      id_q <= in_id;
    end else if (step) begin
      lambda_q   <= lambda_next;
      window_q   <= window_next;
      upcoming_q <= upcoming_next;
      if (swap) begin
        shadow_q <= lambda_q;
        gamma_q  <= delta;
        length_q <= LEN_W'(round_q) + LEN_W'(1'b1) + erasures - length_q;
      end else begin
        shadow_q <= shadow_shift;
      end
    end
  end

  assign out_lambda = lambda_q;
  assign out_length = length_q;
  assign out_erase = erase_q;
  assign out_syndrome = syndrome_q;
  assign out_id = id_q;

endmodule
