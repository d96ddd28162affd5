// Crossbar-side signals of the I/O port for one bank.
interface io_bank_if (
    input logic clk
);

  // REQUEST HEAD AND GRANT
  logic         req_valid;
  logic [  2:0] req_opcode;
  logic [ 43:0] req_addr;
  logic [  5:0] req_txn;
  logic [511:0] req_wdata;
  logic [ 63:0] req_wstrb;
  logic         grant;

  // DATA RESPONSES
  logic         rspd_valid;
  logic [  2:0] rspd_opcode;
  logic [  1:0] rspd_status;
  logic [  5:0] rspd_txn;
  logic         rspd_half;
  logic         rspd_last;
  logic [255:0] rspd_data;

  // CONTROL RESPONSES
  logic         rspc_valid;
  logic [  2:0] rspc_opcode;
  logic [  1:0] rspc_status;
  logic [  5:0] rspc_txn;

  logic         rsp_free;

endinterface
