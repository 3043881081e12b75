module qs_sch_prio_pick #(
    parameter int unsigned N = 96,
    parameter int unsigned KEY_W = 2,
    parameter int unsigned PAY_W = 1,
    parameter int unsigned IDX_W = $clog2(N)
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

  localparam int unsigned SEG = 8;
  localparam int unsigned SEGS = (N + SEG - 1) / SEG;

  // the best key one bit at a time from the top, each bit an or over the leaves still in
  logic [N-1:0] cand;

  always_comb begin
    cand = valid;
    for (int b = KEY_W - 1; b >= 0; b--) begin
      logic [N-1:0] with_bit;
      for (int unsigned e = 0; e < N; e++) with_bit[e] = cand[e] && key[e][b];
      best_key[b] = |with_bit;
      if (best_key[b]) cand = with_bit;
    end
  end

  // highest remaining index, in segments of eight
  logic [SEGS-1:0] seg_any;
  logic [SEGS-1:0] seg_above;
  logic [N-1:0] grant;

  always_comb begin
    for (int unsigned s = 0; s < SEGS; s++) begin
      seg_any[s] = 1'b0;
      for (int unsigned e = s * SEG; e < (s + 1) * SEG && e < N; e++) seg_any[s] |= cand[e];
    end
    seg_above[SEGS-1] = 1'b0;
    for (int s = SEGS - 2; s >= 0; s--) seg_above[s] = seg_above[s+1] || seg_any[s+1];
    for (int unsigned s = 0; s < SEGS; s++) begin
      logic above;
      above = seg_above[s];
      for (int e = int'((s + 1) * SEG) - 1; e >= int'(s * SEG); e--) begin
        if (e < int'(N)) begin
          grant[e] = cand[e] && !above;
          above |= cand[e];
        end
      end
    end
  end

  always_comb begin
    found = |valid;
    multi = |(valid & ~grant);
    idx = '0;
    best_payload = '0;
    for (int unsigned e = 0; e < N; e++) begin
      if (grant[e]) begin
        idx |= IDX_W'(e);
        best_payload |= payload[e];
      end
    end
  end

endmodule
