module qs_rr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  logic [N-1:0] mask_q;
  logic [N-1:0] req_masked;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_all;

  assign req_masked = req & mask_q;
  assign pick_masked = req_masked & ~(req_masked - 1'b1);
  assign pick_all = req & ~(req - 1'b1);
  assign grant = (req_masked != '0) ? pick_masked : pick_all;
  assign grant_valid = (req != '0);

  always_comb begin
    grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) grant_idx = IDX_W'(i);
    end
  end

  // requesters above the last grant go first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_q <= '1;
    else if (advance && grant_valid) mask_q <= ~((grant << 1) - {{(N - 1) {1'b0}}, 1'b1});
  end

endmodule
