module qs_te_group
  import qs_pkg::*;
  import qs_sch_pkg::*;
  import qs_te_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  qs_te_bank_hit_t  [NUM_BA-1:0] bank_hit,
    input  qs_te_bank_upd_t               bank_upd,
    input  qs_te_group_hit_t              group_hit,
    input  qs_te_group_upd_t              group_upd,
    output qs_te_bank_t      [NUM_BA-1:0] bank_q,
    output logic             [NUM_BA-1:0] bank_idle_d,
    output qs_te_group_t                  group_q
);

  qs_te_group_t group_d;

  for (genvar a = 0; a < NUM_BA; a++) begin : g_bank
    qs_te_bank u_bank (
        .clk   (clk),
        .rst_n (rst_n),
        .hit   (bank_hit[a]),
        .upd   (bank_upd),
        .bank_q(bank_q[a]),
        .idle_d(bank_idle_d[a])
    );
  end

  always_comb begin
    logic [TE_T_W-1:0] act_term;
    logic [TE_T_W-1:0] rd_term;
    logic [TE_T_W-1:0] wr_term;

    act_term = group_hit.act ? group_upd.act : '0;
    rd_term = group_hit.cas ? group_upd.rd : '0;
    wr_term = (group_hit.cas && group_hit.cas_wr) ? group_upd.wr : '0;
    group_d.act = TE_SHORT_W'(te_max(te_next_cycle(TE_T_W'(group_q.act)), act_term));
    group_d.rd = TE_MID_W'(te_max(te_next_cycle(TE_T_W'(group_q.rd)), rd_term));
    group_d.wr = TE_SHORT_W'(te_max(te_next_cycle(TE_T_W'(group_q.wr)), wr_term));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_q <= '0;
    else group_q <= group_d;
  end

endmodule
