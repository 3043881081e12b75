module qs_sch_pick #(
    parameter int unsigned N = 16,
    parameter int unsigned KEY_W = 2,
    parameter int unsigned PAY_W = 1,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0]            valid,
    input  logic [    N-1:0][KEY_W-1:0] key,
    input  logic [    N-1:0][PAY_W-1:0] payload,
    output logic                        found,
    output logic                        multi,
    output logic [KEY_W-1:0]            best_key,
    output logic [IDX_W-1:0]            idx,
    output logic [PAY_W-1:0]            best_payload
);

  localparam int unsigned LEAVES = 1 << IDX_W;

  typedef struct packed {
    logic             valid;
    logic             multi;
    logic [KEY_W-1:0] key;
    logic [IDX_W-1:0] idx;
    logic [PAY_W-1:0] payload;
  } node_t;

  // binary tree, the higher index wins a tie
  always_comb begin
    node_t node[2*LEAVES];

    node[0] = '0;
    for (int unsigned i = 0; i < LEAVES; i++) begin
      node[LEAVES+i] = '0;
      if (i < N) begin
        node[LEAVES+i].valid = valid[i];
        node[LEAVES+i].key = key[i];
        node[LEAVES+i].idx = IDX_W'(i);
        node[LEAVES+i].payload = payload[i];
      end
    end
    for (int unsigned i = LEAVES - 1; i >= 1; i--) begin
      if (node[2*i+1].valid && (!node[2*i].valid || node[2*i+1].key >= node[2*i].key)) begin
        node[i] = node[2*i+1];
      end else begin
        node[i] = node[2*i];
      end
      node[i].multi = node[2*i].multi || node[2*i+1].multi || (node[2*i].valid && node[2*i+1].valid);
    end

    found = node[1].valid;
    multi = node[1].multi;
    best_key = node[1].key;
    idx = node[1].idx;
    best_payload = node[1].payload;
  end

endmodule
