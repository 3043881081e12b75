module qs_host_amap
  import qs_pkg::*;
  import qs_host_pkg::*;
(
    input  qs_amap_cfg_t                   amap,
    input  logic                           rank2,
    input  qs_density_e                    density,
    input  logic         [LINE_ADDR_W-1:0] line,
    output qs_host_map_t                   map
);

  localparam int unsigned WIDTH_W = 5;
  localparam int unsigned CAP_W = 6;

  // every run is cut at full row width and only its low bits are kept
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ROW_W-1:0] field(input logic [LINE_ADDR_W-1:0] addr,
                                             input logic [LINE_POS_W-1:0] offset,
                                             input logic [WIDTH_W-1:0] width);
    logic [LINE_ADDR_W-1:0] shifted;
    shifted = addr >> offset;
    return ROW_W'(shifted) & ~({ROW_W{1'b1}} << width);
  endfunction

  logic [WIDTH_W-1:0] rank_width;
  logic [WIDTH_W-1:0] ba_width;
  logic [WIDTH_W-1:0] row_width;
  logic [WIDTH_W-1:0] col_lo_width;
  logic [WIDTH_W-1:0] col_hi_width;
  logic [CAP_W-1:0] capacity_bits;

  logic [ROW_W-1:0] sc_raw;
  logic [ROW_W-1:0] rank_raw;
  logic [ROW_W-1:0] bg_raw;
  logic [ROW_W-1:0] ba_raw;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] col_lo;
  logic [ROW_W-1:0] col_hi;
  logic [ROW_W-1:0] col;
  // verilator lint_on UNUSEDSIGNAL
  logic [BG_W-1:0] bg_hash;
  logic [BA_W-1:0] ba_hash;

  // field widths
  assign rank_width = WIDTH_W'(rank2);
  assign ba_width = WIDTH_W'(qs_ba_bits(density));
  assign row_width = qs_row_bits(density);
  assign col_lo_width = WIDTH_W'(amap.col_lo_w);
  assign col_hi_width = WIDTH_W'(COL_W) - col_lo_width;
  assign capacity_bits = CAP_W'(1 + BG_W + COL_W) + CAP_W'(rank_width) + CAP_W'(ba_width) +
      CAP_W'(row_width);

  // field runs
  assign sc_raw = field(line, amap.sc_off, WIDTH_W'(1));
  assign rank_raw = field(line, amap.rank_off, rank_width);
  assign bg_raw = field(line, amap.bg_off, WIDTH_W'(BG_W));
  assign ba_raw = field(line, amap.ba_off, ba_width);
  assign row = field(line, amap.row_off, row_width);
  assign col_lo = field(line, amap.col_lo_off, col_lo_width);
  assign col_hi = field(line, amap.col_hi_off, col_hi_width);
  assign col = (col_hi << col_lo_width) | col_lo;

  // row-parity hashing
  for (genvar i = 0; i < BG_W; i++) begin : g_bg
    assign bg_hash[i] = bg_raw[i] ^ (^(row & amap.xor_bg[i]));
  end

  assign ba_hash[0] = ba_raw[0] ^ (^(row & amap.xor_ba[0]));
  assign ba_hash[1] = (ba_width == WIDTH_W'(BA_W)) && (ba_raw[1] ^ (^(row & amap.xor_ba[1])));

  assign map.sc = sc_raw[0] ^ (^(row & amap.xor_sc));
  assign map.addr.rank = rank2 && (rank_raw[0] ^ (^(row & amap.xor_rank)));
  assign map.addr.bg = bg_hash;
  assign map.addr.ba = ba_hash;
  assign map.addr.row = row;
  assign map.addr.col = col[COL_W-1:0];
  assign map.decerr = ((line >> capacity_bits) != '0);

endmodule
