interface cl2_axi_if (
  input logic clk
);

  // WRITE ADDRESS
  logic         awvalid;
  logic         awready;
  logic [  5:0] awid;
  logic [ 43:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;

  // WRITE DATA
  logic         wvalid;
  logic         wready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;

  // WRITE RESPONSE
  logic         bvalid;
  logic         bready;
  logic [  5:0] bid;
  logic [  1:0] bresp;

  // READ ADDRESS
  logic         arvalid;
  logic         arready;
  logic [  5:0] arid;
  logic [ 43:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;

  // READ DATA
  logic         rvalid;
  logic         rready;
  logic [  5:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;

endinterface
