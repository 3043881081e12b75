// one copy of a state flop per instance, kept as a level of hierarchy of its own so that
// synthesis does not merge the copies back into one flop with a long buffer chain
(* keep_hierarchy *)
module qs_sch_drain_copy #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] state_d,
    output logic [WIDTH-1:0] state_q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RESET_VALUE;
    end else begin
      state_q <= state_d;
    end
  end

endmodule
