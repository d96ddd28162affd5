  // I/O PORT AND PREFETCHER OPERATIONS
  class io_op;
    bit [3:0] src;
    bit [2:0] opcode;  // CL2_BOP_*
    line_t line;
    bit half;
    bit [5:0] txn;
    line_data_t wdata;
    bit [63:0] wstrb;
    longint t_create;
    longint t_p0 = -1;
    longint t_rsp = -1;
    bit responded;
    bit done;
    bit [2:0] rsp_opcode;
    bit [1:0] rsp_status;
    line_data_t data;
    bit first_half;
    int beats;
  endclass
