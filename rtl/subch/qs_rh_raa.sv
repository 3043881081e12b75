module qs_rh_raa
  import qs_pkg::*;
#(
    parameter int unsigned RAA_W = 10,
    parameter int unsigned BUILT_BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic                 act_valid,
    input logic [   BANK_W-1:0] act_bank,
    input logic                 dec_valid,
    input logic [NUM_BANKS-1:0] dec_banks,
    input logic [    RAA_W-1:0] dec_amount,
    input logic [    RAA_W-1:0] raaimt,
    input logic [    RAA_W-1:0] raammt,

    output logic [NUM_BANKS-1:0] raa_req,
    output logic [NUM_BANKS-1:0] raa_block
);

  logic [NUM_BANKS-1:0][RAA_W-1:0] count_q;

  // an act reported with a refresh or rfm acknowledgement came first, so add before subtracting
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // banks from BUILT_BANKS on keep no count and never ask, which only a reduced layout
    // build uses
    if (b < BUILT_BANKS) begin : g_count
      logic             act_hit;
      logic             dec_hit;
      logic [RAA_W-1:0] raised;
      logic [RAA_W-1:0] lowered;

      assign act_hit = act_valid && (act_bank == BANK_W'(unsigned'(b)));
      assign dec_hit = dec_valid && dec_banks[b];
      assign raised  = (act_hit && count_q[b] != '1) ? count_q[b] + 1'b1 : count_q[b];
      assign lowered = (raised > dec_amount) ? raised - dec_amount : '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[b] <= '0;
        end else if (!run) begin
          count_q[b] <= '0;
        end else if (act_hit || dec_hit) begin
          count_q[b] <= dec_hit ? lowered : raised;
        end
      end
    end else begin : g_no_count
      assign count_q[b] = '0;
    end

    assign raa_req[b]   = (raaimt != '0) && (count_q[b] >= raaimt);
    assign raa_block[b] = (raammt != '0) && (count_q[b] >= raammt);
  end

endmodule
