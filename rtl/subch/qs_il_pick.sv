module qs_il_pick #(
    parameter int unsigned N = 16,
    parameter int unsigned KEY_W = 4,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0]            valid,
    input  logic [    N-1:0][KEY_W-1:0] key,
    output logic                        found,
    output logic [    N-1:0]            grant,
    output logic [IDX_W-1:0]            idx
);

  // every pair is compared at once, and the keys come from registers, so the candidate bits
  // only pass the final and-reduce; a tie goes to the lower index
  logic [N-1:0][N-1:0] beats;

  always_comb begin
    beats = '1;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = i + 1; j < N; j++) begin
        beats[i][j] = (key[i] >= key[j]);
        beats[j][i] = !beats[i][j];
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      grant[i] = valid[i] && ((beats[i] | ~valid) == '1);
    end
  end

  // one-hot to index
  always_comb begin
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) idx = idx | IDX_W'(i);
    end
  end

  assign found = (valid != '0);

endmodule
