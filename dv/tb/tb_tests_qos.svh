  // dram service per port, counted from the dfi by the owner of each line

  int line_owner[bit [33:0]];
  bit [NUM_PORTS-1:0] row_owners[bit [24:0]];
  bit [17:0] open_row[NUM_SC][NUM_BANKS];
  bit service_running;
  longint service_count[NUM_PORTS];
  longint act_count[NUM_PORTS];
  longint service_foreign;
  longint window_foreign;
  longint offered_cycles[NUM_PORTS];
  longint offered_window;
  longint r_beat_cycles[NUM_PORTS];
  longint ar_wait_cycles[NUM_PORTS];

  // ACTs to rows and bursts on lines of one port only, counted in every cycle
  longint own_act_total[NUM_PORTS];
  longint own_cas_total[NUM_PORTS];

  // write-to-read switches of the data bus, and the writes of one port, inside the window
  bit last_cas_write[NUM_SC];
  longint bus_turns;
  longint port_writes[NUM_PORTS];

  function automatic bit [24:0] row_key(bit sc, bit rank, bit [2:0] bg, bit [1:0] ba, bit [17:0] row);
    return {sc, rank, bg, ba, row};
  endfunction

  function automatic void own_line(int port, bit [33:0] line);
    tb_coord_t c = cfg.decode(line);
    bit [24:0] k = row_key(c.sc, c.rank, c.bg, c.ba, c.row);
    line_owner[line] = port;
    if (!row_owners.exists(k)) row_owners[k] = '0;
    row_owners[k][port] = 1'b1;
  endfunction

  function automatic void service_command(int s, qs_dfi_cmd_t c);
    int b = bank_index(int'(c.rank), int'(c.bg), int'(c.ba));
    if (c.cmd == CMD_ACT) begin
      bit [24:0] k = row_key(1'(s), c.rank, c.bg, c.ba, c.row);
      open_row[s][b] = c.row;
      bill_act(s, c);
      if (row_owners.exists(k) && $countones(row_owners[k]) == 1)
        for (int p = 0; p < NUM_PORTS; p++)
          if (row_owners[k][p]) begin
            own_act_total[p]++;
            if (window_on) act_count[p]++;
          end
    end
    if (c.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB}) bill_maintenance(s, c);
    if (c.cmd == CMD_SRX) bill_after_srx[s][c.rank] = 1'b1;
    if (c.cmd inside {CMD_RD, CMD_WR}) begin
      tb_coord_t k;
      bit [33:0] line;
      k.sc = 1'(s);
      k.rank = c.rank;
      k.bg = c.bg;
      k.ba = c.ba;
      k.row = open_row[s][b];
      k.col = c.col;
      line = cfg.encode(k);
      if (act_open[s][b] && line_owner.exists(line)) bill_guess[s][b][line_owner[line]]++;
      act_open[s][b] = 1'b0;
      if (line_owner.exists(line)) own_cas_total[line_owner[line]]++;
      if (window_on) begin
        if (line_owner.exists(line)) begin
          service_count[line_owner[line]]++;
          if (c.cmd == CMD_WR) port_writes[line_owner[line]]++;
        end else begin
          service_foreign++;
        end
        if (c.cmd == CMD_RD && last_cas_write[s]) bus_turns++;
      end
      last_cas_write[s] = (c.cmd == CMD_WR);
    end
  endfunction

  task automatic service_watch();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      bill_allowance_follow();
      for (int s = 0; s < NUM_SC; s++)
        for (int k = 0; k < NUM_SLOTS; k++) if (dfi_cmd[s][k].valid) service_command(s, dfi_cmd[s][k]);
      if (window_on) begin
        offered_window++;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (arvalid[p] || awvalid[p] || wvalid[p]) offered_cycles[p]++;
          if (rvalid[p] && rready[p]) r_beat_cycles[p]++;
          if (arvalid[p] && !arready[p]) ar_wait_cycles[p]++;
        end
      end
    end
  endtask

  // started before traffic, so every CAS of a window finds the row of its bank's ACT
  task automatic start_service_watch();
    if (service_running) return;
    service_running = 1'b1;
    bill_clear();
    fork
      service_watch();
    join_none
  endtask

  // A saturating port holds ARVALID, AWVALID or WVALID high in nearly every cycle, whatever the controller accepts,
  // and its master seldom keeps a queued request back at its own outstanding limit.
  function automatic void check_saturated(string metric, bit [NUM_PORTS-1:0] ports);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!ports[p]) continue;
      $display("METRIC %s p%0d held at the master's outstanding limit rd %0.3f wr %0.3f of the cycles (limits %0d and %0d)",
               metric, p, rd_held_fraction[p], wr_held_fraction[p], masters[p].max_rd_out, masters[p].max_wr_out);
      if (offered_fraction[p] < 0.98)
        note_fail($sformatf("%s p%0d saturation", metric, p), "a request offered in at least 98% of the cycles",
                  $sformatf("%0.3f", offered_fraction[p]));
      if (rd_held_fraction[p] > 0.02 || wr_held_fraction[p] > 0.02)
        note_fail($sformatf("%s p%0d outstanding limit", metric, p),
                  "a queued request held back by the master's outstanding limit in at most 2% of the cycles",
                  $sformatf("reads %0.3f, writes %0.3f", rd_held_fraction[p], wr_held_fraction[p]));
    end
  endfunction

  function automatic void check_census(string metric);
    if (window_foreign != 0)
      note_fail($sformatf("%s census", metric), "every RD and WR of the window on a line of a known port",
                $sformatf("%0d bursts on other lines", window_foreign));
  endfunction

  // RFM billing model: for each bank and port a lower and an upper bound of the billing count. An ACT adds one to
  // both bounds of the port when its row holds lines of that port only, and to the upper bound of every port with
  // lines in the row otherwise. A refresh lowers every count by its port's allowance and an RFM halves it, both
  // monotonic, so the bounds follow. The tests that use the model leave the scrub off, so source 4 holds no count
  // and no register shows a part of it. The row trackers follow the ACTs on the DFI exactly, because a tracker
  // request makes its bank a triggering bank.

  typedef enum int {
    BILL_NOBODY,
    BILL_SPLIT,
    BILL_UNKNOWN
  } bill_mode_e;

  localparam int unsigned BILL_COUNT_MAX = 255;
  localparam int BILL_TRACK_ENTRIES = 4;
  localparam int BILL_NEED_LAG = 3;
  // the controller follows a setting within 100 cycles of its APB write, which the model does not see
  localparam int BILL_ALLOWANCE_LAG = 128;

  // QOS_RAS.SCRUB_WEIGHT at its reset value, which no test changes
  localparam int BILL_SCRUB_WEIGHT = 1;

  // low and high bound the cycles billed to each port, count_low and count_high its sum S(p), and banks and
  // trackers count the triggering banks and those with a tracker need
  typedef struct {
    longint     cycle;
    int         sc;
    bill_mode_e mode;
    bit         exact;
    int         largest;
    int         guess;
    int         cycles;
    int         sources;
    int         banks;
    int         trackers;
    bit [NUM_PORTS-1:0][8:0] low;
    bit [NUM_PORTS-1:0][8:0] high;
    bit [NUM_PORTS-1:0][15:0] count_low;
    bit [NUM_PORTS-1:0][15:0] count_high;
    int         sum_low;
    int         sum_high;
  } bill_event_t;

  int unsigned bill_raa[NUM_SC][NUM_BANKS];
  int unsigned bill_low[NUM_SC][NUM_BANKS][NUM_PORTS];
  int unsigned bill_high[NUM_SC][NUM_BANKS][NUM_PORTS];
  bit [17:0] track_row[NUM_SC][NUM_BANKS][BILL_TRACK_ENTRIES];
  int unsigned track_estimate[NUM_SC][NUM_BANKS][BILL_TRACK_ENTRIES];
  longint bill_last_act[NUM_SC][NUM_BANKS];
  bit bill_after_srx[NUM_SC][NUM_RANKS];

  // refresh allowance from the settings, and the one before its last change
  int unsigned allowance_now[NUM_PORTS];
  int unsigned allowance_before[NUM_PORTS];
  longint allowance_changed;

  // largest source of the last billed RFM, -1 once the model cannot tell
  int bill_pointer[NUM_SC];

  // estimate for the report only: an ACT is given to the port of the next CAS to its bank
  int unsigned bill_guess[NUM_SC][NUM_BANKS][NUM_PORTS];
  bit act_open[NUM_SC][NUM_BANKS];
  bill_event_t bill_events[$];

  // the subchannels start running with every count and tracker clear
  function automatic void bill_clear();
    for (int s = 0; s < NUM_SC; s++) begin
      bill_pointer[s] = NUM_SRC - 1;
      for (int r = 0; r < NUM_RANKS; r++) bill_after_srx[s][r] = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bill_raa[s][b] = 0;
        bill_last_act[s][b] = -100;
        act_open[s][b] = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          bill_low[s][b][p] = 0;
          bill_high[s][b][p] = 0;
          bill_guess[s][b][p] = 0;
        end
        for (int e = 0; e < BILL_TRACK_ENTRIES; e++) begin
          track_row[s][b][e] = '0;
          track_estimate[s][b][e] = 0;
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      allowance_now[p] = 0;
      allowance_before[p] = 0;
    end
    allowance_changed = -1000;
    bill_allowance_follow();
    allowance_changed = -1000;
    bill_events.delete();
  endfunction

  // A(s) = floor(RH_RAA_DEC * w(s) / W), sampled every cycle
  function automatic void bill_allowance_follow();
    int unsigned weight_sum = BILL_SCRUB_WEIGHT;
    bit changed = 0;
    int unsigned next[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) weight_sum += int'(cfg.qos_port[p][3:0]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      next[p] = (weight_sum == 0) ? 0 : int'(cfg.raa_ref_dec) * int'(cfg.qos_port[p][3:0]) / weight_sum;
      if (next[p] != allowance_now[p]) changed = 1;
    end
    if (!changed) return;
    for (int p = 0; p < NUM_PORTS; p++) begin
      allowance_before[p] = allowance_now[p];
      allowance_now[p] = next[p];
    end
    allowance_changed = tb_cycle();
  endfunction

  function automatic void track_act(int s, int b, bit [17:0] row);
    int pick = 0;
    for (int e = 0; e < BILL_TRACK_ENTRIES; e++)
      if (track_estimate[s][b][e] != 0 && track_row[s][b][e] == row) begin
        if (track_estimate[s][b][e] < 65535) track_estimate[s][b][e]++;
        return;
      end
    for (int e = 1; e < BILL_TRACK_ENTRIES; e++) if (track_estimate[s][b][e] < track_estimate[s][b][pick]) pick = e;
    track_row[s][b][pick] = row;
    track_estimate[s][b][pick]++;
  endfunction

  function automatic int unsigned track_largest(int s, int b);
    int unsigned largest = 0;
    for (int e = 0; e < BILL_TRACK_ENTRIES; e++)
      if (track_estimate[s][b][e] > largest) largest = track_estimate[s][b][e];
    return largest;
  endfunction

  function automatic bit track_need(int s, int b);
    int unsigned largest = track_largest(s, b);
    return (cfg.row_req_level != 0 && largest >= cfg.row_req_level) ||
        (cfg.row_threshold != 0 && largest >= cfg.row_threshold);
  endfunction

  function automatic void bill_act(int s, qs_dfi_cmd_t c);
    int b = bank_index(int'(c.rank), int'(c.bg), int'(c.ba));
    bit [24:0] k = row_key(1'(s), c.rank, c.bg, c.ba, c.row);
    bit [NUM_PORTS-1:0] owners = row_owners.exists(k) ? row_owners[k] : '1;
    bit sure = 0;
    bit maybe = 0;
    if (bill_raa[s][b] < 1023) bill_raa[s][b]++;
    act_open[s][b] = 1'b1;
    bill_last_act[s][b] = tb_cycle();
    track_act(s, b, c.row);

    // a requester count at 255 halves the bank first, which the bounds decide only for a known requester at 255
    for (int p = 0; p < NUM_PORTS; p++)
      if (owners[p] && bill_high[s][b][p] >= BILL_COUNT_MAX) begin
        maybe = 1;
        if ($countones(owners) == 1 && bill_low[s][b][p] >= BILL_COUNT_MAX) sure = 1;
      end
    if (sure) begin
      bill_halve(s, b);
    end else if (maybe) begin
      for (int p = 0; p < NUM_PORTS; p++) bill_low[s][b][p] >>= 1;
    end
    for (int p = 0; p < NUM_PORTS; p++)
      if (owners[p]) begin
        if (bill_high[s][b][p] < BILL_COUNT_MAX) bill_high[s][b][p]++;
        if ($countones(owners) == 1) bill_low[s][b][p]++;
      end
  endfunction

  function automatic void bill_halve(int s, int b);
    for (int p = 0; p < NUM_PORTS; p++) begin
      bill_low[s][b][p] >>= 1;
      bill_high[s][b][p] >>= 1;
      bill_guess[s][b][p] >>= 1;
    end
  endfunction

  // within the lag of a change the refresh may use either allowance
  function automatic void bill_refresh_age(int s, int b);
    bit settled = tb_cycle() - allowance_changed > BILL_ALLOWANCE_LAG;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned most = allowance_now[p];
      int unsigned least = allowance_now[p];
      if (!settled && allowance_before[p] > most) most = allowance_before[p];
      if (!settled && allowance_before[p] < least) least = allowance_before[p];
      bill_low[s][b][p] = (bill_low[s][b][p] > most) ? bill_low[s][b][p] - most : 0;
      bill_high[s][b][p] = (bill_high[s][b][p] > least) ? bill_high[s][b][p] - least : 0;
      bill_guess[s][b][p] = (bill_guess[s][b][p] > allowance_now[p]) ? bill_guess[s][b][p] - allowance_now[p] : 0;
    end
  endfunction

  // first source of the set after the pointer, in the order 0, 1, 2, 3, 4, 0
  function automatic int bill_rotate(bit [NUM_SRC-1:0] tied, int pointer);
    for (int k = 1; k <= NUM_SRC; k++)
      if (tied[(pointer + k) % NUM_SRC]) return (pointer + k) % NUM_SRC;
    return -1;
  endfunction

  // the sources that may hold the largest sum, and the one that does when the bounds and pointer tell
  function automatic int bill_largest(longint low[NUM_PORTS], longint high[NUM_PORTS], int pointer,
                                      output bit [NUM_SRC-1:0] may);
    longint top_low = 0;
    bit exact = 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (low[p] > top_low) top_low = low[p];
      if (low[p] != high[p]) exact = 0;
    end
    may = '0;
    for (int p = 0; p < NUM_PORTS; p++) if (high[p] > 0 && high[p] >= top_low) may[p] = 1;
    if ($countones(may) == 1) begin
      for (int p = 0; p < NUM_PORTS; p++) if (may[p]) return p;
    end
    if (exact && pointer >= 0) return bill_rotate(may, pointer);
    return -1;
  endfunction

  // c(s) = floor(T * S(s) / S), and the cycles left go to the largest source
  function automatic void bill_split_exact(longint count[NUM_PORTS], int cycles, int largest,
                                           output int part[NUM_PORTS]);
    longint total = 0;
    int given = 0;
    for (int p = 0; p < NUM_PORTS; p++) total += count[p];
    for (int p = 0; p < NUM_PORTS; p++) begin
      part[p] = int'(longint'(cycles) * count[p] / total);
      given += part[p];
    end
    part[largest] += cycles - given;
  endfunction

  // the triggering banks are the covered banks with a need, from the RAA count or from the tracker
  function automatic void bill_maintenance(int s, qs_dfi_cmd_t c);
    int r = int'(c.rank);
    bit is_rfm = c.cmd inside {CMD_RFMAB, CMD_RFMSB};
    bit all_banks = c.cmd inside {CMD_REFAB, CMD_RFMAB};
    bit covered[NUM_BANKS];
    bit trigger[NUM_BANKS];
    bit any_trigger = 0;
    bit recent = 0;
    bit after_srx = 0;
    int banks = 0;
    int trackers = 0;
    longint low[NUM_PORTS];
    longint high[NUM_PORTS];
    longint covered_high[NUM_PORTS];
    bit [NUM_SRC-1:0] may;
    int cycles = int'(rfm_bill_cycles(c.cmd == CMD_RFMSB));
    bill_event_t e;
    for (int b = 0; b < NUM_BANKS; b++) begin
      covered[b] = 0;
      trigger[b] = 0;
    end
    for (int g = 0; g < NUM_BG; g++)
      for (int i = 0; i < NUM_BA; i++)
        if (all_banks || i == int'(c.ba)) covered[bank_index(r, g, i)] = 1;
    if (!is_rfm) begin
      if (c.cmd == CMD_REFAB && bill_after_srx[s][r]) begin
        after_srx = 1;
        bill_after_srx[s][r] = 0;
      end
      for (int b = 0; b < NUM_BANKS; b++)
        if (covered[b]) begin
          bill_raa[s][b] = (bill_raa[s][b] > cfg.raa_ref_dec) ? bill_raa[s][b] - cfg.raa_ref_dec : 0;
          if (!after_srx) bill_refresh_age(s, b);
        end
      return;
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      bit tracker = covered[b] && track_need(s, b);
      trigger[b] = tracker || (covered[b] && cfg.raaimt != 0 && bill_raa[s][b] >= cfg.raaimt);
      if (trigger[b]) begin
        any_trigger = 1;
        banks++;
      end
      if (tracker) trackers++;
      if (covered[b] && tb_cycle() - bill_last_act[s][b] < BILL_NEED_LAG) recent = 1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      low[p] = 0;
      high[p] = 0;
      covered_high[p] = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (covered[b]) covered_high[p] += bill_high[s][b][p];
        if (trigger[b]) begin
          low[p] += bill_low[s][b][p];
          high[p] += bill_high[s][b][p];
        end
      end
    end

    e.cycle = tb_cycle();
    e.sc = s;
    e.cycles = cycles;
    e.exact = 0;
    e.largest = -1;
    e.guess = -1;
    e.sources = 0;
    e.banks = banks;
    e.trackers = trackers;
    e.low = '0;
    e.high = '0;
    e.sum_low = 0;
    e.sum_high = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      e.count_low[p] = 16'(low[p]);
      e.count_high[p] = 16'(high[p]);
      if (high[p] > 0) e.sources++;
    end
    if (any_trigger) begin
      longint best = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint guess = 0;
        for (int b = 0; b < NUM_BANKS; b++) if (trigger[b]) guess += bill_guess[s][b][p];
        if (guess > best) begin
          best = guess;
          e.guess = p;
        end
      end
    end

    // an ACT to a covered bank in the last cycles may or may not count towards the need
    if (recent) begin
      e.mode = BILL_UNKNOWN;
      for (int p = 0; p < NUM_PORTS; p++) if (covered_high[p] > 0) e.high[p] = 9'(cycles);
      e.sum_high = cycles;
      bill_pointer[s] = -1;
    end else if (!any_trigger || e.sources == 0) begin
      e.mode = BILL_NOBODY;
      e.exact = 1;
    end else begin
      bit exact_counts = 1;
      bit someone = 0;
      int largest;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (low[p] != high[p]) exact_counts = 0;
        if (low[p] > 0) someone = 1;
      end
      e.mode = BILL_SPLIT;
      largest = bill_largest(low, high, bill_pointer[s], may);
      e.largest = largest;
      e.sum_low = someone ? cycles : 0;
      e.sum_high = cycles;
      if (exact_counts) begin
        // with the tie unresolved, any tied source may take the cycles left
        for (int p = 0; p < NUM_PORTS; p++) e.low[p] = 9'(cycles);
        for (int k = 0; k < NUM_PORTS; k++) begin
          int part[NUM_PORTS];
          if (largest >= 0 ? (k != largest) : !may[k]) continue;
          bill_split_exact(low, cycles, k, part);
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (e.low[p] > 9'(part[p])) e.low[p] = 9'(part[p]);
            if (e.high[p] < 9'(part[p])) e.high[p] = 9'(part[p]);
          end
        end
        e.exact = (largest >= 0);
      end else begin
        // c(p) rises with S(p) and falls with the other sums, and the largest source adds at most 4 cycles
        for (int p = 0; p < NUM_PORTS; p++) begin
          longint others_low = 0, others_high = 0;
          longint part_low, part_high;
          if (high[p] == 0) continue;
          for (int q = 0; q < NUM_PORTS; q++)
            if (q != p) begin
              others_low += low[q];
              others_high += high[q];
            end
          part_low = longint'(cycles) * low[p] / (low[p] + others_high + ((low[p] + others_high == 0) ? 1 : 0));
          part_high = longint'(cycles) * high[p] / (high[p] + others_low) + (may[p] ? NUM_SRC - 1 : 0);
          e.low[p] = 9'(part_low);
          e.high[p] = 9'((part_high > cycles) ? cycles : part_high);
        end
      end
      bill_pointer[s] = largest;
    end
    bill_events.push_back(e);

    for (int b = 0; b < NUM_BANKS; b++)
      if (covered[b]) begin
        bill_raa[s][b] = (bill_raa[s][b] > cfg.raaimt) ? bill_raa[s][b] - cfg.raaimt : 0;
        bill_halve(s, b);
        for (int k = 0; k < BILL_TRACK_ENTRIES; k++) track_estimate[s][b][k] = 0;
      end
  endfunction

  function automatic int unsigned rfm_bill_cycles(bit same_bank);
    int unsigned nck = same_bank ? int'(cfg.timing.rfmsb) : int'(cfg.timing.rfmab);
    int unsigned cycles = (nck + 7) / 8;
    return (cycles > 255) ? 255 : cycles;
  endfunction

  // Each RFM_BILL register must grow by the parts of the RFMs that the model gives its port, and the registers
  // together by the RFM time billed to any port. A bill reaches the registers RFM_BILL_LAG cycles after its RFM
  // is acknowledged, so an RFM within BILL_EDGE cycles of either set of reads may be counted on either side.
  localparam int BILL_EDGE = 64;

  function automatic void check_bills(string metric, bit [31:0] start_bill[NUM_PORTS], bit [31:0] end_bill[NUM_PORTS],
                                      longint t_start, longint t_end);
    longint low[NUM_PORTS], high[NUM_PORTS], seen[NUM_PORTS];
    longint sum_low = 0, sum_high = 0, sum_seen = 0;
    int counted[3] = '{default: 0};
    int guessed[NUM_PORTS];
    int inexact = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      low[p] = 0;
      high[p] = 0;
      guessed[p] = 0;
      seen[p] = longint'(end_bill[p] - start_bill[p]);
      sum_seen += seen[p];
    end
    foreach (bill_events[i]) begin
      bill_event_t e = bill_events[i];
      bit at_edge = (e.cycle < t_start + BILL_EDGE) || (e.cycle >= t_end - BILL_EDGE);
      if (e.cycle < t_start - BILL_EDGE || e.cycle >= t_end + BILL_EDGE) continue;
      counted[int'(e.mode)]++;
      if (!e.exact) inexact++;
      if (e.guess >= 0) guessed[e.guess]++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!at_edge) low[p] += longint'(e.low[p]);
        high[p] += longint'(e.high[p]);
      end
      if (!at_edge) sum_low += e.sum_low;
      sum_high += e.sum_high;
    end
    $display("METRIC %s rfm_model split %0d nobody %0d unknown %0d, %0d not decided exactly, bill %0d cycles",
             metric, counted[int'(BILL_SPLIT)], counted[int'(BILL_NOBODY)],
             counted[int'(BILL_UNKNOWN)], inexact, rfm_bill_cycles(cfg.ref_mode == REF_2X_SB));
    $display("METRIC %s rfm_model estimate, largest by the next CAS to each bank: p0 %0d p1 %0d p2 %0d p3 %0d", metric,
             guessed[0], guessed[1], guessed[2], guessed[3]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("METRIC %s rfm_bill_%0d %0d expected %0d to %0d", metric, p, seen[p], low[p], high[p]);
      if (seen[p] < low[p] || seen[p] > high[p])
        note_fail($sformatf("%s RFM_BILL_%0d", metric, p),
                  $sformatf("%0d to %0d cycles, from the ACTs to the triggering banks", low[p], high[p]),
                  $sformatf("%0d", seen[p]));
    end
    $display("METRIC %s rfm_bill all ports %0d expected %0d to %0d", metric, sum_seen, sum_low, sum_high);
    if (sum_seen < sum_low || sum_seen > sum_high)
      note_fail($sformatf("%s RFM_BILL sum", metric), $sformatf("%0d to %0d cycles", sum_low, sum_high),
                $sformatf("%0d", sum_seen));
  endfunction

  // Ports 0 to 2 read lines of rows of their own in rank 0 of sc0, one read every 8, 12 and 24 cycles, with the
  // closed page policy, so nearly every read is an ACT and the ACTs come in the proportion 3:2:1. Port 2 reads
  // bank groups 0 to 3 only, so its part of an RFM depends on which banks trigger it. The weights are 4:2:1:1,
  // so the refresh allowances differ. The bills are read with the rank idle and every RFM that it owed issued,
  // so no RFM falls near a read.
  localparam int SPLIT_BANKS = 8;
  localparam int SPLIT_ROWS = 8;
  localparam int SPLIT_WINDOW = 16000;
  localparam int SPLIT_SETTLE = 3000;
  localparam int SPLIT_QUEUED = 8;
  localparam int SPLIT_HOT_ROW = 5000;
  localparam int SPLIT_MIN_RFM = 8;

  bit split_stop;
  int split_running;

  task automatic paced_reads(int port, int period);
    int item = 0;
    split_running++;
    if (seed != 1) repeat ($urandom_range(period - 1)) @(posedge clk);
    while (!split_stop) begin
      tb_axi_txn t;
      repeat (period) @(posedge clk);
      if (masters[port].queued() >= SPLIT_QUEUED) continue;
      t = line_txn(1'b0, port_list[port][item%port_list[port].size()], '1, 8'(item % 4));
      item++;
      if (!locks.can_read(t)) continue;
      locks.take(t);
      masters[port].send(t);
    end
    split_running--;
  endtask

  task automatic split_phase(int period[3], output bit [31:0] after[NUM_PORTS], output longint rfm_cmds,
                             output longint acts[NUM_PORTS], output bit ok);
    bit [31:0] act_regs[NUM_PORTS];
    longint acts_start[NUM_PORTS];
    longint rfm_start = watch_total(CMD_RFMAB) + watch_total(CMD_RFMSB);
    for (int p = 0; p < NUM_PORTS; p++) acts_start[p] = own_act_total[p];
    split_stop = 0;
    split_running = 0;
    for (int p = 0; p < 3; p++) begin
      automatic int port = p;
      automatic int every = period[p];
      fork
        paced_reads(port, every);
      join_none
    end
    repeat (SPLIT_WINDOW) @(posedge clk);
    split_stop = 1;
    wait (split_running == 0);
    wait_all_idle();
    repeat (SPLIT_SETTLE) @(posedge clk);
    read_bills(after, act_regs, ok);
    rfm_cmds = watch_total(CMD_RFMAB) + watch_total(CMD_RFMSB) - rfm_start;
    for (int p = 0; p < NUM_PORTS; p++) acts[p] = own_act_total[p] - acts_start[p];
  endtask

  // The RFM_BILL growth of each port must equal the model's sum of its parts, and lie within the rounding bound
  // of the sum of x = T * S(p) / S over the RFMs. A part other than the largest is floor(x), so within one cycle
  // below x. The largest part is T less the others, so it lies above x by less than one cycle per other source.
  function automatic void judge_split(string label, bit tracker_phase, int first, int last,
                                      bit [31:0] start_bill[NUM_PORTS], bit [31:0] end_bill[NUM_PORTS],
                                      longint rfm_cmds, longint acts[NUM_PORTS]);
    longint seen[NUM_PORTS], low[NUM_PORTS], high[NUM_PORTS];
    longint largest_count[NUM_PORTS];
    real share[NUM_PORTS], share_low[NUM_PORTS], share_high[NUM_PORTS];
    longint sum_seen = 0, act_sum = 0, billed = 0;
    int wrong_mode = 0, inexact = 0, nobody = 0, wrong_trackers = 0;
    int banks = 0;
    int cycles = int'(rfm_bill_cycles(cfg.ref_mode == REF_2X_SB));
    for (int p = 0; p < NUM_PORTS; p++) begin
      seen[p] = longint'(end_bill[p] - start_bill[p]);
      sum_seen += seen[p];
      act_sum += acts[p];
      low[p] = 0;
      high[p] = 0;
      largest_count[p] = 0;
      share[p] = 0.0;
      share_low[p] = 0.0;
      share_high[p] = 0.0;
    end
    for (int i = first; i < last; i++) begin
      bill_event_t e = bill_events[i];
      longint total = 0;
      if (e.mode == BILL_NOBODY) nobody++;
      else billed += e.cycles;
      if (e.mode != BILL_SPLIT) wrong_mode++;
      if (!e.exact) inexact++;
      if (tracker_phase ? (e.trackers == 0) : (e.trackers != 0)) wrong_trackers++;
      banks += e.banks;
      if (e.largest >= 0) largest_count[e.largest]++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        low[p] += longint'(e.low[p]);
        high[p] += longint'(e.high[p]);
        total += longint'(e.count_low[p]);
      end
      if (total == 0 || !e.exact) continue;
      for (int p = 0; p < NUM_PORTS; p++) begin
        real part = real'(e.cycles) * real'(e.count_low[p]) / real'(total);
        share[p] += part;
        share_low[p] += part - ((p != e.largest && e.count_low[p] != 0) ? 1.0 : 0.0);
        share_high[p] += part + ((p == e.largest) ? real'(e.sources - 1) : 0.0);
      end
    end

    $display("METRIC %s rfm_commands %0d model split %0d nobody %0d, %0d not decided exactly, %0.1f triggering banks per RFM, bill %0d cycles",
             label, rfm_cmds, last - first - wrong_mode, nobody, inexact,
             (last == first) ? 0.0 : real'(banks) / real'(last - first), cycles);
    $display("METRIC %s allowance p0 %0d p1 %0d p2 %0d p3 %0d per refresh, RH_RAA_DEC %0d", label, allowance_now[0],
             allowance_now[1], allowance_now[2], allowance_now[3], cfg.raa_ref_dec);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("METRIC %s p%0d acts %0d (%0.4f of the ACTs) rfm_bill %0d (%0.4f of the bills) proportional %0.1f bound %0.1f to %0.1f model %0d to %0d largest in %0d RFMs",
               label, p, acts[p], (act_sum == 0) ? 0.0 : real'(acts[p]) / real'(act_sum), seen[p],
               (sum_seen == 0) ? 0.0 : real'(seen[p]) / real'(sum_seen), share[p], share_low[p], share_high[p],
               low[p], high[p], largest_count[p]);
      if (seen[p] < low[p] || seen[p] > high[p])
        note_fail($sformatf("%s RFM_BILL_%0d model", label, p), $sformatf(
                  "%0d to %0d cycles, the parts that the billing model gives the port", low[p], high[p]),
                  $sformatf("%0d", seen[p]));
      if (real'(seen[p]) < share_low[p] - 0.001 || real'(seen[p]) > share_high[p] + 0.001)
        note_fail($sformatf("%s RFM_BILL_%0d proportional", label, p), $sformatf(
                  "%0.1f to %0.1f cycles, the sum of T * S(p) / S within the rounding bound", share_low[p],
                  share_high[p]), $sformatf("%0d", seen[p]));
    end
    $display("METRIC %s rfm_bill all ports %0d, rfm_commands * T %0d, billed by the model %0d", label, sum_seen,
             rfm_cmds * cycles, billed);
    if (sum_seen != rfm_cmds * cycles)
      note_fail($sformatf("%s RFM_BILL sum", label), $sformatf("%0d cycles, %0d RFMs of %0d cycles", rfm_cmds * cycles,
                                                               rfm_cmds, cycles), $sformatf("%0d", sum_seen));

    // scenario
    if (rfm_cmds < SPLIT_MIN_RFM)
      note_fail($sformatf("%s scenario", label), $sformatf("at least %0d RFMs", SPLIT_MIN_RFM),
                $sformatf("%0d", rfm_cmds));
    if (rfm_cmds != longint'(last - first))
      note_fail($sformatf("%s scenario", label), $sformatf("%0d RFMs seen by the billing model", rfm_cmds),
                $sformatf("%0d", last - first));
    if (wrong_mode != 0 || inexact != 0 || nobody != 0)
      note_fail($sformatf("%s scenario", label), "every RFM split by the model into known parts",
                $sformatf("%0d billed to nobody or not known, %0d not decided exactly", wrong_mode, inexact));
    if (wrong_trackers != 0)
      note_fail($sformatf("%s scenario", label), tracker_phase ? "a tracker bank among the triggering banks of every RFM" :
                "no tracker bank among the triggering banks", $sformatf("%0d RFMs otherwise", wrong_trackers));
  endfunction

  // Refresh allowance changes take effect within 100 cycles, so they are written just after a REFab of rank 0.
  task automatic wait_refab_rank0();
    longint refab = watch_refab[0][0];
    longint t_start = tb_cycle();
    while (watch_refab[0][0] == refab && tb_cycle() - t_start < 4000) @(posedge clk);
    if (watch_refab[0][0] == refab) note_fail("rh_billing_tracker scenario", "a REFab of rank 0 within 4000 cycles", "none");
  endtask

  task automatic test_rh_billing_split();
    int weight[NUM_PORTS] = '{4, 2, 1, 1};
    int period[3] = '{8, 12, 24};
    bit [31:0] start_bill[NUM_PORTS], mid_bill[NUM_PORTS], end_bill[NUM_PORTS];
    bit [31:0] act_regs[NUM_PORTS];
    bit ok_start, ok_mid, ok_end;
    longint rfm_cmds;
    longint acts[NUM_PORTS];
    int first;
    int unsigned estimate = 0;
    int unsigned raa = 0;

    // the tracker never asks, so every RFM comes from RAA counts
    set_weights(weight);
    cfg.page_policy = PAGE_CLOSED;
    cfg.raaimt = 10'd16;
    cfg.raammt = 10'd48;
    cfg.raa_ref_dec = 10'd10;
    cfg.row_req_level = 16'hFFFF;
    cfg.row_threshold = 16'hFFFF;
    start_watch();
    bring_up();
    start_service_watch();
    for (int p = 0; p < 3; p++) begin
      int groups = (p == 2) ? SPLIT_BANKS / 2 : SPLIT_BANKS;
      port_list[p].delete();
      for (int k = 0; k < groups * SPLIT_ROWS * 4; k++) begin
        bit [33:0] l = coord_line(1'b0, 1'b0, 3'(k % groups), 2'd0, 18'(3000 + 100 * p + (k / groups) % SPLIT_ROWS),
                                  7'(k / (groups * SPLIT_ROWS)));
        preload_line(l, random_line_data());
        own_line(p, l);
        port_list[p].push_back(l);
      end
    end
    set_outstanding(16, 16);
    read_bills(start_bill, act_regs, ok_start);
    first = bill_events.size();
    split_phase(period, mid_bill, rfm_cmds, acts, ok_mid);
    for (int b = 0; b < NUM_BANKS; b++) if (bill_raa[0][b] > raa) raa = bill_raa[0][b];
    if (raa >= cfg.raaimt)
      note_fail("rh_billing_split scenario", $sformatf("every RAA count below RAAIMT %0d with the rank idle",
                                                       cfg.raaimt), $sformatf("%0d", raa));
    judge_split("rh_billing_split", 1'b0, first, bill_events.size(), start_bill, mid_bill, rfm_cmds, acts);

    // Port 0 now reads one hot row of bank group 0, which ports 1 and 2 also read, and only its tracker can ask,
    // because RAAIMT is out of reach. The larger RH_RAA_DEC raises the allowances to 28, 14 and 7, about what
    // ports 1 and 2 place in the hot bank between refreshes. The device models take the new levels with the
    // controller idle.
    for (int b = 0; b < NUM_BANKS; b++) if (track_largest(0, b) > estimate) estimate = track_largest(0, b);
    wait_refab_rank0();
    cfg.raaimt = 10'd1000;
    cfg.raammt = 10'd1023;
    cfg.raa_ref_dec = 10'd64;
    cfg.row_req_level = 16'd40;
    cfg.row_threshold = 16'd48;
    if (estimate >= cfg.row_req_level)
      note_fail("rh_billing_tracker scenario", $sformatf("every tracker estimate below the new ROW_REQ_LEVEL %0d",
                                                         cfg.row_req_level), $sformatf("%0d", estimate));
    apb_drv.write_ok(REG_RH_RAA, {6'd0, cfg.raammt, 6'd0, cfg.raaimt});
    apb_drv.write_ok(REG_RH_RAA_DEC, {22'd0, cfg.raa_ref_dec});
    apb_drv.write_ok(REG_RH_ROW, {cfg.row_threshold, cfg.row_req_level});
    dram_cfg = cfg.dram_cfg();
    port_list[0].delete();
    for (int k = 0; k < 64; k++) begin
      bit [33:0] l = coord_line(1'b0, 1'b0, 3'd0, 2'd0, 18'(SPLIT_HOT_ROW), 7'(k));
      preload_line(l, random_line_data());
      own_line(0, l);
      port_list[0].push_back(l);
    end
    repeat (BILL_ALLOWANCE_LAG) @(posedge clk);
    first = bill_events.size();
    split_phase(period, end_bill, rfm_cmds, acts, ok_end);
    $display("METRIC rh_billing_tracker hot bank acts %0d, largest tracker estimate before the phase %0d",
             watch_bank_acts[0][bank_index(0, 0, 0)], estimate);
    judge_split("rh_billing_tracker", 1'b1, first, bill_events.size(), mid_bill, end_bill, rfm_cmds, acts);
    bills_readable(ok_start && ok_mid && ok_end);
    end_watch();
    end_checks();
  endtask

  // Weighted max-min shares of a delivered rate in lines per cycle: each port in among takes its weight's part,
  // a port's AXI intake of one line per cycle caps it, and what a capped port cannot take goes to the others
  // by weight. A port that exceeds its cap at one level exceeds it at every higher one, so all of them are
  // capped together before the rest is shared again.
  function automatic void max_min_shares(real rate, int weight[NUM_PORTS], bit [NUM_PORTS-1:0] among,
                                         output real share[NUM_PORTS]);
    bit [NUM_PORTS-1:0] open = among;
    real left = rate;
    real given[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) given[p] = 0.0;
    for (int round = 0; round < NUM_PORTS && open != '0; round++) begin
      int weight_sum = 0;
      bit capped = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) if (open[p]) weight_sum += weight[p];
      if (weight_sum == 0) break;
      for (int p = 0; p < NUM_PORTS; p++)
        if (open[p] && left * real'(weight[p]) / real'(weight_sum) > 1.0) begin
          given[p] = 1.0;
          open[p] = 1'b0;
          capped = 1'b1;
        end
      if (capped) begin
        left = rate;
        for (int p = 0; p < NUM_PORTS; p++) if (among[p] && !open[p]) left -= given[p];
        continue;
      end
      for (int p = 0; p < NUM_PORTS; p++) if (open[p]) given[p] = left * real'(weight[p]) / real'(weight_sum);
      open = '0;
    end
    for (int p = 0; p < NUM_PORTS; p++) share[p] = (rate <= 0.0) ? 0.0 : given[p] / rate;
  endfunction

  // as judge_shares, against shares given by the caller
  function automatic void judge_expected(string metric, longint count[NUM_PORTS], real expected[NUM_PORTS], real rate,
                                         bit [NUM_PORTS-1:0] among, bit [NUM_PORTS-1:0] judged);
    longint total = 0;
    $display("METRIC %s utilization sc0 %0.3f sc1 %0.3f lines_per_cycle %0.3f", metric, u_sc0_mon.utilization(),
             u_sc1_mon.utilization(), rate);
    for (int p = 0; p < NUM_PORTS; p++) if (among[p]) total += count[p];
    for (int p = 0; p < NUM_PORTS; p++) begin
      real measured;
      if (!among[p]) continue;
      measured = (total == 0) ? 0.0 : real'(count[p]) / real'(total);
      $display("METRIC %s p%0d %0.4f share %0.4f bursts %0d offered %0.3f r_busy %0.3f ar_wait %0.3f", metric, p,
               measured, expected[p], count[p], offered_fraction[p], real'(r_beats[p]) / real'(counted_cycles),
               real'(ar_waits[p]) / real'(counted_cycles));
      if (judged[p] && (measured - expected[p] > 0.05 * expected[p] || expected[p] - measured > 0.05 * expected[p]))
        note_fail($sformatf("%s p%0d", metric, p), $sformatf("max-min share %0.4f within 5%% (%0.4f to %0.4f)",
                                                             expected[p], 0.95 * expected[p], 1.05 * expected[p]),
                  $sformatf("%0.4f (%0d of %0d bursts)", measured, count[p], total));
    end
    check_saturated(metric, among);
    check_census(metric);
  endfunction

  // Ports 2 and 3 take turns in 32 banks, each rereading its own row of every bank, with one read at a time per
  // bank, so nearly every access of either needs an ACT. Ports 0 and 1 stream. The shares are counted in the cost
  // of service that the share buckets bill: a burst, plus the RFM time in RFM_BILL. An ACT reaches the hammer
  // buckets only, so it is not counted. Every transfer is a read, so no turnaround is forced, and a WR in the
  // window fails the test. Each streaming port must keep at least 90% of its configured share of the cost of all
  // four ports. A first phase with ports 2 and 3 streaming too gives each of ports 0 and 1 its baseline rate, and
  // the turns must leave it 90% of that.
  localparam int ALT_BANKS = 32;
  localparam int ALT_LINES = 32;

  // rank, the two bank indexes taken in every group, and the first row, drawn on every seed but 1
  bit alt_rank;
  bit [1:0] alt_ba[2];
  int alt_row;
  bit [33:0] alt_lines[ALT_BANKS][NUM_PORTS][$];

  function automatic bit alt_bank(qs_dfi_cmd_t c);
    return c.rank == alt_rank && (c.ba == alt_ba[0] || c.ba == alt_ba[1]);
  endfunction

  task automatic alternate_rows(int k, bit drawn);
    int i = drawn ? $urandom_range(ALT_LINES - 1) : 0;
    if (drawn) repeat ($urandom_range(63)) @(posedge clk);
    while (!perf_stop) begin
      for (int p = 2; p < NUM_PORTS; p++) begin
        tb_axi_txn t;
        read_line(p, alt_lines[k][p][i%ALT_LINES], t);
      end
      i++;
    end
  endtask

  task automatic test_qos_row_alternate();
    int weight[NUM_PORTS] = '{4, 2, 1, 1};
    longint count[NUM_PORTS];
    longint baseline[NUM_PORTS];
    longint acts_before[NUM_PORTS];
    longint acts[NUM_PORTS];
    longint writes_before = 0;
    longint writes = 0;
    bit [31:0] rfm_before[NUM_PORTS], rfm_after[NUM_PORTS];
    bit [31:0] act_before[NUM_PORTS], act_after[NUM_PORTS];
    bit ok_before, ok_after;
    longint rfm_cycles[NUM_PORTS];
    real cost[NUM_PORTS];
    real total = 0.0;
    longint bursts = 0;
    int weight_sum = 0;
    int alt_acts = 0;
    int alt_reads = 0;
    bit drawn = (seed != 1);
    int col_shift = drawn ? $urandom_range(ALT_LINES - 1) : 0;
    alt_rank = drawn ? 1'($urandom_range(1)) : 1'b0;
    alt_ba[0] = drawn ? 2'($urandom_range(3)) : 2'd2;
    alt_ba[1] = alt_ba[0] + (drawn ? 2'($urandom_range(1, 3)) : 2'd1);
    alt_row = drawn ? $urandom_range(1024, 60000) : 4000;
    $display("METRIC share_row_alternate rank %0d banks %0d and %0d of every group, rows %0d and %0d", alt_rank,
             alt_ba[0], alt_ba[1], alt_row + 2, alt_row + 3);
    set_weights(weight);
    bring_up();
    start_service_watch();
    preload_streams();
    for (int k = 0; k < ALT_BANKS; k++) begin
      for (int p = 2; p < NUM_PORTS; p++) begin
        alt_lines[k][p].delete();
        for (int c = 0; c < ALT_LINES; c++) begin
          bit [33:0] l = coord_line(1'(k % 2), alt_rank, 3'((k / 2) % 8), alt_ba[k / 16], 18'(alt_row + p),
                                    7'(4 * (c + col_shift) + p));
          preload_line(l, random_line_data());
          own_line(p, l);
          alt_lines[k][p].push_back(l);
        end
      end
    end
    set_outstanding(16, 16);

    // baseline, all four ports streaming
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_mode[p] = PM_READ;
      port_depth[p] = 4;
    end
    start_drivers();
    repeat (SHARE_WARM) @(posedge clk);
    count_window(SHARE_WINDOW, baseline);
    judge_shares("share_row_alternate_baseline", baseline, weight, 4'hF, 4'h0);
    stop_drivers();

    // ports 2 and 3 take turns
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_mode[p] = (p < 2) ? PM_READ : PM_IDLE;
      port_depth[p] = 4;
    end
    start_drivers();
    for (int k = 0; k < ALT_BANKS; k++) begin
      automatic int bank = k;
      fork
        alternate_rows(bank, drawn);
      join_none
    end
    repeat (SHARE_WARM) @(posedge clk);
    trace_start();
    read_bills(rfm_before, act_before, ok_before);
    for (int p = 0; p < NUM_PORTS; p++) begin
      acts_before[p] = act_count[p];
      writes_before += port_writes[p];
    end
    count_window(SHARE_WINDOW, count);
    for (int p = 0; p < NUM_PORTS; p++) begin
      acts[p] = act_count[p] - acts_before[p];
      writes += port_writes[p];
    end
    writes -= writes_before;
    read_bills(rfm_after, act_after, ok_after);
    trace_on = 1'b0;
    stop_drivers();
    bills_readable(ok_before && ok_after);

    // reads of the alternating rows, and the ACTs that opened them
    for (int sc = 0; sc < NUM_SC; sc++) begin
      bit [17:0] row_now[NUM_BANKS];
      foreach (row_now[b]) row_now[b] = '1;
      foreach (trace[sc][i]) begin
        qs_dfi_cmd_t c = trace[sc][i].cmd;
        int b = bank_index(int'(c.rank), int'(c.bg), int'(c.ba));
        bit on_alt_row;
        if (!alt_bank(c) || !(c.cmd inside {CMD_ACT, CMD_RD})) continue;
        if (c.cmd == CMD_ACT) row_now[b] = c.row;
        on_alt_row = (row_now[b] == 18'(alt_row + 2)) || (row_now[b] == 18'(alt_row + 3));
        if (c.cmd == CMD_ACT && on_alt_row) alt_acts++;
        if (c.cmd == CMD_RD && on_alt_row) alt_reads++;
      end
    end

    // RFM_BILL is read just before and after the window, so an RFM billed during the reads may fall on either side
    for (int p = 0; p < NUM_PORTS; p++) begin
      rfm_cycles[p] = longint'(rfm_after[p] - rfm_before[p]);
      cost[p] = real'(count[p]) + real'(rfm_cycles[p]);
      total += cost[p];
      bursts += count[p];
      weight_sum += weight[p];
    end
    $display("METRIC share_row_alternate utilization sc0 %0.3f sc1 %0.3f", u_sc0_mon.utilization(),
             u_sc1_mon.utilization());
    for (int p = 0; p < NUM_PORTS; p++) begin
      real measured = (total == 0.0) ? 0.0 : cost[p] / total;
      real share = real'(weight[p]) / real'(weight_sum);
      $display("METRIC share_row_alternate p%0d cost %0.4f share %0.4f bursts %0d (%0.4f of bursts) rfm_cycles %0d acts %0d act_bill %0d per_cycle %0.3f offered %0.3f%s",
               p, measured, share, count[p], (bursts == 0) ? 0.0 : real'(count[p]) / real'(bursts), rfm_cycles[p],
               acts[p], act_after[p] - act_before[p], real'(count[p]) / real'(SHARE_WINDOW), offered_fraction[p],
               (p < 2) ? " target 0.90 of share" : "");
      if (p < 2 && measured < 0.90 * share)
        note_fail($sformatf("share_row_alternate p%0d", p), $sformatf("at least 0.90 of its share %0.4f, %0.4f", share,
                                                                      0.90 * share),
                  $sformatf("%0.4f of the cost (%0d bursts, %0d RFM cycles, of %0.0f)", measured, count[p],
                            rfm_cycles[p], total));
    end
    if (writes != 0)
      note_fail("share_row_alternate reads only", "no WR in the window, so no turnaround is billed",
                $sformatf("%0d", writes));
    for (int p = 0; p < 2; p++) begin
      real rate = real'(count[p]) / real'(SHARE_WINDOW);
      real base_rate = real'(baseline[p]) / real'(SHARE_WINDOW);
      $display("METRIC share_row_alternate p%0d per_cycle %0.4f baseline %0.4f ratio %0.3f target 0.90", p, rate,
               base_rate, (base_rate == 0.0) ? 0.0 : rate / base_rate);
      if (rate < 0.90 * base_rate)
        note_fail($sformatf("share_row_alternate p%0d against streaming neighbours", p),
                  $sformatf("at least 0.90 of the baseline %0.4f bursts per cycle, %0.4f", base_rate, 0.90 * base_rate),
                  $sformatf("%0.4f (%0d bursts against %0d)", rate, count[p], baseline[p]));
    end
    $display("METRIC share_row_alternate alternating reads %0d acts %0d", alt_reads, alt_acts);
    check_saturated("share_row_alternate", 4'h3);
    check_census("share_row_alternate");
    need_reached("share_row_alternate: reads of the alternating rows in the window", alt_reads, 1000);
    need_reached("share_row_alternate: ACTs of the alternating rows, one per read", alt_acts, alt_reads * 9 / 10);
    end_checks();
  endtask

  function automatic void report_latency(string metric, int samples[$]);
    int p50, p99, worst;
    latency_stats(samples, p50, p99, worst);
    $display("METRIC %s p50 %0d p99 %0d max %0d samples %0d cycles", metric, p50, p99, worst, samples.size());
  endfunction

  // forced turnarounds: port 3 loops on a one-byte write and a read of the same line on eight lines at once,
  // while ports 0 to 2 saturate with reads; their shares among themselves are judged at 4:2:1

  bit turn_stop;
  longint turn_loops;

  task automatic turnaround_loop(bit [33:0] line);
    while (!turn_stop) begin
      tb_axi_txn w, r;
      write_line(3, line, 64'h1 << $urandom_range(63), w);
      read_line(3, line, r);
      turn_loops++;
    end
  endtask

  task automatic test_qos_turnaround();
    int weight[NUM_PORTS] = '{4, 2, 1, 1};
    longint count[NUM_PORTS];
    longint loops_before, turns_before, writes_before;
    longint loops, turns, writes;
    bit [33:0] lines[$];
    bit drawn = (seed != 1);
    int first_row = drawn ? $urandom_range(1024, 60000) : 2000;
    set_weights(weight);
    bring_up();
    start_service_watch();
    preload_streams();

    // two lines in each rank of each subchannel, in banks and columns drawn on every seed but 1
    for (int i = 0; i < 8; i++) begin
      bit [33:0] l = drawn ? coord_line(1'(i % 2), 1'((i / 2) % 2), 3'($urandom_range(7)), 2'($urandom_range(3)),
                                        18'(first_row + i), 7'($urandom_range(127)))
                           : coord_line(1'(i % 2), 1'((i / 2) % 2), 3'(2 * i + 1), 2'(i % 4), 18'(first_row + i),
                                        7'(9 * i));
      tb_coord_t c = cfg.decode(l);
      $display("METRIC share_turnaround p3 line %0d sc%0d rank %0d bg %0d ba %0d row %0d col %0d", i, c.sc, c.rank,
               c.bg, c.ba, c.row, c.col);
      preload_line(l, random_line_data());
      own_line(3, l);
      lines.push_back(l);
    end
    set_outstanding(16, 16);
    for (int p = 0; p < 3; p++) begin
      port_mode[p] = PM_READ;
      port_depth[p] = 4;
    end
    port_mode[3] = PM_IDLE;
    start_drivers();
    turn_stop = 0;
    turn_loops = 0;
    foreach (lines[i]) begin
      automatic bit [33:0] l = lines[i];
      automatic int delay = drawn ? $urandom_range(31) : 0;
      fork
        begin
          repeat (delay) @(posedge clk);
          turnaround_loop(l);
        end
      join_none
    end
    repeat (SHARE_WARM) @(posedge clk);
    sb[3].latency.delete();
    loops_before = turn_loops;
    turns_before = bus_turns;
    writes_before = port_writes[3];
    share_window("share_turnaround", weight, 4'h7, 4'h7, 4'h0, count);
    loops = turn_loops - loops_before;
    turns = bus_turns - turns_before;
    writes = port_writes[3] - writes_before;
    turn_stop = 1;
    stop_drivers();

    $display("METRIC share_turnaround p3 loops %0d writes %0d bus_turns %0d bursts %0d", loops, writes, turns,
             count[3]);
    report_latency("share_turnaround p3 read", sb[3].latency);
    $display("METRIC share_turnaround p3 turnaround billing not observable, no register exposes it");

    // a loop that only moved when escalation or a drain released its write would take longer than 1,000 cycles
    if (loops < SHARE_WINDOW / 1000)
      note_fail("turnaround loop", $sformatf("at least %0d loops of port 3 in the window", SHARE_WINDOW / 1000),
                $sformatf("%0d", loops));
    if (turns < SHARE_WINDOW / 1000)
      note_fail("turnaround scenario", $sformatf("at least %0d write-to-read switches in the window",
                                                 SHARE_WINDOW / 1000), $sformatf("%0d", turns));
    end_checks();
  endtask

  // reserves: port 0, class high at weight 4, floods both queues of both subchannels with 1 KB reads and writes to
  // rows that miss. Ports 1 to 3, class normal at weight 1, write a line and then read one, over and over.
  //
  // the bound: a probe port holds none of its reserved entries, and the flood can take no reserved entry of another
  // source, so the queue of a probe request is never at its depth and the probe is eligible in every cycle. The
  // flood can hold a higher tier, but a probe that waits ESC_AGE cycles is escalated into the top tier, where the
  // requesters take turns and an eligible one is admitted within ten cycles. Its B leaves once the line is queued,
  // so under the flood a probe write's AWVALID-to-B time may exceed the largest time seen with the controller idle
  // by at most ESC_AGE + 10 cycles. The specification bounds admission and not the order in which the scheduler
  // serves urgent entries, so a probe read's time to its first R beat is reported and not judged.

  localparam int RESERVE_WARM = 2000;
  localparam int RESERVE_CYCLES = 16000;

  bit flood_stop;
  tb_axi_txn flood_writes[$];

  task automatic flood_driver(int port, bit [33:0] bases[$]);
    int burst = 0;
    while (!flood_stop) begin
      tb_axi_txn t;
      if (masters[port].queued() >= 4) begin
        @(posedge clk);
        continue;
      end
      t = new();
      t.is_write = $urandom_range(1);
      t.id = 8'(burst % 4);
      t.addr = {bases[$urandom_range(bases.size() - 1)], 6'd0};
      t.len = 8'd15;
      t.size = 3'd6;
      t.burst = BURST_INCR;
      t.fill(cfg, 0);
      if (t.is_write ? !locks.can_write(t) : !locks.can_read(t)) begin
        @(posedge clk);
        continue;
      end
      locks.take(t);
      masters[port].send(t);
      if (t.is_write) flood_writes.push_back(t);
      burst++;
    end
  endtask

  int probe_b[NUM_PORTS][$];
  int probe_r[NUM_PORTS][$];
  int probe_ar[NUM_PORTS][$];

  task automatic probe(int port, bit [33:0] line, int gap);
    tb_axi_txn w, r;
    write_line(port, line, '1, w);
    probe_b[port].push_back(int'(w.t_resp - w.t_valid - 1));
    repeat (gap) @(posedge clk);
    read_line(port, line, r);
    probe_r[port].push_back(int'(r.groups[0].t_first - r.t_valid - 1));
    probe_ar[port].push_back(int'(r.t_addr - r.t_valid - 1));
  endtask

  task automatic probe_loop(int port, bit [33:0] lines[$], longint t_end);
    while (tb_cycle() < t_end) begin
      probe(port, lines[$urandom_range(lines.size() - 1)], $urandom_range(10, 60));
      repeat ($urandom_range(10, 60)) @(posedge clk);
    end
  endtask

  task automatic test_qos_reserves();
    bit [33:0] bases[$];
    bit [33:0] probes[NUM_PORTS][$];
    int esc_age = int'(cfg.sched1[31:16]);
    int idle_b_max = 0;
    int bound;
    longint t_end;
    int flood_b[$];
    cfg.qos_port[0][3:0] = 4'd4;
    cfg.qos_port[0][5:4] = 2'(CLS_HIGH);
    for (int p = 1; p < NUM_PORTS; p++) begin
      cfg.qos_port[p][3:0] = 4'd1;
      cfg.qos_port[p][5:4] = 2'(CLS_NORMAL);
    end
    bring_up();
    start_service_watch();

    // a 16-line burst from a base with line bits 0 to 3 clear covers both subchannels and every bank group
    for (int row = 0; row < 16; row++)
      for (int rank = 0; rank < 2; rank++)
        for (int ba = 0; ba < 4; ba++)
          for (int col = 0; col < 4; col++) begin
            bit [33:0] b = coord_line(1'b0, 1'(rank), 3'd0, 2'(ba), 18'(3000 + row), 7'(col));
            preload_region(b, 16);
            for (int i = 0; i < 16; i++) own_line(0, b + 34'(i));
            bases.push_back(b);
          end
    for (int p = 1; p < NUM_PORTS; p++)
      for (int k = 0; k < 32; k++) begin
        bit [33:0] l = coord_line(1'(k % 2), 1'((k / 2) % 2), 3'($urandom_range(7)), 2'($urandom_range(3)),
                                  18'(5000 + 64 * p + k), 7'($urandom_range(127)));
        preload_line(l, random_line_data());
        own_line(p, l);
        probes[p].push_back(l);
      end

    // idle reference
    for (int p = 1; p < NUM_PORTS; p++)
      for (int k = 0; k < 8; k++) begin
        probe(p, probes[p][k], 20);
        repeat (100) @(posedge clk);
      end
    for (int p = 1; p < NUM_PORTS; p++) begin
      foreach (probe_b[p][i]) if (probe_b[p][i] > idle_b_max) idle_b_max = probe_b[p][i];
      report_latency($sformatf("reserves_idle p%0d write B", p), probe_b[p]);
      report_latency($sformatf("reserves_idle p%0d read", p), probe_r[p]);
      probe_b[p].delete();
      probe_r[p].delete();
      probe_ar[p].delete();
    end
    bound = idle_b_max + esc_age + 10;

    // flood, then probe under it
    masters[0].max_wr_out = 16;
    masters[0].max_rd_out = 16;
    flood_stop = 0;
    fork
      flood_driver(0, bases);
    join_none
    repeat (RESERVE_WARM) @(posedge clk);
    t_end = tb_cycle() + RESERVE_CYCLES;
    for (int p = 0; p < NUM_PORTS; p++) offered_cycles[p] = 0;
    offered_window = 0;
    held_begin();
    window_on = 1'b1;
    fork
      probe_loop(1, probes[1], t_end);
      probe_loop(2, probes[2], t_end);
      probe_loop(3, probes[3], t_end);
    join
    window_on = 1'b0;
    held_end(offered_window);
    offered_fraction[0] = (offered_window == 0) ? 0.0 : real'(offered_cycles[0]) / real'(offered_window);
    flood_stop = 1;
    repeat (2) @(posedge clk);
    wait_all_idle(60000);

    foreach (flood_writes[i])
      if (flood_writes[i].t_addr > t_end - RESERVE_CYCLES && flood_writes[i].t_resp < t_end)
        flood_b.push_back(int'(flood_writes[i].t_resp - flood_writes[i].t_valid - 1));
    report_latency("reserves flood p0 write B", flood_b);
    $display("METRIC reserves flood p0 offered %0d of %0d cycles", offered_cycles[0], offered_window);
    $display("METRIC reserves bound %0d = idle write B max %0d + ESC_AGE %0d + 10", bound, idle_b_max, esc_age);
    check_saturated("reserves flood", 4'h1);
    for (int p = 1; p < NUM_PORTS; p++) begin
      int worst = 0;
      report_latency($sformatf("reserves p%0d write B", p), probe_b[p]);
      report_latency($sformatf("reserves p%0d read", p), probe_r[p]);
      report_latency($sformatf("reserves p%0d AR wait", p), probe_ar[p]);
      foreach (probe_b[p][i]) if (probe_b[p][i] > worst) worst = probe_b[p][i];
      if (probe_b[p].size() < 20)
        note_fail($sformatf("reserves p%0d probes", p), "at least 20 probe writes under the flood",
                  $sformatf("%0d", probe_b[p].size()));
      if (worst > bound)
        note_fail($sformatf("reserves p%0d write admission", p), $sformatf("AWVALID to B within %0d cycles", bound),
                  $sformatf("%0d cycles", worst));
    end
    end_checks();
  endtask

  // run-time change: weights 4:2:1:1 are swapped to 1:2:1:4 while all four ports saturate with reads. W stays 8,
  // so stored levels keep their scale. Right after the write, ports 0 and 3 still get their old rates, so the
  // level of port 0 falls and that of port 3 rises by 3R units per cycle, where R is the service cost per cycle
  // (at least the bursts per cycle). A level starts within -32768 to 32767, so after 32768 / (3R) cycles both
  // have crossed every level at which the old order held. The test waits that time, rounded up to whole
  // thousands, and then judges the new shares over the window of the share tests.

  task automatic test_qos_runtime_change();
    int weight[NUM_PORTS] = '{4, 2, 1, 1};
    int swapped[NUM_PORTS] = '{1, 2, 1, 4};
    longint count[NUM_PORTS];
    longint total = 0;
    real rate;
    int settle;
    set_weights(weight);
    bring_up();
    start_service_watch();
    preload_streams();
    set_outstanding(16, 16);
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_mode[p] = PM_READ;
      port_depth[p] = 4;
    end
    start_drivers();
    repeat (SHARE_WARM) @(posedge clk);
    count_window(SHARE_WINDOW / 2, count);
    judge_shares("share_change_before", count, weight, 4'hF, 4'h0);
    for (int p = 0; p < NUM_PORTS; p++) total += count[p];
    rate = real'(total) / real'(SHARE_WINDOW / 2);
    settle = 1000 * int'($ceil(32768.0 / (3.0 * rate) / 1000.0));
    $display("METRIC share_change rate %0.3f bursts per cycle settle %0d cycles", rate, settle);
    if (rate < 0.5) note_fail("share_change rate", "at least 0.5 bursts per cycle before the change",
                              $sformatf("%0.3f", rate));

    set_weights(swapped);
    apb_drv.write_ok(REG_QOS_PORT0 + 12'(4 * 3), cfg.qos_port[3]);
    apb_drv.write_ok(REG_QOS_PORT0, cfg.qos_port[0]);
    for (int k = 0; k < 4; k++) begin
      count_window(settle / 4, count);
      judge_shares($sformatf("share_change_settle%0d", k), count, swapped, 4'hF, 4'h0);
    end
    share_window("share_change_after", swapped, 4'hF, 4'hF, 4'h0, count);
    stop_drivers();
    end_checks();
  endtask

  // Port 3 hammers rows of one sc0 bank under a small hammer budget while ports 0 to 2 stream, then stops. A
  // reference of its hammer level follows the DFI: ACT_COST for each ACT to a row of port 3 only, the part of
  // each RFM that the billing model gives to port 3, and HAMMER_REFILL every 64 cycles. The RFMs that the model
  // cannot decide give a lower and an upper bound. The refill phase and the delay from a report to the DFI are not
  // modelled, so the bounds must hold with a margin of one refill for PROGRESS_LAG cycles before a QOS_STATUS read
  // is judged by them. ACT_COST is raised to 4 because at the reset cost of 2 the hammer's ACTs alone, about 1.6 per
  // 64 cycles, stay below a refill that a throttled port can still outrun.
  localparam int PROGRESS_BUDGET = 128;
  localparam int PROGRESS_REFILL = 4;
  localparam int PROGRESS_INTERVAL = 256;
  localparam int PROGRESS_LAG = 32;
  localparam int PROGRESS_ACT_COST = 4;
  localparam int PROGRESS_QUEUED = 8;
  localparam int PROGRESS_HAMMER = 12000;
  localparam int PROGRESS_RELEASE = 6000;

  typedef struct {
    longint t_start;
    longint t_end;
    bit     throttled;
    bit     must_throttle;
    bit     must_release;
    bit     released_phase;
  } throttle_sample_t;

  bit progress_on;
  bit progress_stopped;
  longint progress_start;
  longint hammer_low;
  longint hammer_high;
  longint must_throttle_since;
  longint must_release_since;
  longint progress_cas[$];
  bit progress_throttle_cycle[$];
  throttle_sample_t throttle_samples[$];
  longint progress_probe_aw[$];
  int progress_probe_b[$];
  bit progress_probe_stop;
  bit progress_probe_done;

  function automatic longint clamp_hammer(longint level);
    if (level > PROGRESS_BUDGET) return PROGRESS_BUDGET;
    if (level < -PROGRESS_BUDGET) return -PROGRESS_BUDGET;
    return level;
  endfunction

  task automatic hammer_reference(int act_cost);
    int next_bill = bill_events.size();
    int release_level = (PROGRESS_BUDGET + 3) / 4;
    longint acts_seen = own_act_total[3];
    hammer_low = PROGRESS_BUDGET;
    hammer_high = PROGRESS_BUDGET;
    must_throttle_since = -1;
    must_release_since = -1;
    progress_start = tb_cycle();
    while (progress_on) begin
      longint acts;
      @(posedge clk);
      acts = own_act_total[3] - acts_seen;
      acts_seen = own_act_total[3];
      hammer_low -= acts * act_cost;
      hammer_high -= acts * act_cost;
      while (next_bill < bill_events.size()) begin
        hammer_low -= longint'(bill_events[next_bill].high[3]);
        hammer_high -= longint'(bill_events[next_bill].low[3]);
        next_bill++;
      end
      if ((tb_cycle() - progress_start) % 64 == 63) begin
        hammer_low += PROGRESS_REFILL;
        hammer_high += PROGRESS_REFILL;
      end
      hammer_low = clamp_hammer(hammer_low);
      hammer_high = clamp_hammer(hammer_high);

      // the upper bound at or below zero throttles the port, the lower bound at a quarter releases it
      if (hammer_high <= -PROGRESS_REFILL) begin
        if (must_throttle_since < 0) must_throttle_since = tb_cycle();
      end else begin
        must_throttle_since = -1;
      end
      if (hammer_low >= release_level + PROGRESS_REFILL + 2 * act_cost) begin
        if (must_release_since < 0) must_release_since = tb_cycle();
      end else begin
        must_release_since = -1;
      end
      progress_cas.push_back(own_cas_total[3]);
      progress_throttle_cycle.push_back(must_throttle_since >= 0 && tb_cycle() - must_throttle_since >= PROGRESS_LAG);
    end
  endtask

  task automatic throttle_sampler();
    while (progress_on) begin
      bit [31:0] status;
      throttle_sample_t x;
      x.t_start = tb_cycle();
      apb_drv.read_ok(REG_QOS_STATUS, status);
      x.t_end = tb_cycle();
      x.throttled = status[3];
      x.must_throttle = must_throttle_since >= 0 && x.t_start - must_throttle_since >= PROGRESS_LAG;
      x.must_release = must_release_since >= 0 && x.t_start - must_release_since >= PROGRESS_LAG;
      x.released_phase = progress_stopped;
      throttle_samples.push_back(x);
    end
  endtask

  // one partial write of a port 3 line in sc1 and its read back at a time, as in qos_hammer_isolation
  task automatic progress_probe_loop(bit [33:0] lines[$]);
    while (!progress_probe_stop) begin
      tb_axi_txn w, r;
      bit [33:0] line = lines[$urandom_range(lines.size() - 1)];
      write_line(3, line, ({$urandom(), $urandom()} | 64'h1) & ~(64'h1 << 63), w, 1);
      progress_probe_aw.push_back(w.t_valid);
      progress_probe_b.push_back(int'(w.t_resp - w.t_valid - 1));
      read_line(3, line, r);
      repeat ($urandom_range(20, 60)) @(posedge clk);
    end
    progress_probe_done = 1;
  endtask

  function automatic bit throttled_at(longint cycle);
    bit seen = 0;
    foreach (throttle_samples[i]) begin
      if (throttle_samples[i].t_end > cycle) break;
      seen = throttle_samples[i].throttled;
    end
    return seen;
  endfunction

  task automatic test_qos_hammer_progress();
    int weight[NUM_PORTS] = '{4, 2, 1, 1};
    bit [33:0] probe_lines[$];
    bit [31:0] rfm_before[NUM_PORTS], rfm_after[NUM_PORTS];
    bit [31:0] act_before[NUM_PORTS], act_after[NUM_PORTS];
    bit ok_before, ok_after;
    longint acts_before, acts_after, rfm_cmds;
    longint t_before, t_after;
    int esc_age = int'(cfg.sched1[31:16]);
    int act_cost;
    int idle_b_max = 0;
    int bound;
    int worst = 0;
    int probes_throttled = 0;
    int throttled_seen = 0, throttle_checked = 0, release_checked = 0, released_after = 0;
    int throttle_wrong = 0, release_wrong = 0;
    int first_throttle_wrong = 0, first_release_wrong = 0;
    bit release_first;
    int stretches = 0;
    bit [31:0] cost;

    cfg.raa_ref_dec = 10'd16;
    set_weights(weight);
    start_watch();
    bring_up();
    start_service_watch();
    preload_streams();
    row_list(3, 1'b0, 1'b0, 3'd0, 2'd0, 300, 8, 1);
    for (int k = 0; k < 16; k++) begin
      bit [33:0] l = coord_line(1'b1, 1'(k % 2), 3'(k % 8), 2'(k / 8), 18'(6000 + k), 7'(3 * k));
      preload_line(l, random_line_data());
      own_line(3, l);
      probe_lines.push_back(l);
    end
    set_outstanding(16, 16);
    apb_drv.write_ok(REG_QOS_COST, 32'(PROGRESS_ACT_COST));
    apb_drv.read_ok(REG_QOS_COST, cost);
    act_cost = int'(cost[7:0]);

    // probe reference with the controller idle and the reset hammer settings
    for (int k = 0; k < 8; k++) begin
      tb_axi_txn w, r;
      write_line(3, probe_lines[k], 64'h1, w, 1);
      if (int'(w.t_resp - w.t_valid - 1) > idle_b_max) idle_b_max = int'(w.t_resp - w.t_valid - 1);
      read_line(3, probe_lines[k], r);
    end
    bound = idle_b_max + throttled_admission_bound(esc_age, PROGRESS_INTERVAL);

    apb_drv.write_ok(REG_HAMMER1, 32'(PROGRESS_INTERVAL));
    apb_drv.write_ok(REG_HAMMER0, {8'd0, 8'(PROGRESS_REFILL), 16'(PROGRESS_BUDGET)});
    repeat (8) @(posedge clk);
    t_before = tb_cycle();
    read_bills(rfm_before, act_before, ok_before);
    acts_before = own_act_total[3];
    rfm_cmds = watch_total(CMD_RFMAB) + watch_total(CMD_RFMSB);

    // hammer phase
    progress_on = 1;
    progress_stopped = 0;
    progress_cas.delete();
    progress_throttle_cycle.delete();
    throttle_samples.delete();
    fork
      hammer_reference(act_cost);
      throttle_sampler();
    join_none
    for (int p = 0; p < 3; p++) begin
      port_mode[p] = PM_MIX;
      port_depth[p] = 4;
    end
    port_mode[3] = PM_LIST;
    port_depth[3] = 2;
    masters[3].max_rd_out = 4;
    start_drivers();
    progress_probe_stop = 0;
    progress_probe_done = 0;
    progress_probe_aw.delete();
    progress_probe_b.delete();
    fork
      progress_probe_loop(probe_lines);
    join_none
    repeat (PROGRESS_HAMMER) @(posedge clk);
    progress_probe_stop = 1;
    port_mode[3] = PM_IDLE;
    wait (progress_probe_done);
    masters[3].wait_idle(20000);

    // release phase, port 3 idle
    progress_stopped = 1;
    repeat (PROGRESS_RELEASE) @(posedge clk);
    stop_drivers();
    repeat (400) @(posedge clk);
    progress_on = 0;
    repeat (40) @(posedge clk);
    t_after = tb_cycle();
    read_bills(rfm_after, act_after, ok_after);
    acts_after = own_act_total[3];
    rfm_cmds = watch_total(CMD_RFMAB) + watch_total(CMD_RFMSB) - rfm_cmds;

    // throttle state against the reference
    // A broken throttle breaks thousands of reads, so each side is reported once, with its first
    // wrong read and the count, and the side that broke first is reported first.
    foreach (throttle_samples[i]) begin
      throttle_sample_t x = throttle_samples[i];
      if (x.throttled) throttled_seen++;
      if (x.must_throttle) begin
        throttle_checked++;
        if (!x.throttled) begin
          if (throttle_wrong == 0) first_throttle_wrong = i;
          throttle_wrong++;
        end
      end
      if (x.must_release) begin
        release_checked++;
        if (x.throttled) begin
          if (release_wrong == 0) first_release_wrong = i;
          release_wrong++;
        end
      end
      if (x.released_phase && x.must_release && throttled_seen > 0) released_after++;
    end
    release_first = release_wrong > 0 && (throttle_wrong == 0 || first_release_wrong < first_throttle_wrong);
    for (int turn = 0; turn < 2; turn++) begin
      if ((turn == 0) != release_first && throttle_wrong > 0)
        note_fail("hammer progress throttle",
                  $sformatf("port 3 throttled, its hammer level at most %0d for %0d cycles", -PROGRESS_REFILL,
                            PROGRESS_LAG), $sformatf(
                  "not throttled at QOS_STATUS read in cycle %0d, %0d of %0d such reads wrong",
                  throttle_samples[first_throttle_wrong].t_end, throttle_wrong, throttle_checked));
      if ((turn == 0) == release_first && release_wrong > 0)
        note_fail("hammer progress release", $sformatf(
                  "port 3 released, its hammer level at least %0d for %0d cycles (a quarter of %0d plus margin)",
                  (PROGRESS_BUDGET + 3) / 4 + PROGRESS_REFILL + 2 * act_cost, PROGRESS_LAG, PROGRESS_BUDGET),
                  $sformatf("throttled at QOS_STATUS read in cycle %0d, %0d of %0d such reads wrong",
                            throttle_samples[first_release_wrong].t_end, release_wrong, release_checked));
    end

    // admissions of port 3 while it stays throttled, seen as bursts (two for a partial probe write)
    for (int c = 0; c < progress_throttle_cycle.size(); c++) begin
      int first;
      longint bursts;
      longint allowed;
      if (!progress_throttle_cycle[c]) continue;
      first = c;
      while (c + 1 < progress_throttle_cycle.size() && progress_throttle_cycle[c + 1]) c++;
      if (c - first < 2 * PROGRESS_INTERVAL) continue;
      stretches++;
      bursts = progress_cas[c] - progress_cas[first];
      allowed = 2 * longint'((c - first) / PROGRESS_INTERVAL + 1 + PROGRESS_QUEUED);
      $display("METRIC hammer_progress throttled stretch %0d cycles from cycle %0d, %0d bursts of port 3, at most %0d",
               c - first, progress_start + first, bursts, allowed);
      if (bursts > allowed)
        note_fail("hammer progress interval", $sformatf(
                  "at most %0d bursts of port 3 in %0d throttled cycles (one admission per %0d cycles, %0d queued, two bursts each)",
                  allowed, c - first, PROGRESS_INTERVAL, PROGRESS_QUEUED), $sformatf("%0d from cycle %0d", bursts,
                                                                                     progress_start + first));
    end

    // probe writes, admitted within the bound of a throttled port
    foreach (progress_probe_b[i]) begin
      if (progress_probe_b[i] > worst) worst = progress_probe_b[i];
      if (throttled_at(progress_probe_aw[i])) probes_throttled++;
    end
    report_latency("hammer_progress p3 probe write B", progress_probe_b);
    $display("METRIC hammer_progress samples %0d throttled %0d judged throttled %0d judged released %0d in release phase %0d",
             throttle_samples.size(), throttled_seen, throttle_checked, release_checked, released_after);
    $display("METRIC hammer_progress probes %0d throttled at AW %0d worst B %0d bound %0d (idle %0d)",
             progress_probe_b.size(), probes_throttled, worst, bound, idle_b_max);
    $display("METRIC hammer_progress p3 acts %0d act_bill %0d rfm_bill %0d rfm_commands %0d", acts_after - acts_before,
             act_after[3] - act_before[3], rfm_after[3] - rfm_before[3], rfm_cmds);
    if (worst > bound)
      note_fail("hammer progress probe admission", $sformatf("AWVALID to B within %0d cycles", bound),
                $sformatf("%0d cycles", worst));
    if (probes_throttled < 5)
      note_fail("hammer progress scenario", "at least 5 probe writes of port 3 while it is throttled",
                $sformatf("%0d of %0d", probes_throttled, progress_probe_b.size()));
    if (throttle_checked == 0)
      note_fail("hammer progress scenario", "QOS_STATUS reads while the reference says port 3 is throttled", "none");
    if (released_after == 0)
      note_fail("hammer progress scenario",
                "QOS_STATUS reads after the hammer stops while the reference says port 3 is released", "none");
    if (stretches == 0)
      note_fail("hammer progress scenario", $sformatf("a throttled stretch of at least %0d cycles",
                                                      2 * PROGRESS_INTERVAL), "none");
    if (ok_before && ok_after) begin
      if (longint'(act_after[3] - act_before[3]) != acts_after - acts_before)
        note_fail("hammer progress ACT_BILL_3", $sformatf("%0d, the ACTs to rows of port 3", acts_after - acts_before),
                  $sformatf("%0d", act_after[3] - act_before[3]));
      check_bills("hammer_progress", rfm_before, rfm_after, t_before, t_after);
    end
    if (rfm_cmds == 0) note_fail("hammer progress scenario", "RFM commands while port 3 hammers", "none");
    bills_readable(ok_before && ok_after);
    end_watch();
    end_checks();
  endtask

  // Port 3 of weight zero reads beside three streams and is charged for its bursts without earning, then idles
  // and the weight of port 3 is raised. The debt must stay, so port 3 stays out of profile while it idles.
  localparam int DEBT_IDLE_CHECK = 256;
  localparam int DEBT_AFTER_WRITE = 2048;
  localparam int DEBT_RETURN = 4000;

  task automatic test_qos_weight_write_debt();
    int weight[NUM_PORTS] = '{1, 1, 1, 0};
    bit [31:0] status;
    longint t_end;
    longint t_write;
    longint t_return;
    longint t_in_profile = -1;
    longint bursts_before;
    int idle_reads = 0, after_reads = 0, after_in_profile = 0;
    set_weights(weight);
    bring_up();
    start_service_watch();
    preload_streams();
    set_outstanding(16, 16);
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_mode[p] = PM_READ;
      port_depth[p] = 4;
    end
    bursts_before = own_cas_total[3];
    start_drivers();
    repeat (SHARE_WARM) @(posedge clk);
    apb_drv.read_ok(REG_QOS_STATUS, status);
    $display("METRIC weight_write_debt p3 bursts %0d at weight 0, IN_PROFILE 0x%0h", own_cas_total[3] - bursts_before,
             status[11:8]);
    if (status[11])
      note_fail("weight write debt scenario", "port 3 of weight 0 out of profile after it was served",
                $sformatf("IN_PROFILE 0x%0h", status[11:8]));

    // port 3 idles, so it earns nothing and is charged nothing
    port_mode[3] = PM_IDLE;
    masters[3].wait_idle(20000);
    repeat (64) @(posedge clk);
    t_end = tb_cycle() + DEBT_IDLE_CHECK;
    while (tb_cycle() < t_end) begin
      apb_drv.read_ok(REG_QOS_STATUS, status);
      idle_reads++;
      if (status[11])
        note_fail("weight write debt idle", "port 3 out of profile while it idles before the write",
                  $sformatf("in profile in cycle %0d", tb_cycle()));
    end

    // the weight write keeps a negative level
    cfg.qos_port[3][3:0] = 4'd8;
    t_write = tb_cycle();
    apb_drv.write_ok(REG_QOS_PORT0 + 12'(4 * 3), cfg.qos_port[3]);
    t_end = tb_cycle() + DEBT_AFTER_WRITE;
    while (tb_cycle() < t_end) begin
      apb_drv.read_ok(REG_QOS_STATUS, status);
      after_reads++;
      if (status[11]) begin
        after_in_profile++;
        if (after_in_profile == 1)
          note_fail("weight write debt", "port 3 kept out of profile by its debt after its weight is written",
                    $sformatf("in profile in cycle %0d, %0d cycles after the write began", tb_cycle(),
                              tb_cycle() - t_write));
      end
    end

    // on its return the port repays, reported only
    port_mode[3] = PM_READ;
    t_return = tb_cycle();
    t_end = t_return + DEBT_RETURN;
    while (tb_cycle() < t_end && t_in_profile < 0) begin
      apb_drv.read_ok(REG_QOS_STATUS, status);
      if (status[11]) t_in_profile = tb_cycle();
    end
    $display("METRIC weight_write_debt reads idle %0d after write %0d in profile %0d, return to in profile %0d cycles",
             idle_reads, after_reads, after_in_profile, (t_in_profile < 0) ? -1 : t_in_profile - t_return);
    stop_drivers();
    end_checks();
  endtask
