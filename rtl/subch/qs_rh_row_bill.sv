module qs_rh_row_bill
  import qs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic hold,

    input logic              act_valid,
    input logic [BANK_W-1:0] act_bank,
    input logic [ ROW_W-1:0] act_row,
    input logic [ SRC_W-1:0] act_src,

    // closes that bill a reopen to nobody
    input qs_bank_evt_t [NUM_BANK_EVT-1:0] bank_evt,
    input logic                            maint_valid,
    input logic         [   NUM_BANKS-1:0] maint_banks,

    output logic             new_row_valid,
    output logic [SRC_W-1:0] new_row_src
);

  // the issue loop reports its explicit PRE, its auto-precharge and its PREab in these lanes
  localparam int unsigned EVT_PRE = 1;
  localparam int unsigned EVT_AUTO_PRE = 2;
  localparam int unsigned EVT_PRE_RANK = 3;

  typedef struct packed {
    logic [SRC_W-1:0]                  last_src;
    logic [NUM_SRC-1:0]                evict_valid;
    logic [NUM_SRC-1:0][SRC_W-1:0]     evictor;
    logic [NUM_SRC-1:0][ROW_W-1:0]     rows;
  } word_t;

  localparam int unsigned WORD_W = $bits(word_t);

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [SRC_W-1:0]  src;
  } lookup_t;

  // per bank and source the row last opened, the source billed when that row is reopened, and
  // the source of the bank's last act; the valid bits live in flops, so a stop clears the table
  // at once
  logic [NUM_BANKS-1:0][NUM_SRC-1:0] seen_q;
  logic [NUM_BANKS-1:0] policy_close_q;
  lookup_t lookup_q;
  logic [WORD_W-1:0] ram_rd_data;
  word_t last_word;
  word_t next_word;
  logic src_known;
  logic write_en;

  assign src_known = act_src < SRC_W'(NUM_SRC);

  // stage 0: read the bank's word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= '0;
    end else begin
      lookup_q.valid <= act_valid && src_known && run;
      if (act_valid) begin
        lookup_q.bank <= act_bank;
        lookup_q.row  <= act_row;
        lookup_q.src  <= src_known ? act_src : '0;
      end
    end
  end

  // a bank takes no act while the tracker update of its previous one is in flight, but the word
  // written in the cycle of the read is still forwarded, as the tracker does
  logic bypass_q;
  word_t bypass_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
      bypass_word_q <= '0;
    end else begin
      bypass_q <= act_valid && write_en && (act_bank == lookup_q.bank);
      if (write_en) bypass_word_q <= next_word;
    end
  end

  qs_ram_1r1w #(
      .DEPTH(NUM_BANKS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_en),
      .wr_addr(lookup_q.bank),
      .wr_data(WORD_W'(next_word)),
      .rd_en  (act_valid && src_known),
      .rd_addr(act_bank),
      .rd_data(ram_rd_data)
  );

  // closes by page policy, refresh, rfm and the idle close under hold
  logic [NUM_BANKS-1:0] policy_set;

  always_comb begin
    policy_set = maint_valid ? maint_banks : '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_evt[EVT_AUTO_PRE].valid && qs_bank_index(bank_evt[EVT_AUTO_PRE].bank) == BANK_W'(b)) begin
        policy_set[b] = 1'b1;
      end
      if (bank_evt[EVT_PRE].valid && hold && qs_bank_index(bank_evt[EVT_PRE].bank) == BANK_W'(b)) begin
        policy_set[b] = 1'b1;
      end
      if (bank_evt[EVT_PRE_RANK].valid && bank_evt[EVT_PRE_RANK].bank.rank == RANK_W'(b >> (BG_W + BA_W))) begin
        policy_set[b] = 1'b1;
      end
    end
  end

  // stage 1: the row the bank had open, its owners, and the bill of this act
  logic [NUM_SRC-1:0] bank_seen;
  logic bank_known;
  logic [ROW_W-1:0] closed_row;
  logic policy_close;
  logic reopen_closed;
  logic [NUM_SRC-1:0] victim;
  logic reopen;

  assign last_word = bypass_q ? bypass_word_q : word_t'(ram_rd_data);
  assign bank_seen = seen_q[lookup_q.bank];
  assign bank_known = (bank_seen != '0) && (last_word.last_src < SRC_W'(NUM_SRC));
  assign closed_row = last_word.rows[bank_known ? last_word.last_src : '0];
  assign policy_close = policy_close_q[lookup_q.bank];
  assign reopen_closed = (closed_row == lookup_q.row);
  assign reopen = bank_seen[lookup_q.src] && (last_word.rows[lookup_q.src] == lookup_q.row);
  assign write_en = lookup_q.valid && run;

  // a policy or maintenance close would have closed any row of the bank, so it clears every
  // evictor; otherwise the owners of the closed row lose it to this act, unless it reopens that row
  always_comb begin
    next_word = last_word;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      victim[s] = bank_known && bank_seen[s] && (last_word.rows[s] == closed_row);
      if (policy_close) begin
        next_word.evict_valid[s] = 1'b0;
      end else if (victim[s]) begin
        next_word.evict_valid[s] = !reopen_closed;
        next_word.evictor[s] = lookup_q.src;
      end
    end
    next_word.rows[lookup_q.src] = lookup_q.row;
    next_word.last_src = lookup_q.src;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (!run) begin
      seen_q <= '0;
    end else if (write_en) begin
      seen_q[lookup_q.bank][lookup_q.src] <= 1'b1;
    end
  end

  // a close after the act wins over the act's clear, although tRAS keeps them apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      policy_close_q <= '0;
    end else if (!run) begin
      policy_close_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (policy_set[b]) policy_close_q[b] <= 1'b1;
        else if (write_en && lookup_q.bank == BANK_W'(b)) policy_close_q[b] <= 1'b0;
      end
    end
  end

  // a row new to its source is billed to it, a reopen to the source whose act evicted the row; a
  // reopening source is a victim only when it reopens the closed row, which bills nobody, so the
  // stored evictor serves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_row_valid <= 1'b0;
      new_row_src   <= '0;
    end else begin
      new_row_valid <= write_en && (!reopen || (last_word.evict_valid[lookup_q.src] && !policy_close &&
                                                 !reopen_closed));
      if (write_en) new_row_src <= reopen ? last_word.evictor[lookup_q.src] : lookup_q.src;
    end
  end

endmodule
