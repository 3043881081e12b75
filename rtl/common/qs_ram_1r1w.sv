module qs_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef QS_ASAP7_MACROS
  // fakeregfile_64x64 columns; words past 64 deep or 64 wide are tiled
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  localparam int unsigned MACRO_ADDR_W = 6;
  localparam int unsigned PAD_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

  logic [PAD_W-1:0] wr_data_pad;
  logic [PAD_ADDR_W-1:0] wr_addr_pad;
  logic [PAD_ADDR_W-1:0] rd_addr_pad;
  logic [ROWS-1:0][PAD_W-1:0] rd_data_row;
  logic [ROW_SEL_W-1:0] rd_row_q;

  assign wr_data_pad = PAD_W'(wr_data);
  assign wr_addr_pad = PAD_ADDR_W'(wr_addr);
  assign rd_addr_pad = PAD_ADDR_W'(rd_addr);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_wr_en;
    logic row_rd_en;
    if (ROWS > 1) begin : g_sel
      assign row_wr_en = wr_en && (wr_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W] == row);
      assign row_rd_en = rd_en && (rd_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W] == row);
    end else begin : g_one
      assign row_wr_en = wr_en;
      assign row_rd_en = rd_en;
    end
    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (row_rd_en),
          .raddr_in (rd_addr_pad[MACRO_ADDR_W-1:0]),
          .rdata_out(rd_data_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wen_in   (row_wr_en),
          .waddr_in (wr_addr_pad[MACRO_ADDR_W-1:0]),
          .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end
  end

  if (ROWS > 1) begin : g_rd_row
    always_ff @(posedge clk) begin
      if (rd_en) rd_row_q <= ROW_SEL_W'(rd_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W]);
    end
  end else begin : g_rd_one
    assign rd_row_q = '0;
  end

  assign rd_data = rd_data_row[rd_row_q][WIDTH-1:0];
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // registered read; a read of the address being written returns the old word
  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end
`endif

endmodule
