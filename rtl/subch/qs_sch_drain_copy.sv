// one copy of the direction flop per instance, kept as a level of hierarchy of its own so that
// synthesis does not merge the copies back into one flop with a long buffer chain
(* keep_hierarchy *)
module qs_sch_drain_copy (
    input  logic clk,
    input  logic rst_n,
    input  logic drain_d,
    output logic drain_q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= drain_d;
    end
  end

endmodule
