module qs_sch_pick
  import qs_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned KEY_W = 8,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0]            valid,
    input  logic [    N-1:0][KEY_W-1:0] key,
    output logic                        found,
    output logic [IDX_W-1:0]            idx
);

  localparam int unsigned LEAVES = 1 << IDX_W;

  logic [LEAVES-1:0]            leaf_valid;
  logic [LEAVES-1:0][KEY_W-1:0] leaf_key;

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    if (i < N) begin : g_used
      assign leaf_valid[i] = valid[i];
      assign leaf_key[i]   = key[i];
    end else begin : g_pad
      assign leaf_valid[i] = 1'b0;
      assign leaf_key[i]   = '0;
    end
  end

  // binary tree, the lower index wins a tie
  always_comb begin
    logic [2*LEAVES-1:1]            node_valid;
    logic [2*LEAVES-1:1][KEY_W-1:0] node_key;
    logic [2*LEAVES-1:1][IDX_W-1:0] node_idx;

    for (int unsigned i = 0; i < LEAVES; i++) begin
      node_valid[LEAVES+i] = leaf_valid[i];
      node_key[LEAVES+i]   = leaf_key[i];
      node_idx[LEAVES+i]   = IDX_W'(i);
    end
    for (int unsigned i = LEAVES - 1; i >= 1; i--) begin
      if (node_valid[2*i+1] && (!node_valid[2*i] || node_key[2*i+1] > node_key[2*i])) begin
        node_valid[i] = 1'b1;
        node_key[i]   = node_key[2*i+1];
        node_idx[i]   = node_idx[2*i+1];
      end else begin
        node_valid[i] = node_valid[2*i];
        node_key[i]   = node_key[2*i];
        node_idx[i]   = node_idx[2*i];
      end
    end
    found = node_valid[1];
    idx   = node_idx[1];
  end

endmodule
