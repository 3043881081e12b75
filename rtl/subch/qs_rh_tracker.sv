module qs_rh_tracker
  import qs_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = 4,
    parameter int unsigned EST_W = 16,
    parameter int unsigned BUILT_BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic              act_valid,
    input logic [BANK_W-1:0] act_bank,
    input logic [ ROW_W-1:0] act_row,
    input logic [ EST_W-1:0] req_level,
    input logic [ EST_W-1:0] threshold,

    input logic                 clear_valid,
    input logic [NUM_BANKS-1:0] clear_banks,

    output logic [NUM_BANKS-1:0] trk_req,
    output logic [NUM_BANKS-1:0] trk_block,
    output logic [NUM_BANKS-1:0] trk_busy
);

  localparam int unsigned ENTRY_IDX_W = $clog2(NUM_ENTRIES);

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [EST_W-1:0] est;
  } entry_t;

  typedef entry_t [NUM_ENTRIES-1:0] word_t;

  localparam int unsigned WORD_W = $bits(word_t);

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } upd_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [EST_W-1:0]  est;
    word_t             word;
  } wr_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    word_t             word;
  } byp_t;

  upd_t s1_q;
  wr_t s2_q;
  byp_t s3_q;
  logic [NUM_BANKS-1:0] live_q;
  logic [NUM_BANKS-1:0] req_q;
  logic [NUM_BANKS-1:0] block_q;
  logic [WORD_W-1:0] ram_rd_data;
  word_t ram_word;

  // stage kills: an update still in flight when an rfm covers its bank came before that rfm
  logic s0_kill;
  logic s1_kill;
  logic s2_kill;

  assign s0_kill = clear_valid && clear_banks[act_bank];
  assign s1_kill = clear_valid && clear_banks[s1_q.bank];
  assign s2_kill = clear_valid && clear_banks[s2_q.bank];

  // read and write ports
  qs_ram_1r1w #(
      .DEPTH(NUM_BANKS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (s2_q.valid),
      .wr_addr(s2_q.bank),
      .wr_data(WORD_W'(s2_q.word)),
      .rd_en  (act_valid),
      .rd_addr(act_bank),
      .rd_data(ram_rd_data)
  );

  assign ram_word = word_t'(ram_rd_data);

  // stage 1: bypass, match or replace, count
  word_t old_word;
  word_t new_word;
  logic [NUM_ENTRIES-1:0] match;
  logic [ENTRY_IDX_W-1:0] hit_idx;
  logic [ENTRY_IDX_W-1:0] min_idx;
  logic [ENTRY_IDX_W-1:0] sel_idx;
  logic [EST_W-1:0] min_est;
  logic [EST_W-1:0] sel_est;
  logic [EST_W-1:0] new_est;

  // the write of the cycle and the one before are not yet visible in the ram read
  always_comb begin
    if (s2_q.valid && s2_q.bank == s1_q.bank) old_word = s2_q.word;
    else if (s3_q.valid && s3_q.bank == s1_q.bank) old_word = s3_q.word;
    else if (live_q[s1_q.bank]) old_word = ram_word;
    else old_word = '0;
  end

  always_comb begin
    hit_idx = '0;
    for (int k = NUM_ENTRIES - 1; k >= 0; k--) begin
      match[k] = (old_word[k].est != '0) && (old_word[k].row == s1_q.row);
      if (match[k]) hit_idx = ENTRY_IDX_W'(unsigned'(k));
    end

    min_idx = '0;
    min_est = old_word[0].est;
    for (int unsigned k = 1; k < NUM_ENTRIES; k++) begin
      if (old_word[k].est < min_est) begin
        min_idx = ENTRY_IDX_W'(unsigned'(k));
        min_est = old_word[k].est;
      end
    end

    sel_idx = (match != '0) ? hit_idx : min_idx;
    sel_est = old_word[sel_idx].est;
    new_est = (sel_est == '1) ? sel_est : sel_est + 1'b1;

    new_word = old_word;
    new_word[sel_idx].row = s1_q.row;
    new_word[sel_idx].est = new_est;
  end

  // pipeline registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
    end else if (!run) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
    end else begin
      s1_q.valid <= act_valid && !s0_kill;
      if (act_valid) begin
        s1_q.bank <= act_bank;
        s1_q.row  <= act_row;
      end

      s2_q.valid <= s1_q.valid && !s1_kill;
      if (s1_q.valid) begin
        s2_q.bank <= s1_q.bank;
        s2_q.est  <= new_est;
        s2_q.word <= new_word;
      end

      s3_q.valid <= s2_q.valid && !s2_kill;
      if (s2_q.valid) begin
        s3_q.bank <= s2_q.bank;
        s3_q.word <= s2_q.word;
      end
    end
  end

  // stage 2: per-bank state, the clear wins over a write of the same cycle
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // banks from BUILT_BANKS on keep no state and are never busy, which only a reduced layout
    // build uses
    if (b < BUILT_BANKS) begin : g_state
      logic write_hit;
      logic clear_hit;

      assign write_hit = s2_q.valid && (s2_q.bank == BANK_W'(unsigned'(b)));
      assign clear_hit = clear_valid && clear_banks[b];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q[b]  <= 1'b0;
          req_q[b]   <= 1'b0;
          block_q[b] <= 1'b0;
        end else if (!run || clear_hit) begin
          live_q[b]  <= 1'b0;
          req_q[b]   <= 1'b0;
          block_q[b] <= 1'b0;
        end else if (write_hit) begin
          live_q[b] <= 1'b1;
          if (req_level != '0 && s2_q.est >= req_level) req_q[b] <= 1'b1;
          if (threshold != '0 && s2_q.est >= threshold) block_q[b] <= 1'b1;
        end
      end

      assign trk_busy[b] = (act_valid && act_bank == BANK_W'(unsigned'(b))) ||
                           (s1_q.valid && s1_q.bank == BANK_W'(unsigned'(b))) || write_hit;
    end else begin : g_no_state
      assign live_q[b]   = 1'b0;
      assign req_q[b]    = 1'b0;
      assign block_q[b]  = 1'b0;
      assign trk_busy[b] = 1'b0;
    end
  end

  assign trk_req   = req_q;
  assign trk_block = block_q;

endmodule
