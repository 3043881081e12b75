  // admission probe, on with +qos_probe
  // a diagnostic, not a check: it prints METRIC lines per measurement window and fails nothing

  typedef struct {
    longint cycles;
    longint in_profile;
    longint level_sum;
    int level_min;
    int level_max;
    longint satisfied;
    longint wanting;
    longint ar_wait;
    longint head_rob_full;
    longint head_fifo_full;
    longint none_offered[NUM_SC];
    longint none_offered_in_profile[NUM_SC];
    longint rob_full[NUM_SC];
    longint rob_live[NUM_SC];
    longint rob_done[NUM_SC];
    longint queued[NUM_SC];
    longint fifo[NUM_SC];
    longint offered[NUM_SC];
    longint admitted[NUM_SC];
    longint refused_room[NUM_SC];
    longint refused_total[NUM_SC];
    longint refused_shared[NUM_SC];
    longint refused_quarter[NUM_SC];
    longint refused_tier[NUM_SC];
    longint refused_turn[NUM_SC];
  } qos_probe_t;

  qos_probe_t qos_probe[NUM_PORTS];
  longint qos_probe_total[NUM_SC];
  longint qos_probe_shared[NUM_SC];

  function automatic int qos_probe_ones(logic [2*ROB_DEPTH-1:0] bits, int bank);
    int n = 0;
    for (int e = 0; e < ROB_DEPTH; e++) n += int'(bits[bank*ROB_DEPTH+e]);
    return n;
  endfunction

  function automatic void qos_probe_clear();
    for (int p = 0; p < NUM_PORTS; p++) begin
      qos_probe[p] = '{default: 0};
      qos_probe[p].level_min = 32767;
      qos_probe[p].level_max = -32768;
    end
    for (int s = 0; s < NUM_SC; s++) begin
      qos_probe_total[s] = 0;
      qos_probe_shared[s] = 0;
    end
  endfunction

  function automatic void qos_probe_sample();
    logic [NUM_SC-1:0][NUM_PORTS-1:0] valid, grant, open, candidate;
    logic [NUM_SC-1:0][NUM_PORTS-1:0] total_full, shared_full;
    logic [NUM_PORTS-1:0][NUM_SC-1:0] rob_free;
    logic [NUM_PORTS-1:0][2*ROB_DEPTH-1:0] live, done;
    logic [NUM_PORTS-1:0] head_valid, head_sc, head_fire, head_push_ready;
    logic [NUM_PORTS-1:0][NUM_SC-1:0] push_ready;
    logic [NUM_PORTS-1:0][NUM_SC-1:0][3:0] fifo_count;
    logic [NUM_SC-1:0][NUM_PORTS-1:0][6:0] occupancy;
    logic [NUM_SC-1:0][6:0] total, shared, plain_cap;
    logic [NUM_SC-1:0][NUM_PORTS-1:0][4:0] reserve;

    for (int s = 0; s < NUM_SC; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        valid[s][p] = u_dut.u_qos_admit.hp_qa_rd_valid[p][s];
        grant[s][p] = u_dut.u_qos_admit.hp_qa_rd_ready[p][s];
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      open[0][p] = u_dut.u_qos_admit.g_sc[0].open[0][p];
      open[1][p] = u_dut.u_qos_admit.g_sc[1].open[0][p];
      candidate[0][p] = u_dut.u_qos_admit.g_sc[0].candidate[0][p];
      candidate[1][p] = u_dut.u_qos_admit.g_sc[1].candidate[0][p];
      occupancy[0][p] = 7'(u_dut.u_qos_admit.g_sc[0].occ_q[0][p]);
      occupancy[1][p] = 7'(u_dut.u_qos_admit.g_sc[1].occ_q[0][p]);
      reserve[0][p] = u_dut.u_qos_admit.reserve_q[0][p];
      reserve[1][p] = u_dut.u_qos_admit.reserve_q[0][p];
    end
    total[0] = 7'(u_dut.u_qos_admit.g_sc[0].total_q[0]);
    total[1] = 7'(u_dut.u_qos_admit.g_sc[1].total_q[0]);
    shared[0] = 7'(u_dut.u_qos_admit.g_sc[0].shared_q[0]);
    shared[1] = 7'(u_dut.u_qos_admit.g_sc[1].shared_q[0]);
    plain_cap[0] = 7'(u_dut.u_qos_admit.plain_cap_q[0]);
    plain_cap[1] = 7'(u_dut.u_qos_admit.plain_cap_q[0]);

    rob_free[0] = u_dut.g_port[0].u_read_return.bank_free;
    rob_free[1] = u_dut.g_port[1].u_read_return.bank_free;
    rob_free[2] = u_dut.g_port[2].u_read_return.bank_free;
    rob_free[3] = u_dut.g_port[3].u_read_return.bank_free;
    live[0] = u_dut.g_port[0].u_read_return.live_q;
    live[1] = u_dut.g_port[1].u_read_return.live_q;
    live[2] = u_dut.g_port[2].u_read_return.live_q;
    live[3] = u_dut.g_port[3].u_read_return.live_q;
    done[0] = u_dut.g_port[0].u_read_return.done_q;
    done[1] = u_dut.g_port[1].u_read_return.done_q;
    done[2] = u_dut.g_port[2].u_read_return.done_q;
    done[3] = u_dut.g_port[3].u_read_return.done_q;
    head_valid[0] = u_dut.g_port[0].u_host_port.rd_line_valid;
    head_valid[1] = u_dut.g_port[1].u_host_port.rd_line_valid;
    head_valid[2] = u_dut.g_port[2].u_host_port.rd_line_valid;
    head_valid[3] = u_dut.g_port[3].u_host_port.rd_line_valid;
    head_sc[0] = u_dut.g_port[0].u_host_port.rd_line.map.sc;
    head_sc[1] = u_dut.g_port[1].u_host_port.rd_line.map.sc;
    head_sc[2] = u_dut.g_port[2].u_host_port.rd_line.map.sc;
    head_sc[3] = u_dut.g_port[3].u_host_port.rd_line.map.sc;
    head_fire[0] = u_dut.g_port[0].u_host_port.alloc_fire;
    head_fire[1] = u_dut.g_port[1].u_host_port.alloc_fire;
    head_fire[2] = u_dut.g_port[2].u_host_port.alloc_fire;
    head_fire[3] = u_dut.g_port[3].u_host_port.alloc_fire;
    push_ready[0] = u_dut.g_port[0].u_host_port.rd_push_ready;
    push_ready[1] = u_dut.g_port[1].u_host_port.rd_push_ready;
    push_ready[2] = u_dut.g_port[2].u_host_port.rd_push_ready;
    push_ready[3] = u_dut.g_port[3].u_host_port.rd_push_ready;
    for (int s = 0; s < NUM_SC; s++) begin
      fifo_count[0][s] = 4'(u_dut.g_port[0].u_host_port.rd_fifo_count[s]);
      fifo_count[1][s] = 4'(u_dut.g_port[1].u_host_port.rd_fifo_count[s]);
      fifo_count[2][s] = 4'(u_dut.g_port[2].u_host_port.rd_fifo_count[s]);
      fifo_count[3][s] = 4'(u_dut.g_port[3].u_host_port.rd_fifo_count[s]);
    end

    for (int s = 0; s < NUM_SC; s++) begin
      qos_probe_total[s] += total[s];
      qos_probe_shared[s] += shared[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        total_full[s][p] = total[s] >= 7'(RQ_DEPTH);
        shared_full[s][p] = (occupancy[s][p] >= 7'(reserve[s][p])) && (shared[s] >= plain_cap[s]);
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      int level = int'($signed(u_dut.u_qos_admit.u_bucket.level_q[p]));
      bit in_profile = u_dut.u_qos_admit.bucket_in_profile_q[p];
      head_push_ready[p] = push_ready[p][head_sc[p]];
      qos_probe[p].cycles++;
      qos_probe[p].in_profile += in_profile;
      qos_probe[p].satisfied += u_dut.u_qos_admit.u_bucket.satisfied_q[p];
      qos_probe[p].wanting += u_dut.u_qos_admit.u_bucket.wanting[p];
      qos_probe[p].level_sum += level;
      if (level < qos_probe[p].level_min) qos_probe[p].level_min = level;
      if (level > qos_probe[p].level_max) qos_probe[p].level_max = level;
      qos_probe[p].ar_wait += (arvalid[p] && !arready[p]);
      if (head_valid[p] && !head_fire[p]) begin
        if (!head_push_ready[p]) qos_probe[p].head_fifo_full++;
        else if (!rob_free[p][head_sc[p]]) qos_probe[p].head_rob_full++;
      end
      for (int s = 0; s < NUM_SC; s++) begin
        qos_probe[p].rob_full[s] += !rob_free[p][s];
        qos_probe[p].rob_live[s] += qos_probe_ones(live[p], s);
        qos_probe[p].rob_done[s] += qos_probe_ones(live[p] & done[p], s);
        qos_probe[p].queued[s] += occupancy[s][p];
        qos_probe[p].fifo[s] += fifo_count[p][s];
        if (!valid[s][p]) begin
          qos_probe[p].none_offered[s]++;
          if (in_profile) qos_probe[p].none_offered_in_profile[s]++;
          continue;
        end
        qos_probe[p].offered[s]++;
        if (grant[s][p]) qos_probe[p].admitted[s]++;
        else if (!open[s][p]) begin
          qos_probe[p].refused_room[s]++;
          if (total_full[s][p]) qos_probe[p].refused_total[s]++;
          else if (shared_full[s][p]) qos_probe[p].refused_shared[s]++;
          else qos_probe[p].refused_quarter[s]++;
        end else if (!candidate[s][p]) qos_probe[p].refused_tier[s]++;
        else qos_probe[p].refused_turn[s]++;
      end
    end
  endfunction

  function automatic void qos_probe_print();
    real c;
    for (int s = 0; s < NUM_SC; s++)
      $display("METRIC qos_probe sc%0d read queue mean %0.1f shared %0.1f", s,
               real'(qos_probe_total[s]) / real'(qos_probe[0].cycles),
               real'(qos_probe_shared[s]) / real'(qos_probe[0].cycles));
    for (int p = 0; p < NUM_PORTS; p++) begin
      c = real'(qos_probe[p].cycles);
      $display("METRIC qos_probe p%0d cycles %0d in_profile %0.3f satisfied %0.3f wanting %0.3f level mean %0.1f min %0d max %0d ar_wait %0.3f head_rob_full %0.3f head_fifo_full %0.3f",
               p, qos_probe[p].cycles, real'(qos_probe[p].in_profile) / c, real'(qos_probe[p].satisfied) / c,
               real'(qos_probe[p].wanting) / c,
               real'(qos_probe[p].level_sum) / c, qos_probe[p].level_min, qos_probe[p].level_max,
               real'(qos_probe[p].ar_wait) / c, real'(qos_probe[p].head_rob_full) / c,
               real'(qos_probe[p].head_fifo_full) / c);
      for (int s = 0; s < NUM_SC; s++)
        $display("METRIC qos_probe p%0d sc%0d none_offered %0.3f (in profile %0.3f) rob_full %0.3f rob_live %0.1f rob_done %0.1f queued %0.1f fifo %0.1f offered %0.3f admitted %0.3f refused room %0.3f (total %0.3f shared %0.3f quarter %0.3f) tier %0.3f turn %0.3f",
                 p, s, real'(qos_probe[p].none_offered[s]) / c, real'(qos_probe[p].none_offered_in_profile[s]) / c,
                 real'(qos_probe[p].rob_full[s]) / c, real'(qos_probe[p].rob_live[s]) / c,
                 real'(qos_probe[p].rob_done[s]) / c, real'(qos_probe[p].queued[s]) / c,
                 real'(qos_probe[p].fifo[s]) / c,
                 real'(qos_probe[p].offered[s]) / c, real'(qos_probe[p].admitted[s]) / c,
                 real'(qos_probe[p].refused_room[s]) / c, real'(qos_probe[p].refused_total[s]) / c,
                 real'(qos_probe[p].refused_shared[s]) / c, real'(qos_probe[p].refused_quarter[s]) / c,
                 real'(qos_probe[p].refused_tier[s]) / c, real'(qos_probe[p].refused_turn[s]) / c);
    end
  endfunction

  initial begin
    if ($test$plusargs("qos_probe")) begin
      bit was_on = 1'b0;
      qos_probe_clear();
      forever begin
        @(negedge clk);
        if (window_on && rst_n) begin
          if (!was_on) qos_probe_clear();
          qos_probe_sample();
        end else if (was_on) begin
          qos_probe_print();
        end
        was_on = window_on && rst_n;
      end
    end
  end
