`timescale 1ns / 1ps

module fakeregfile_64x64 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] mem[0:63];
  integer word;

  // an unknown enable or address spoils what it could have written
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in === 1'b1 || wen_in === 1'bx) begin
      for (word = 0; word < 64; word = word + 1) mem[word] <= {64{1'bx}};
    end
  end

  // registered read, and a read of the word being written returns the old word
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
