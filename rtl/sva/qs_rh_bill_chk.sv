module qs_rh_bill_chk
  import qs_pkg::*;
#(
    parameter int unsigned SUM_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic                  ack_valid,
    input logic                  ack_rfm,
    input logic [RFM_COST_W-1:0] rfm_cycles,

    input logic                          total_valid,
    input logic [NUM_SRC-1:0][SUM_W-1:0] total,

    input qs_service_t rh_qa_service
);

  localparam int unsigned TOTAL_LAG = 3;
  localparam int unsigned PART_SUM_W = RFM_COST_W + SRC_W;

  typedef struct packed {
    logic                  valid;
    logic [RFM_COST_W-1:0] cycles;
  } ack_record_t;

  ack_record_t ack_line_q[RFM_BILL_LAG];
  logic [NUM_SRC-1:0] nonzero_line_q[RFM_BILL_LAG-TOTAL_LAG];
  logic total_line_q[RFM_BILL_LAG-TOTAL_LAG];
  logic [4:0] run_age_q;

  ack_record_t ack_now;
  ack_record_t ack_due;
  logic [NUM_SRC-1:0] nonzero_now;
  logic [NUM_SRC-1:0] nonzero_due;
  logic [NUM_SRC-1:0] part_nonzero;
  logic [PART_SUM_W-1:0] part_sum;
  logic held;

  always_comb begin
    ack_now.valid = ack_valid && ack_rfm;
    ack_now.cycles = rfm_cycles;
    for (int unsigned s = 0; s < NUM_SRC; s++) nonzero_now[s] = total[s] != '0;
    ack_due = ack_line_q[RFM_BILL_LAG-1];
    nonzero_due = nonzero_line_q[RFM_BILL_LAG-TOTAL_LAG-1];
    part_sum = '0;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      part_nonzero[s] = rh_qa_service.rfm_cycles[s] != '0;
      part_sum = part_sum + PART_SUM_W'(rh_qa_service.rfm_cycles[s]);
    end
    held = run_age_q >= 5'(RFM_BILL_LAG);
  end

  // delay lines up to the report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < RFM_BILL_LAG; k++) ack_line_q[k] <= '0;
      for (int unsigned k = 0; k < RFM_BILL_LAG - TOTAL_LAG; k++) begin
        nonzero_line_q[k] <= '0;
        total_line_q[k]   <= 1'b0;
      end
      run_age_q <= '0;
    end else begin
      ack_line_q[0] <= ack_now;
      for (int unsigned k = 1; k < RFM_BILL_LAG; k++) ack_line_q[k] <= ack_line_q[k-1];
      nonzero_line_q[0] <= nonzero_now;
      total_line_q[0]   <= total_valid;
      for (int unsigned k = 1; k < RFM_BILL_LAG - TOTAL_LAG; k++) begin
        nonzero_line_q[k] <= nonzero_line_q[k-1];
        total_line_q[k]   <= total_line_q[k-1];
      end
      if (!run) run_age_q <= '0;
      else if (run_age_q != '1) run_age_q <= run_age_q + 1'b1;
    end
  end

  a_bill_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rh_qa_service.rfm_valid |-> ack_due.valid && total_line_q[RFM_BILL_LAG-TOTAL_LAG-1] && held)
  else $error("rfm bill without an rfm acknowledged RFM_BILL_LAG cycles before");
  a_bill_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      rh_qa_service.rfm_valid |-> part_sum == PART_SUM_W'(ack_due.cycles))
  else $error("rfm parts do not add up to the rfm time");
  a_bill_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rh_qa_service.rfm_valid |-> (part_nonzero & ~nonzero_due) == '0)
  else $error("rfm part for a source with no billing count");
  a_bill_lone :
  assert property (@(posedge clk) disable iff (!rst_n)
      rh_qa_service.rfm_valid && $onehot(nonzero_due) |-> $onehot(part_nonzero))
  else $error("rfm of one source split");
  a_bill_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rh_qa_service.rfm_valid |-> rh_qa_service.rfm_cycles == '0)
  else $error("rfm parts without a bill");
  a_bill_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_due.valid && held && nonzero_due != '0 && ack_due.cycles != '0 |-> rh_qa_service.rfm_valid)
  else $error("rfm bill lost");

endmodule
