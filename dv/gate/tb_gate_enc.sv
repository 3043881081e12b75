`timescale 1ns / 1ps

module tb_gate_enc;

  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned CHECK_BITS = 128;
  localparam int unsigned WORD_BITS = 640;
  localparam int unsigned BEAT_BITS = 40;

  reg [LINE_BITS-1:0] line;
  wire [CHECK_BITS-1:0] check;

  reg [WORD_BITS-1:0] value;
  reg [WORD_BITS-1:0] burst;
  reg [8*400-1:0] text;
  reg [8*256-1:0] path;
  integer fd;
  integer count;
  integer errors;
  integer bit_index;
  integer beat;
  integer lane;
  integer byte_index;
  integer symbol;

  qs_ecc_enc u_dut (
      .line (line),
      .check(check)
  );

  // galois word to dq lanes: device d carries symbol j on beats 2j and 2j+1
  task automatic word_to_line;
    begin
      for (bit_index = 0; bit_index < WORD_BITS; bit_index = bit_index + 1) begin
        beat = bit_index / BEAT_BITS;
        lane = bit_index % BEAT_BITS;
        symbol = 8 * (lane / 4) + beat / 2;
        burst[bit_index] = value[8*symbol+4*(beat%2)+lane%4];
      end
      for (byte_index = 0; byte_index < 64; byte_index = byte_index + 1) begin
        line[8*byte_index+:8] = burst[BEAT_BITS*(byte_index/4)+8*(byte_index%4)+:8];
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/ecc_codewords.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL gate enc: cannot open %0s", path);
      $finish(1);
    end
    count  = 0;
    errors = 0;
    while (!$feof(
        fd
    )) begin
      text = 0;
      // the comment line fails the hex scan and is skipped
      if ($fgets(text, fd) != 0) begin
        if ($sscanf(text, "%h", value) == 1) begin
          word_to_line();
          #1;
          if (check !== value[WORD_BITS-1:LINE_BITS]) begin
            if (errors < 5) begin
              $display("FAIL gate enc: vector %0d expected %h seen %h", count,
                       value[WORD_BITS-1:LINE_BITS], check);
            end
            errors = errors + 1;
          end
          count = count + 1;
        end
      end
    end
    $fclose(fd);
    if (count == 0) begin
      $display("FAIL gate enc: no vectors read from %0s", path);
      $finish(1);
    end
    if (errors != 0) begin
      $display("FAIL gate enc: %0d of %0d codewords differ from galois", errors, count);
      $finish(1);
    end
    $display("PASS gate enc: %0d codewords match galois", count);
    $finish(0);
  end

endmodule
