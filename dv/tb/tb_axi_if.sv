interface tb_axi_if (
    input logic clk
);
  import qs_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [           7:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;

  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;

  logic                  bvalid;
  logic                  bready;
  logic [           7:0] bid;
  logic [           1:0] bresp;

  logic                  arvalid;
  logic                  arready;
  logic [           7:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;

  logic                  rvalid;
  logic                  rready;
  logic [           7:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  ruser;

  task automatic clear_master();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    awlock  <= 1'b0;
    arlock  <= 1'b0;
  endtask

endinterface
