module fv_rh_tracker
  import qs_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 run,
    input logic       act_valid,
    input logic       act_bank_low,
    input logic [1:0] act_row_low,
    input logic [2:0] req_level,
    input logic [2:0] threshold,
    input logic       clear_valid,
    input logic [1:0] clear_banks_low,
    input logic       watch_bank_low,
    input logic [1:0] watch_row_low
);

  // two banks and four rows are enough to make the bypasses matter, and
  // the other banks and row bits are tied off so that they fall out of the model
  logic [BANK_W-1:0] act_bank;
  logic [ROW_W-1:0] act_row;
  logic [NUM_BANKS-1:0] clear_banks;
  logic [BANK_W-1:0] watch_bank;
  logic [ROW_W-1:0] watch_row;

  assign act_bank = BANK_W'(act_bank_low);
  assign act_row = ROW_W'(act_row_low);
  assign clear_banks = NUM_BANKS'(clear_banks_low);
  assign watch_bank = BANK_W'(watch_bank_low);
  assign watch_row = ROW_W'(watch_row_low);

  localparam int unsigned NUM_ENTRIES = 2;
  localparam int unsigned EST_W = 3;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [EST_W-1:0] est;
  } entry_t;

  typedef entry_t [NUM_ENTRIES-1:0] word_t;

  logic [NUM_BANKS-1:0] trk_req;
  logic [NUM_BANKS-1:0] trk_block;
  logic [NUM_BANKS-1:0] trk_busy;

  qs_rh_tracker #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .EST_W      (EST_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run),
      .act_valid  (act_valid),
      .act_bank   (act_bank),
      .act_row    (act_row),
      .req_level  (req_level),
      .threshold  (threshold),
      .clear_valid(clear_valid),
      .clear_banks(clear_banks),
      .trk_req    (trk_req),
      .trk_block  (trk_block),
      .trk_busy   (trk_busy)
  );

  // environment
  logic started_q = 1'b0;
  logic [BANK_W-1:0] watch_bank_q;
  logic [ROW_W-1:0] watch_row_q;
  logic [2:0] req_level_q;
  logic [2:0] threshold_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watch_bank_q <= watch_bank;
    watch_row_q <= watch_row;
    req_level_q <= req_level;
    threshold_q <= threshold;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) begin
      assume (watch_bank == watch_bank_q);
      assume (watch_row == watch_row_q);
      assume (req_level == req_level_q);
      assume (threshold == threshold_q);
    end
  end

  // reference: the update of each act applied at once, in act order
  function automatic word_t space_saving(word_t word, logic [ROW_W-1:0] row);
    word_t next = word;
    int hit = -1;
    int low = 0;
    for (int k = NUM_ENTRIES - 1; k >= 0; k--) begin
      if (word[k].est != '0 && word[k].row == row) hit = k;
    end
    for (int k = 1; k < NUM_ENTRIES; k++) begin
      if (word[k].est < word[low].est) low = k;
    end
    if (hit < 0) hit = low;
    next[hit].row = row;
    if (next[hit].est != '1) next[hit].est = word[hit].est + 1'b1;
    return next;
  endfunction

  logic s1_valid_q;
  logic [ROW_W-1:0] s1_row_q;
  logic s2_valid_q;
  logic s2_hot_q;
  logic s2_req_q;
  logic s2_block_q;
  word_t ref_word_q;
  word_t ref_next;
  logic [EST_W-1:0] ref_est;
  logic watch_clear;
  logic [EST_W-1:0] row_count_q;
  logic ref_req_q;
  logic ref_block_q;

  assign watch_clear = clear_valid && clear_banks[watch_bank];

  always_comb begin
    ref_next = space_saving(ref_word_q, s1_row_q);
    ref_est = '0;
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      if (ref_next[k].row == s1_row_q && ref_next[k].est != '0) ref_est = ref_next[k].est;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_row_q <= '0;
      s2_valid_q <= 1'b0;
      s2_hot_q <= 1'b0;
      s2_req_q <= 1'b0;
      s2_block_q <= 1'b0;
      ref_word_q <= '0;
      row_count_q <= '0;
      ref_req_q <= 1'b0;
      ref_block_q <= 1'b0;
    end else if (!run) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      ref_word_q <= '0;
      row_count_q <= '0;
      ref_req_q <= 1'b0;
      ref_block_q <= 1'b0;
    end else begin
      s1_valid_q <= act_valid && act_bank == watch_bank && !watch_clear;
      s1_row_q <= act_row;
      s2_valid_q <= s1_valid_q && !watch_clear;
      s2_hot_q <= s1_row_q == watch_row;
      s2_req_q <= req_level != '0 && ref_est >= req_level;
      s2_block_q <= threshold != '0 && ref_est >= threshold;
      if (watch_clear) begin
        ref_word_q <= '0;
        row_count_q <= '0;
        ref_req_q <= 1'b0;
        ref_block_q <= 1'b0;
      end else begin
        if (s1_valid_q) ref_word_q <= ref_next;
        if (s2_valid_q) begin
          if (s2_hot_q && row_count_q != '1) row_count_q <= row_count_q + 1'b1;
          if (s2_req_q) ref_req_q <= 1'b1;
          if (s2_block_q) ref_block_q <= 1'b1;
        end
      end
    end
  end

  // stage one reads the word of every earlier act, the request and block
  // flags follow the in-order reference, and the watched row is blocked once
  // its acts reach the threshold
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      if (dut.s1_q.valid && dut.s1_q.bank == watch_bank) assert (dut.old_word == ref_word_q);
      assert (trk_req[watch_bank] == ref_req_q);
      assert (trk_block[watch_bank] == ref_block_q);
      assert (threshold == '0 || row_count_q < threshold || trk_block[watch_bank]);
    end
  end

  // the bypasses and a saturated estimate are reachable
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (dut.s1_q.valid && dut.s2_q.valid && dut.s1_q.bank == dut.s2_q.bank);
      cover (dut.s1_q.valid && dut.s3_q.valid && !dut.s2_q.valid && dut.s1_q.bank == dut.s3_q.bank);
      cover (trk_block[watch_bank] && threshold == 3'd7 && ref_word_q[0].est == 3'd7);
    end
  end

endmodule
