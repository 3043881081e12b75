module qs_read_return_chk
  import qs_pkg::*;
#(
    parameter int unsigned ID_W = 8,
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    // the assertions sample rst_n on clk, which Verilator reports as a
    // synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic hp_rr_alloc_valid,
    input logic rr_hp_alloc_ready,
    input qs_rd_alloc_t hp_rr_alloc,
    input logic [ID_W-1:0] hp_rr_alloc_id,
    input qs_ret_data_t [NUM_SC-1:0] sc_rr_data,
    input qs_ret_status_t [NUM_SC-1:0] sc_rr_status,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_ruser,
    input logic rr_reg_idle,
    input logic [NUM_SC*ROB_DEPTH-1:0] live_q,
    input logic [NUM_SC*ROB_DEPTH-1:0] done_q,
    input logic [NUM_SC*ROB_DEPTH-1:0] eligible,
    input logic [NUM_SC*ROB_DEPTH-1:0] pick,
    input logic issue,
    input logic ram_valid_q,
    input logic out_push_ready
);

  localparam int unsigned NUM_ENTRIES = NUM_SC * ROB_DEPTH;

  logic [NUM_SC-1:0] data_hit;
  logic [NUM_SC-1:0] data_target_ok;
  logic [NUM_SC-1:0] status_hit;
  logic [NUM_SC-1:0] status_target_ok;
  logic [7:0] passed_over_q[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] starved;

  always_comb begin
    for (int b = 0; b < NUM_SC; b++) begin
      data_hit[b] = sc_rr_data[b].valid && (sc_rr_data[b].port == PORT_W'(PORT_ID));
      status_hit[b] = sc_rr_status[b].valid && (sc_rr_status[b].port == PORT_W'(PORT_ID));
      data_target_ok[b] = live_q[b*ROB_DEPTH+int'(sc_rr_data[b].slot)]
          && !done_q[b*ROB_DEPTH+int'(sc_rr_data[b].slot)];
      status_target_ok[b] = live_q[b*ROB_DEPTH+int'(sc_rr_status[b].slot)]
          && !done_q[b*ROB_DEPTH+int'(sc_rr_status[b].slot)];
    end
  end

  // round-robin bound on the issue of an eligible line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) passed_over_q[e] <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (eligible[e] && issue && !pick[e]) passed_over_q[e] <= passed_over_q[e] + 1'b1;
        else if (!eligible[e] || issue) passed_over_q[e] <= '0;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) starved[e] = (passed_over_q[e] >= 8'(NUM_ENTRIES));
  end

  // handshakes
  a_alloc_stable: assert property (@(posedge clk) disable iff (!rst_n)
      hp_rr_alloc_valid && !rr_hp_alloc_ready |=> hp_rr_alloc_valid && $stable(hp_rr_alloc) && $stable(hp_rr_alloc_id))
    else $error("allocation request changed while waiting");
  a_alloc_beats: assert property (@(posedge clk) disable iff (!rst_n) hp_rr_alloc_valid |-> hp_rr_alloc.beats != '0)
    else $error("allocation of zero beats");
  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(s_axi_rid) && $stable(s_axi_rdata)
      && $stable(s_axi_rresp) && $stable(s_axi_rlast) && $stable(s_axi_ruser))
    else $error("R beat changed while stalled");

  // completions address held lines that are not complete yet
  for (genvar b = 0; b < NUM_SC; b++) begin : g_bank
    a_data_target: assert property (@(posedge clk) disable iff (!rst_n) data_hit[b] |-> data_target_ok[b])
      else $error("data write to a free or completed slot");
    a_status_target: assert property (@(posedge clk) disable iff (!rst_n) status_hit[b] |-> status_target_ok[b])
      else $error("status for a free or completed slot");
  end

  // invariants
  a_out_room: assert property (@(posedge clk) disable iff (!rst_n) ram_valid_q |-> out_push_ready)
    else $error("output FIFO overflow");
  a_idle_quiet: assert property (@(posedge clk) disable iff (!rst_n) rr_reg_idle |-> !s_axi_rvalid)
    else $error("R valid while idle");
  a_no_starve: assert property (@(posedge clk) disable iff (!rst_n) starved == '0)
    else $error("eligible line passed over too often");

endmodule
