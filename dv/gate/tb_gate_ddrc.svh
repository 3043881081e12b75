localparam int unsigned ID_W = 8;
localparam int unsigned CMD_W = $bits(qs_dfi_cmd_t);
localparam int unsigned SLOTS = NUM_SC * NUM_SLOTS;
localparam int unsigned INIT_DELAY = 4;
localparam int unsigned RESET_CYCLES = 16;
localparam real HALF_PERIOD = 1.389;

logic clk;
logic rst_n;

// axi ports
logic [NUM_PORTS-1:0] s_axi_awvalid;
logic [NUM_PORTS-1:0] s_axi_awready;
logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_awid;
logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr;
logic [NUM_PORTS-1:0][2:0] s_axi_awsize;
logic [NUM_PORTS-1:0][1:0] s_axi_awburst;
logic [NUM_PORTS-1:0] s_axi_wvalid;
logic [NUM_PORTS-1:0] s_axi_wready;
logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_wdata;
logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] s_axi_wstrb;
logic [NUM_PORTS-1:0] s_axi_wlast;
logic [NUM_PORTS-1:0] s_axi_bvalid;
logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_bid;
logic [NUM_PORTS-1:0][1:0] s_axi_bresp;
logic [NUM_PORTS-1:0] s_axi_arvalid;
logic [NUM_PORTS-1:0] s_axi_arready;
logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_arid;
logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr;
logic [NUM_PORTS-1:0][2:0] s_axi_arsize;
logic [NUM_PORTS-1:0][1:0] s_axi_arburst;
logic [NUM_PORTS-1:0] s_axi_rvalid;
logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_rid;
logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata;
logic [NUM_PORTS-1:0][1:0] s_axi_rresp;
logic [NUM_PORTS-1:0] s_axi_rlast;
logic [NUM_PORTS-1:0] s_axi_ruser;

// apb port
logic psel;
logic penable;
logic pwrite;
logic [APB_ADDR_W-1:0] paddr;
logic [APB_DATA_W-1:0] pwdata;
logic [3:0] pstrb;
logic [APB_DATA_W-1:0] prdata;
logic pready;
logic pslverr;
logic irq;

// dfi ports
logic [SLOTS*CMD_W-1:0] dfi_cmd;
logic [SLOTS*PHASE_DATA_W-1:0] dfi_wrdata;
logic [SLOTS-1:0] dfi_wrdata_en;
logic [SLOTS*PHASE_DATA_W-1:0] dfi_rddata;
logic [SLOTS-1:0] dfi_rddata_valid;
logic [NUM_SC-1:0] dfi_reset_n;
logic [NUM_SC-1:0] dfi_init_start;
logic [NUM_SC-1:0] dfi_init_complete;
logic [NUM_SC-1:0][INIT_DELAY-1:0] init_start_q;

integer cycle;
integer errors;

qs_ddrc u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_awready    (s_axi_awready),
    .s_axi_awid       (s_axi_awid),
    .s_axi_awaddr     (s_axi_awaddr),
    .s_axi_awlen      ('0),
    .s_axi_awsize     (s_axi_awsize),
    .s_axi_awburst    (s_axi_awburst),
    .s_axi_awlock     ('0),
    .s_axi_awcache    ('0),
    .s_axi_awprot     ('0),
    .s_axi_awqos      ('0),
    .s_axi_wvalid     (s_axi_wvalid),
    .s_axi_wready     (s_axi_wready),
    .s_axi_wdata      (s_axi_wdata),
    .s_axi_wstrb      (s_axi_wstrb),
    .s_axi_wlast      (s_axi_wlast),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     ('1),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .s_axi_arid       (s_axi_arid),
    .s_axi_araddr     (s_axi_araddr),
    .s_axi_arlen      ('0),
    .s_axi_arsize     (s_axi_arsize),
    .s_axi_arburst    (s_axi_arburst),
    .s_axi_arlock     ('0),
    .s_axi_arcache    ('0),
    .s_axi_arprot     ('0),
    .s_axi_arqos      ('0),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     ('1),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rdata      (s_axi_rdata),
    .s_axi_rresp      (s_axi_rresp),
    .s_axi_rlast      (s_axi_rlast),
    .s_axi_ruser      (s_axi_ruser),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pprot            (3'd0),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .dfi_cmd          (dfi_cmd),
    .dfi_wrdata       (dfi_wrdata),
    .dfi_wrdata_en    (dfi_wrdata_en),
    .dfi_rddata       (dfi_rddata),
    .dfi_rddata_valid (dfi_rddata_valid),
    .dfi_reset_n      (dfi_reset_n),
    .dfi_init_start   (dfi_init_start),
    .dfi_init_complete(dfi_init_complete)
);

initial begin
  clk = 1'b0;
  forever #(HALF_PERIOD) clk = ~clk;
end

// phy answers init_start a few cycles later
for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_phy_init
  always @(posedge clk) init_start_q[sc] <= {init_start_q[sc][INIT_DELAY-2:0], dfi_init_start[sc]};
end

assign dfi_init_complete = {init_start_q[1][INIT_DELAY-1], init_start_q[0][INIT_DELAY-1]};

