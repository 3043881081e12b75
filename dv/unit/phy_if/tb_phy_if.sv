module tb_phy_if;
  import qs_pkg::*;
  import qs_sch_pkg::*;

  localparam int unsigned RUN_CYCLES = 200000;
  localparam int unsigned WATCHDOG_CYCLES = 210000;
  localparam int unsigned NUM_EPOCHS = 16;
  localparam int unsigned FILL_CYCLES = 3000;
  localparam int unsigned FILL_RUN = 64;
  localparam int unsigned TAG_DEPTH = 64;

  typedef struct {
    logic [CW_W-1:0] burst;
    logic            mrr;
    qs_rd_tag_t      tag;
  } exp_read_t;

  typedef struct {
    longint unsigned cycle;
    logic [CW_W-1:0] burst;
  } ecc_burst_t;

  logic clk;
  logic rst_n;
  qs_cfg_t cfg;
  qs_dfi_cmd_t [NUM_SLOTS-1:0] il_phy_slots;
  logic cq_phy_rd_tag_valid;
  qs_rd_tag_t cq_phy_rd_tag;
  logic ecc_phy_wr_valid;
  logic [CW_W-1:0] ecc_phy_wr_burst;
  logic phy_ecc_rd_valid;
  logic [CW_W-1:0] phy_ecc_rd_burst;
  qs_rd_tag_t phy_ecc_rd_tag;
  logic phy_ip_mrr_valid;
  logic [MR_DATA_W-1:0] phy_ip_mrr_data;
  logic phy_idle;
  qs_dfi_cmd_t [NUM_SLOTS-1:0] dfi_cmd;
  logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_wrdata;
  logic [NUM_SLOTS-1:0] dfi_wrdata_en;
  logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] dfi_rddata;
  logic [NUM_SLOTS-1:0] dfi_rddata_valid;

  qs_phy_if u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .il_phy_slots       (il_phy_slots),
      .cq_phy_rd_tag_valid(cq_phy_rd_tag_valid),
      .cq_phy_rd_tag      (cq_phy_rd_tag),
      .ecc_phy_wr_valid   (ecc_phy_wr_valid),
      .ecc_phy_wr_burst   (ecc_phy_wr_burst),
      .phy_ecc_rd_valid   (phy_ecc_rd_valid),
      .phy_ecc_rd_burst   (phy_ecc_rd_burst),
      .phy_ecc_rd_tag     (phy_ecc_rd_tag),
      .phy_ip_mrr_valid   (phy_ip_mrr_valid),
      .phy_ip_mrr_data    (phy_ip_mrr_data),
      .phy_idle           (phy_idle),
      .dfi_cmd            (dfi_cmd),
      .dfi_wrdata         (dfi_wrdata),
      .dfi_wrdata_en      (dfi_wrdata_en),
      .dfi_rddata         (dfi_rddata),
      .dfi_rddata_valid   (dfi_rddata_valid)
  );

  int unsigned seed;
  longint unsigned cycle;
  longint unsigned read_latency;
  longint unsigned write_latency;
  bit traffic_on;
  bit in_reset;
  int unsigned reset_count;

  // tag fifo fill
  bit fill_mode;
  int unsigned fill_slot;
  int unsigned fill_run_left;
  int unsigned fill_gap_left;
  int unsigned fill_runs;
  int unsigned fill_max_pending;

  // models
  qs_dfi_cmd_t [NUM_SLOTS-1:0] slots_prev;
  longint unsigned last_rd_phase;
  longint unsigned last_wr_phase;
  longint unsigned last_ecc_cycle;
  logic [PHASE_DATA_W-1:0] exp_wrdata[longint unsigned];
  logic [PHASE_DATA_W-1:0] rd_schedule[longint unsigned];
  exp_read_t exp_reads[$];
  logic [CW_W-1:0] rd_bursts[$];
  ecc_burst_t ecc_queue[$];
  int unsigned reads_checked;
  int unsigned mrrs_checked;
  int unsigned write_phases_checked;
  int unsigned straddled_writes;
  int unsigned straddled_reads;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [CW_W-1:0] random_burst();
    logic [CW_W-1:0] burst;
    for (int w = 0; w < CW_W / 32; w++) burst[w*32+:32] = $urandom();
    return burst;
  endfunction

  function automatic qs_rd_tag_t random_tag();
    qs_rd_tag_t tag;
    tag = qs_rd_tag_t'({$urandom(), $urandom()});
    tag.dst = qs_rd_dst_e'($urandom_range(0, 2));
    return tag;
  endfunction

  // new timing per reset epoch
  task automatic pick_config();
    bit epoch_tight;
    int unsigned cwl;
    int unsigned wrlat;
    cfg = '0;
    epoch_tight = 1'($urandom_range(0, 1));
    // half the epochs sit at the smallest legal write latency, where a burst
    // arrives in the cycle it is due
    do begin
      cwl   = epoch_tight ? $urandom_range(20, 39) : $urandom_range(20, 255);
      wrlat = $urandom_range(0, 63);
    end while (cwl + wrlat < 32 || (epoch_tight && cwl + wrlat > 39));
    cfg.timing.cwl = NCK_W'(cwl);
    cfg.timing.phy_wrlat = 6'(wrlat);
    cfg.timing.cl = NCK_W'($urandom_range(20, 80));
    cfg.timing.phy_rdlat = NCK_W'($urandom_range(0, 40));
    write_latency = longint'(cwl + wrlat);
    read_latency = longint'(cfg.timing.cl) + longint'(cfg.timing.phy_rdlat);
  endtask

  // every burst ends 64 cycles after its RD, so runs of 64 back-to-back RDs
  // hold the tag FIFO at 63 and 64 entries in cycles without a pop
  task automatic pick_fill_config();
    int unsigned latency;
    pick_config();
    fill_slot = int'(SLOT_CAS);
    latency = $urandom_range(497 - fill_slot, 504 - fill_slot);
    cfg.timing.cl = NCK_W'(255);
    cfg.timing.phy_rdlat = NCK_W'(latency - 255);
    read_latency = longint'(latency);
    fill_run_left = FILL_RUN;
    fill_gap_left = 0;
  endtask

  task automatic clear_models();
    exp_wrdata.delete();
    rd_schedule.delete();
    exp_reads.delete();
    rd_bursts.delete();
    ecc_queue.delete();
    slots_prev = '0;
    last_rd_phase = 0;
    last_wr_phase = 0;
    last_ecc_cycle = 0;
  endtask

  // commands for the next cycle, each kind in its fixed slot and at most one cas
  task automatic drive_commands(longint unsigned next_cycle);
    qs_dfi_cmd_t [NUM_SLOTS-1:0] slots;
    bit rd_tag_valid;
    qs_rd_tag_t rd_tag;
    longint unsigned slot;
    int unsigned kind;
    longint unsigned phase;
    ecc_burst_t ecc;

    slots = '0;
    rd_tag_valid = 1'b0;
    rd_tag = '0;

    if (traffic_on && !fill_mode && $urandom_range(0, 99) < 80) begin
      slot = longint'(SLOT_CAS);
      kind = $urandom_range(0, 99);
      phase = 8 * (next_cycle + 1) + slot;
      if (kind < 45) begin
        if (phase >= last_rd_phase + 8 + $urandom_range(0, 1) * $urandom_range(0, 12)) begin
          slots[slot].valid = 1'b1;
          slots[slot].cmd = CMD_RD;
          slots[slot].rank = 1'($urandom());
          slots[slot].col = 7'($urandom());
          rd_tag_valid = 1'b1;
          rd_tag = random_tag();
          exp_reads.push_back('{burst: '0, mrr: 1'b0, tag: rd_tag});
          last_rd_phase = phase;
        end
      end else if (kind < 90) begin
        if (phase >= last_wr_phase + 8 + $urandom_range(0, 1) * $urandom_range(0, 12)) begin
          slots[slot].valid = 1'b1;
          slots[slot].cmd = CMD_WR;
          slots[slot].bg = 3'($urandom());
          last_wr_phase = phase;
          ecc.burst = random_burst();
          ecc.cycle = next_cycle + longint'($urandom_range(1, 4));
          if (ecc.cycle <= last_ecc_cycle) ecc.cycle = last_ecc_cycle + 1;
          last_ecc_cycle = ecc.cycle;
          ecc_queue.push_back(ecc);
          if ((phase + write_latency) % 8 != 0) straddled_writes++;
          for (int k = 0; k < NUM_SLOTS; k++) begin
            exp_wrdata[phase+write_latency+longint'(k)] = ecc.burst[k*PHASE_DATA_W+:PHASE_DATA_W];
          end
        end
      end else begin
        if (phase >= last_rd_phase + 8) begin
          slots[slot].valid = 1'b1;
          slots[slot].cmd = CMD_MRR;
          slots[slot].rank = 1'($urandom());
          slots[slot].mr_addr = 8'($urandom());
          exp_reads.push_back('{burst: '0, mrr: 1'b1, tag: '0});
          exp_reads[$].tag.dst = DST_MRR;
          exp_reads[$].tag.addr.rank = slots[slot].rank;
          last_rd_phase = phase;
        end
      end
    end

    // commands without data in the other slots
    if (traffic_on && $urandom_range(0, 99) < 20) begin
      slots[SLOT_PRE].valid = 1'b1;
      slots[SLOT_PRE].cmd = CMD_PRE;
      slots[SLOT_PRE].ba = 2'($urandom());
    end
    if (traffic_on && $urandom_range(0, 99) < 20) begin
      slots[SLOT_ACT].valid = 1'b1;
      slots[SLOT_ACT].cmd = CMD_ACT;
      slots[SLOT_ACT].row = ROW_W'($urandom());
    end

    if (traffic_on && fill_mode) begin
      if (fill_gap_left != 0) begin
        fill_gap_left--;
      end else begin
        slot = longint'(fill_slot);
        slots[slot].valid = 1'b1;
        slots[slot].cmd = CMD_RD;
        slots[slot].rank = 1'($urandom());
        slots[slot].col = 7'($urandom());
        rd_tag_valid = 1'b1;
        rd_tag = random_tag();
        exp_reads.push_back('{burst: '0, mrr: 1'b0, tag: rd_tag});
        last_rd_phase = 8 * (next_cycle + 1) + slot;
        fill_run_left--;
        if (fill_run_left == 0) begin
          fill_runs++;
          fill_run_left = ($urandom_range(0, 3) == 0) ? $urandom_range(40, FILL_RUN) : FILL_RUN;
          fill_gap_left = $urandom_range(1, 3);
        end
      end
      if (exp_reads.size() > fill_max_pending) fill_max_pending = exp_reads.size();
    end

    il_phy_slots <= slots;
    cq_phy_rd_tag_valid <= rd_tag_valid;
    cq_phy_rd_tag <= rd_tag;

    if (ecc_queue.size() != 0 && ecc_queue[0].cycle == next_cycle) begin
      ecc_phy_wr_valid <= 1'b1;
      ecc_phy_wr_burst <= ecc_queue[0].burst;
      void'(ecc_queue.pop_front());
    end else begin
      ecc_phy_wr_valid <= 1'b0;
      ecc_phy_wr_burst <= random_burst();
    end
  endtask

  // phy model: read bursts at a fixed latency
  task automatic respond(longint unsigned this_cycle);
    logic [NUM_SLOTS-1:0] valid;
    logic [NUM_SLOTS-1:0][PHASE_DATA_W-1:0] data;
    logic [CW_W-1:0] burst;
    longint unsigned start;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (dfi_cmd[s].valid && (dfi_cmd[s].cmd == CMD_RD || dfi_cmd[s].cmd == CMD_MRR)) begin
        burst = random_burst();
        start = 8 * this_cycle + longint'(s) + read_latency;
        if (start % 8 != 0) straddled_reads++;
        for (int k = 0; k < NUM_SLOTS; k++) rd_schedule[start+longint'(k)] = burst[k*PHASE_DATA_W+:PHASE_DATA_W];
        rd_bursts.push_back(burst);
      end
    end

    for (int i = 0; i < NUM_SLOTS; i++) begin
      valid[i] = rd_schedule.exists(8 * (this_cycle + 1) + longint'(i));
      data[i] = valid[i] ? rd_schedule[8*(this_cycle+1)+longint'(i)] : PHASE_DATA_W'($urandom());
      if (valid[i]) rd_schedule.delete(8 * (this_cycle + 1) + longint'(i));
    end
    dfi_rddata_valid <= valid;
    dfi_rddata <= data;
  endtask

  // checks of the cycle that just ended
  task automatic check_outputs(longint unsigned this_cycle);
    exp_read_t exp;
    longint unsigned phase;

    if (dfi_cmd !== slots_prev) $fatal(1, "cycle %0d: dfi_cmd differs from the previous te slots", this_cycle);
    slots_prev = il_phy_slots;

    for (int i = 0; i < NUM_SLOTS; i++) begin
      phase = 8 * this_cycle + longint'(i);
      if (exp_wrdata.exists(phase)) begin
        if (!dfi_wrdata_en[i]) $fatal(1, "cycle %0d phase %0d: write data missing", this_cycle, i);
        if (dfi_wrdata[i] !== exp_wrdata[phase]) begin
          $fatal(1, "cycle %0d phase %0d: write data %h, expected %h", this_cycle, i, dfi_wrdata[i],
                 exp_wrdata[phase]);
        end
        exp_wrdata.delete(phase);
        write_phases_checked++;
      end else if (dfi_wrdata_en[i]) begin
        $fatal(1, "cycle %0d phase %0d: unexpected write enable", this_cycle, i);
      end
    end

    if (phy_ecc_rd_valid && phy_ip_mrr_valid) $fatal(1, "cycle %0d: read burst and mrr together", this_cycle);
    if (phy_ecc_rd_valid || phy_ip_mrr_valid) begin
      if (exp_reads.size() == 0 || rd_bursts.size() == 0) $fatal(1, "cycle %0d: unexpected read burst", this_cycle);
      exp = exp_reads.pop_front();
      exp.burst = rd_bursts.pop_front();
      if (phy_ecc_rd_valid) begin
        if (exp.mrr) $fatal(1, "cycle %0d: mrr burst sent to ecc", this_cycle);
        if (phy_ecc_rd_tag !== exp.tag) $fatal(1, "cycle %0d: tag %h, expected %h", this_cycle, phy_ecc_rd_tag, exp.tag);
        if (phy_ecc_rd_burst !== exp.burst) $fatal(1, "cycle %0d: read burst mismatch", this_cycle);
        reads_checked++;
      end else begin
        if (!exp.mrr) $fatal(1, "cycle %0d: read burst sent to mrr", this_cycle);
        if (phy_ip_mrr_data !== exp.burst[MR_DATA_W-1:0]) $fatal(1, "cycle %0d: mrr data mismatch", this_cycle);
        mrrs_checked++;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (!in_reset && rst_n) begin
      check_outputs(cycle);
      respond(cycle);
      drive_commands(cycle + 1);
    end
  end

  task automatic idle_inputs();
    il_phy_slots <= '0;
    cq_phy_rd_tag_valid <= 1'b0;
    cq_phy_rd_tag <= '0;
    ecc_phy_wr_valid <= 1'b0;
    ecc_phy_wr_burst <= '0;
    dfi_rddata_valid <= '0;
    dfi_rddata <= '0;
  endtask

  task automatic do_reset(int unsigned length, bit fill = 1'b0);
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    clear_models();
    if (fill) pick_fill_config();
    else pick_config();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    in_reset = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    traffic_on = 1'b0;
    reads_checked = 0;
    mrrs_checked = 0;
    write_phases_checked = 0;
    straddled_writes = 0;
    straddled_reads = 0;
    reset_count = 0;
    fill_mode = 1'b0;
    fill_runs = 0;
    fill_max_pending = 0;
    idle_inputs();
    clear_models();
    pick_config();
    do_reset(4, 1'b1);

    // tag fifo at its limit
    traffic_on = 1'b1;
    fill_mode = 1'b1;
    repeat (FILL_CYCLES) @(negedge clk);
    traffic_on = 1'b0;
    repeat (80) @(negedge clk);
    fill_mode = 1'b0;
    if (exp_reads.size() != 0 || rd_bursts.size() != 0) begin
      $fatal(1, "tag FIFO fill not drained: %0d reads", exp_reads.size());
    end
    if (fill_runs < 20 || fill_max_pending < TAG_DEPTH) begin
      $fatal(1, "tag FIFO not filled: %0d runs, %0d pending", fill_runs, fill_max_pending);
    end
    do_reset($urandom_range(1, 5));
    traffic_on = 1'b1;

    // traffic with resets in mid-flight
    for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
      repeat (RUN_CYCLES / NUM_EPOCHS) @(negedge clk);
      if (epoch < NUM_EPOCHS - 1) begin
        do_reset($urandom_range(1, 5));
        reset_count++;
      end
    end

    // drain
    traffic_on = 1'b0;
    repeat (60) @(negedge clk);
    if (exp_wrdata.size() != 0 || exp_reads.size() != 0 || rd_bursts.size() != 0 || ecc_queue.size() != 0) begin
      $fatal(1, "not drained: %0d write phases, %0d reads", exp_wrdata.size(), exp_reads.size());
    end
    if (!phy_idle) $fatal(1, "phy_idle low after draining");
    $display("reads %0d, mrr %0d, write phases %0d, straddled writes %0d, straddled reads %0d, resets %0d",
             reads_checked, mrrs_checked, write_phases_checked, straddled_writes, straddled_reads, reset_count);
    $display("tag FIFO fill: %0d runs, %0d reads pending at most", fill_runs, fill_max_pending);
    if (reads_checked < 1000 || mrrs_checked < 50 || write_phases_checked < 8000) $fatal(1, "too little traffic checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
