module qs_rh_row_bill
  import qs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic              act_valid,
    input logic [BANK_W-1:0] act_bank,
    input logic [ ROW_W-1:0] act_row,
    input logic [ SRC_W-1:0] act_src,

    output logic             new_row_valid,
    output logic [SRC_W-1:0] new_row_src
);

  localparam int unsigned WORD_W = NUM_SRC * ROW_W;

  typedef logic [NUM_SRC-1:0][ROW_W-1:0] rows_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [SRC_W-1:0]  src;
  } lookup_t;

  // last row opened per bank and source; the rows live in the RAM and their valid bits here,
  // so a stop clears the table at once
  logic [NUM_BANKS-1:0][NUM_SRC-1:0] seen_q;
  lookup_t lookup_q;
  logic [WORD_W-1:0] ram_rd_data;
  rows_t last_rows;
  rows_t next_rows;
  logic src_known;
  logic reopen;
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
  rows_t bypass_rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
      bypass_rows_q <= '0;
    end else begin
      bypass_q <= act_valid && write_en && (act_bank == lookup_q.bank);
      if (write_en) bypass_rows_q <= next_rows;
    end
  end

  qs_ram_1r1w #(
      .DEPTH(NUM_BANKS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_en),
      .wr_addr(lookup_q.bank),
      .wr_data(WORD_W'(next_rows)),
      .rd_en  (act_valid && src_known),
      .rd_addr(act_bank),
      .rd_data(ram_rd_data)
  );

  // stage 1: compare with the source's last row and store the new one
  assign last_rows = bypass_q ? bypass_rows_q : rows_t'(ram_rd_data);
  assign reopen = seen_q[lookup_q.bank][lookup_q.src] && (last_rows[lookup_q.src] == lookup_q.row);
  assign write_en = lookup_q.valid && run;

  always_comb begin
    next_rows = last_rows;
    next_rows[lookup_q.src] = lookup_q.row;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_row_valid <= 1'b0;
      new_row_src   <= '0;
    end else begin
      new_row_valid <= write_en && !reopen;
      if (write_en) new_row_src <= lookup_q.src;
    end
  end

endmodule
