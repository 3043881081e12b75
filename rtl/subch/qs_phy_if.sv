module qs_phy_if
  import qs_pkg::*;
  import qs_sch_pkg::*;
#(
    // 64 write entries cover every cwl + phy_wrlat the registers can hold
    // with a WR in every cycle
    parameter int unsigned WR_DEPTH  = 64,
    parameter int unsigned TAG_DEPTH = 64,
    parameter int unsigned DATA_DEVS = NUM_DEV
) (
    input logic clk,
    input logic rst_n,
    input qs_cfg_t cfg,

    // issued commands, one record per slot
    input qs_dfi_cmd_t [NUM_SLOTS-1:0] il_phy_slots,

    // read tags in RD order, encoded write bursts in WR order
    input logic       cq_phy_rd_tag_valid,
    input qs_rd_tag_t cq_phy_rd_tag,
    input logic            ecc_phy_wr_valid,
    input logic [CW_W-1:0] ecc_phy_wr_burst,

    // whole read bursts with their tags
    output logic            phy_ecc_rd_valid,
    output logic [CW_W-1:0] phy_ecc_rd_burst,
    output qs_rd_tag_t      phy_ecc_rd_tag,

    // mode-register read data
    output logic                 phy_ip_mrr_valid,
    output logic [MR_DATA_W-1:0] phy_ip_mrr_data,

    output logic phy_idle,

    // dfi
    output qs_dfi_cmd_t [NUM_SLOTS-1:0]                   dfi_cmd,
    output logic        [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_wrdata,
    output logic        [NUM_SLOTS-1:0]                   dfi_wrdata_en,
    input  logic        [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_rddata,
    input  logic        [NUM_SLOTS-1:0]                   dfi_rddata_valid
);

  // write bursts wait in a ram until their start phase, behind a short
  // prefetch FIFO that holds the next ones due
  localparam int unsigned WR_PTR_W = $clog2(WR_DEPTH);
  localparam int unsigned WR_CNT_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_PTR_W = 2;
  localparam int unsigned PREFETCH_CNT_W = 3;
  localparam int unsigned CYCLE_W = 8;
  localparam int unsigned WR_START_W = 9;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int unsigned TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned RD_POS_W = 4;

  // devices past DATA_DEVS read back zeros from every data register, so that
  // synthesis drops their bits in a reduced layout build
  localparam int unsigned DEV_DQ_W = BEAT_W / NUM_DEV;
  localparam logic [BEAT_W-1:0] BEAT_KEEP = {BEAT_W{1'b1}} >> (DEV_DQ_W * (NUM_DEV - DATA_DEVS));
  localparam logic [CW_W-1:0] BURST_KEEP = {BURST_BEATS{BEAT_KEEP}};

  // the pointers wrap, so both depths are powers of two
  if (WR_DEPTH < 2 || WR_DEPTH != (1 << WR_PTR_W)) begin : g_bad_wr_depth
    $error("WR_DEPTH must be a power of two of at least 2");
  end
  if (TAG_DEPTH < 2 || TAG_DEPTH != (1 << TAG_PTR_W)) begin : g_bad_tag_depth
    $error("TAG_DEPTH must be a power of two of at least 2");
  end

  // mode-register data comes back on devices 0 and 1
  if (DATA_DEVS < 2 || DATA_DEVS > NUM_DEV) begin : g_bad_data_devs
    $error("DATA_DEVS must be from 2 to NUM_DEV");
  end

  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    logic [SLOT_W-1:0]  phase;
  } wr_target_t;

  typedef logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] burst_phases_t;

  logic [CYCLE_W-1:0] cycle_q;

  logic cas_wr_valid;
  logic cas_mrr_valid;

  logic [WR_START_W-1:0] wr_start;
  wr_target_t wr_target_new;
  logic target_pop_valid;
  wr_target_t target_head;
  logic [WR_PTR_W-1:0] burst_wr_ptr_q;
  logic [WR_PTR_W-1:0] burst_rd_ptr_q;
  logic [WR_CNT_W-1:0] burst_ram_count_q;
  logic burst_inflight_q;
  logic [CW_W-1:0] burst_ram_data;
  logic burst_queue_empty;
  logic burst_accept;
  logic burst_direct;
  logic burst_ram_write;
  logic burst_ram_read;
  logic [PREFETCH_DEPTH-1:0][CW_W-1:0] prefetch_q;
  logic [PREFETCH_PTR_W-1:0] prefetch_wr_ptr_q;
  logic [PREFETCH_PTR_W-1:0] prefetch_rd_ptr_q;
  logic [PREFETCH_CNT_W-1:0] prefetch_count_q;
  logic [PREFETCH_CNT_W-1:0] prefetch_push_count;
  logic [PREFETCH_PTR_W-1:0] direct_ptr;
  logic prefetch_pop_valid;
  logic prefetch_pop;
  logic [CW_W-1:0] prefetch_head;
  logic wr_due;
  logic wr_bypass;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic cas_rd_valid;
  logic target_push_ready;
  logic [WR_CNT_W-1:0] target_count;
  logic [PREFETCH_CNT_W-1:0] prefetch_fill;
  logic wr_late;
  /* verilator lint_on UNUSEDSIGNAL */

  // only the write latency fields of cfg are used here
  logic unused_cfg;
  burst_phases_t wr_burst;
  burst_phases_t wr_rotated;
  logic [NUM_SLOTS-1:0] wr_head_en;
  logic [NUM_SLOTS-1:0] wr_tail_en;
  burst_phases_t wrdata_d;
  logic wr_tail_valid_q;
  logic [SLOT_W-1:0] wr_tail_phase_q;
  burst_phases_t wr_tail_data_q;
  burst_phases_t wr_tail_kept;
  burst_phases_t wrdata_q;

  qs_rd_tag_t mrr_tag;
  qs_rd_tag_t tag_new;
  logic tag_push;
  qs_rd_tag_t tag_mem_q[TAG_DEPTH];
  logic [TAG_PTR_W-1:0] tag_wr_ptr_q;
  logic [TAG_PTR_W-1:0] tag_rd_ptr_q;
  logic [TAG_CNT_W-1:0] tag_count_q;
  qs_rd_tag_t tag_head;
  logic tag_pop;

  logic [SLOT_W-1:0] rd_count_q;
  burst_phases_t rd_acc_q;
  burst_phases_t rd_acc_kept;
  logic [CW_W-1:0] rd_burst_q;
  burst_phases_t rd_acc_d;
  burst_phases_t rd_burst_d;
  logic [RD_POS_W-1:0] rd_pos;
  logic rd_done;

  assign unused_cfg = ^cfg;

  // dfi cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  // command slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dfi_cmd <= '0;
    else dfi_cmd <= il_phy_slots;
  end

  // data commands sit in the cas slot only
  assign cas_wr_valid = il_phy_slots[SLOT_CAS].valid && (il_phy_slots[SLOT_CAS].cmd == CMD_WR);
  assign cas_rd_valid = il_phy_slots[SLOT_CAS].valid && (il_phy_slots[SLOT_CAS].cmd == CMD_RD);
  assign cas_mrr_valid = il_phy_slots[SLOT_CAS].valid && (il_phy_slots[SLOT_CAS].cmd == CMD_MRR);

  // write start phase
  // the WR reaches the DFI one cycle after it is seen here, hence the +1
  assign wr_start = WR_START_W'(SLOT_CAS) + WR_START_W'(cfg.timing.cwl)
      + WR_START_W'(cfg.timing.phy_wrlat);
  assign wr_target_new.cycle = cycle_q + 1'b1 + CYCLE_W'(wr_start[WR_START_W-1:SLOT_W]);
  assign wr_target_new.phase = wr_start[SLOT_W-1:0];

  qs_fifo #(
      .DEPTH(WR_DEPTH),
      .WIDTH($bits(wr_target_t))
  ) u_wr_target_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cas_wr_valid),
      .push_ready(target_push_ready),
      .push_data (wr_target_new),
      .pop_valid (target_pop_valid),
      .pop_ready (wr_due),
      .pop_data  (target_head),
      .count     (target_count)
  );

  // a burst that arrives in the cycle it is due bypasses the queue
  assign wr_due = target_pop_valid && (target_head.cycle == cycle_q + 1'b1);
  assign burst_queue_empty = !prefetch_pop_valid && !burst_inflight_q && (burst_ram_count_q == '0);
  assign wr_bypass = wr_due && burst_queue_empty;
  assign wr_late = wr_due && !prefetch_pop_valid && !(wr_bypass && ecc_phy_wr_valid);
  assign wr_burst = burst_phases_t'(prefetch_pop_valid ? prefetch_head : ecc_phy_wr_burst);

  // burst queue
  // a burst skips the ram while nothing older is there, even when an older
  // one lands from the ram in the same cycle, because the ram path takes
  // three cycles and a burst may arrive one cycle before its start, while a
  // burst sent to the ram has at least four older ones waiting and is due
  // late enough
  assign prefetch_fill = prefetch_count_q + PREFETCH_CNT_W'(burst_inflight_q);
  assign burst_accept = ecc_phy_wr_valid && !wr_bypass;
  assign burst_direct = burst_accept && (burst_ram_count_q == '0)
      && (prefetch_fill < PREFETCH_CNT_W'(PREFETCH_DEPTH));
  assign burst_ram_write = burst_accept && !burst_direct;
  assign burst_ram_read = (burst_ram_count_q != '0) && (prefetch_fill < PREFETCH_CNT_W'(PREFETCH_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_wr_ptr_q <= '0;
      burst_rd_ptr_q <= '0;
      burst_ram_count_q <= '0;
      burst_inflight_q <= 1'b0;
    end else begin
      if (burst_ram_write) burst_wr_ptr_q <= burst_wr_ptr_q + 1'b1;
      if (burst_ram_read) burst_rd_ptr_q <= burst_rd_ptr_q + 1'b1;
      if (burst_ram_write != burst_ram_read) begin
        burst_ram_count_q <= burst_ram_write ? burst_ram_count_q + 1'b1 : burst_ram_count_q - 1'b1;
      end
      burst_inflight_q <= burst_ram_read;
    end
  end

  qs_ram_1r1w #(
      .DEPTH(WR_DEPTH),
      .WIDTH(CW_W)
  ) u_wr_burst_ram (
      .clk    (clk),
      .wr_en  (burst_ram_write),
      .wr_addr(burst_wr_ptr_q),
      .wr_data(ecc_phy_wr_burst),
      .rd_en  (burst_ram_read),
      .rd_addr(burst_rd_ptr_q),
      .rd_data(burst_ram_data)
  );

  // prefetch, two pushes a cycle, the ram first
  assign prefetch_pop_valid = (prefetch_count_q != '0);
  assign prefetch_pop = wr_due && prefetch_pop_valid;
  assign prefetch_head = prefetch_q[prefetch_rd_ptr_q] & BURST_KEEP;
  assign prefetch_push_count = PREFETCH_CNT_W'(burst_inflight_q) + PREFETCH_CNT_W'(burst_direct);
  assign direct_ptr = prefetch_wr_ptr_q + PREFETCH_PTR_W'(burst_inflight_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_wr_ptr_q <= '0;
      prefetch_rd_ptr_q <= '0;
      prefetch_count_q <= '0;
    end else begin
      if (prefetch_push_count != '0) prefetch_wr_ptr_q <= prefetch_wr_ptr_q + PREFETCH_PTR_W'(prefetch_push_count);
      if (prefetch_pop) prefetch_rd_ptr_q <= prefetch_rd_ptr_q + 1'b1;
      if (prefetch_push_count != '0 || prefetch_pop) begin
        prefetch_count_q <= prefetch_count_q + prefetch_push_count - PREFETCH_CNT_W'(prefetch_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (burst_inflight_q) prefetch_q[prefetch_wr_ptr_q] <= burst_ram_data;
    if (burst_direct) prefetch_q[direct_ptr] <= ecc_phy_wr_burst;
  end

  assign wr_tail_kept = wr_tail_data_q & burst_phases_t'(BURST_KEEP);

  // phase i carries burst phase (i - start) mod 8 both in the first cycle and
  // in the straddled one, so one rotation serves both
  always_comb begin
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      wr_rotated[i] = wr_burst[SLOT_W'(i)-target_head.phase];
      wr_head_en[i] = wr_due && (SLOT_W'(i) >= target_head.phase);
      wr_tail_en[i] = wr_tail_valid_q && (SLOT_W'(i) < wr_tail_phase_q);
      if (wr_head_en[i]) wrdata_d[i] = wr_rotated[i];
      else if (wr_tail_en[i]) wrdata_d[i] = wr_tail_kept[i];
      else wrdata_d[i] = '0;
    end
  end

  // straddled remainder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_tail_valid_q <= 1'b0;
      wr_tail_phase_q <= '0;
    end else begin
      wr_tail_valid_q <= wr_due && (target_head.phase != '0);
      if (wr_due) wr_tail_phase_q <= target_head.phase;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_due) wr_tail_data_q <= wr_rotated;
  end

  // write phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dfi_wrdata_en <= '0;
    else dfi_wrdata_en <= wr_head_en | wr_tail_en;
  end

  always_ff @(posedge clk) begin
    wrdata_q <= wrdata_d;
  end

  assign dfi_wrdata = wrdata_q & burst_phases_t'(BURST_KEEP);

  // read tags in issue order; an MRR takes the cycle's cas slot, so one tag at most
  always_comb begin
    mrr_tag = '0;
    mrr_tag.dst = DST_MRR;
    mrr_tag.addr.rank = il_phy_slots[SLOT_CAS].rank;
    tag_push = cq_phy_rd_tag_valid || cas_mrr_valid;
    tag_new = cas_mrr_valid ? mrr_tag : cq_phy_rd_tag;
  end

  assign tag_head = tag_mem_q[tag_rd_ptr_q];
  assign tag_pop  = rd_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr_ptr_q <= '0;
      tag_rd_ptr_q <= '0;
      tag_count_q  <= '0;
    end else begin
      if (tag_push) tag_wr_ptr_q <= tag_wr_ptr_q + 1'b1;
      if (tag_pop) tag_rd_ptr_q <= tag_rd_ptr_q + 1'b1;
      if (tag_push != tag_pop) begin
        tag_count_q <= tag_push ? tag_count_q + 1'b1 : tag_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_push) tag_mem_q[tag_wr_ptr_q] <= tag_new;
  end

  assign rd_acc_kept = rd_acc_q & burst_phases_t'(BURST_KEEP);

  // read burst gathering
  // phases past the eighth belong to the next burst and only go to the
  // accumulator, so the completed burst keeps its own early phases
  always_comb begin
    rd_pos = RD_POS_W'(rd_count_q);
    rd_acc_d = rd_acc_kept;
    rd_burst_d = rd_acc_kept;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      if (dfi_rddata_valid[i]) begin
        if (rd_pos < RD_POS_W'(NUM_SLOTS)) rd_burst_d[rd_pos[SLOT_W-1:0]] = dfi_rddata[i];
        rd_acc_d[rd_pos[SLOT_W-1:0]] = dfi_rddata[i];
        rd_pos = rd_pos + 1'b1;
      end
    end
    rd_done = rd_pos[RD_POS_W-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_count_q <= '0;
    else if (dfi_rddata_valid != '0) rd_count_q <= rd_pos[SLOT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (dfi_rddata_valid != '0) rd_acc_q <= rd_acc_d;
  end

  // burst and tag out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_ecc_rd_valid <= 1'b0;
      phy_ip_mrr_valid <= 1'b0;
    end else begin
      phy_ecc_rd_valid <= rd_done && (tag_head.dst != DST_MRR);
      phy_ip_mrr_valid <= rd_done && (tag_head.dst == DST_MRR);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_done) begin
      rd_burst_q       <= CW_W'(rd_burst_d);
      phy_ecc_rd_tag   <= tag_head;
      phy_ip_mrr_data  <= rd_burst_d[0][MR_DATA_W-1:0];
    end
  end

  assign phy_ecc_rd_burst = rd_burst_q & BURST_KEEP;

  assign phy_idle = (rd_count_q == '0) && (tag_count_q == '0) && !target_pop_valid
      && burst_queue_empty && !wr_tail_valid_q && (dfi_wrdata_en == '0);

endmodule
