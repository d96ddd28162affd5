// APB register offsets and field positions.

// OFFSETS
localparam [11:0] CL2_REG_ID = 12'h000;
localparam [11:0] CL2_REG_VERSION = 12'h004;
localparam [11:0] CL2_REG_BUILD = 12'h008;
localparam [11:0] CL2_REG_STATUS = 12'h00C;
localparam [11:0] CL2_REG_INT_STATUS = 12'h010;
localparam [11:0] CL2_REG_INT_ENABLE = 12'h014;
localparam [11:0] CL2_REG_PART_MASK_CORE = 12'h020;  // core i at +4*i, i = 0..7
localparam [11:0] CL2_REG_PART_MASK_IO = 12'h040;
localparam [11:0] CL2_REG_ERR_INFO = 12'h080;
localparam [11:0] CL2_REG_ERR_ADDR_LO = 12'h084;
localparam [11:0] CL2_REG_ERR_ADDR_HI = 12'h088;
localparam [11:0] CL2_REG_ERR_CLEAR = 12'h08C;
localparam [11:0] CL2_REG_CNT_ECC_CORR = 12'h090;
localparam [11:0] CL2_REG_CNT_ECC_UNCORR = 12'h094;
localparam [11:0] CL2_REG_CNT_BUS_ERR = 12'h098;
localparam [11:0] CL2_REG_CNT_PROTO_ERR = 12'h09C;
localparam [11:0] CL2_REG_ERR_OVERFLOW = 12'h0A0;
localparam [11:0] CL2_REG_SCRUB_INTERVAL = 12'h0C0;
localparam [11:0] CL2_REG_SCRUB_PASSES = 12'h0C4;
localparam [11:0] CL2_REG_MNT_CMD = 12'h100;
localparam [11:0] CL2_REG_MNT_STATUS = 12'h104;
localparam [11:0] CL2_REG_MNT_ADDR_LO = 12'h108;
localparam [11:0] CL2_REG_MNT_ADDR_HI = 12'h10C;
localparam [11:0] CL2_REG_MNT_ROW = 12'h110;
localparam [11:0] CL2_REG_FLUSH_CTRL = 12'h120;
localparam [11:0] CL2_REG_FLUSH_PROGRESS = 12'h124;
localparam [11:0] CL2_REG_PF_CTRL = 12'h200;  // core i at +4*i, i = 0..7
localparam [11:0] CL2_REG_PF_THRESHOLD = 12'h220;
localparam [11:0] CL2_REG_PERF_CTRL = 12'h400;
localparam [11:0] CL2_REG_PERF_CORE_REQ = 12'h480;  // core c at +8*c
localparam [11:0] CL2_REG_PERF_AXI = 12'h4C0;  // port p reads at +16*p, writes at +16*p+8
localparam [11:0] CL2_REG_PERF_BANK = 12'h600;  // bank b, event e at +0x80*b+8*e

// FIXED VALUES
localparam [31:0] CL2_ID_VALUE = 32'h434C_3200;
localparam [31:0] CL2_VERSION_VALUE = 32'h0001_0000;

// BUILD
localparam integer CL2_BUILD_BANKS_LSB = 0;
localparam integer CL2_BUILD_BANKS_W = 3;
localparam integer CL2_BUILD_SETS_LSB = 4;
localparam integer CL2_BUILD_SETS_W = 4;
localparam integer CL2_BUILD_PREFETCH = 8;
localparam integer CL2_BUILD_ATOMICS = 9;
localparam integer CL2_BUILD_IO = 10;
localparam integer CL2_BUILD_ECC = 11;
localparam integer CL2_BUILD_COUNTERS = 12;

// STATUS
localparam integer CL2_STATUS_INIT_DONE = 0;

// INT_STATUS AND INT_ENABLE
localparam integer CL2_INT_W = 7;
localparam integer CL2_INT_ECC_CORR = 0;
localparam integer CL2_INT_ECC_UNCORR = 1;
localparam integer CL2_INT_FILL_BUS = 2;
localparam integer CL2_INT_WB_BUS = 3;
localparam integer CL2_INT_PROTOCOL = 4;
localparam integer CL2_INT_ERR_W = 5;  // bits 4:0 are the error events
localparam integer CL2_INT_MNT_DONE = 5;
localparam integer CL2_INT_FLUSH_DONE = 6;

// PARTITION MASKS
localparam integer CL2_PART_MASK_W = 16;
localparam integer CL2_PART_MASKS = 9;  // cores 0..7, then the I/O port
localparam integer CL2_REG_STRIDE = 4;

// ERROR LOG
localparam integer CL2_ERR_INFO_VALID = 0;
localparam integer CL2_ERR_INFO_TYPE_LSB = 1;
localparam integer CL2_ERR_INFO_TYPE_W = 3;
localparam integer CL2_ERR_INFO_SYNDROME_LSB = 8;
localparam integer CL2_ERR_INFO_SYNDROME_W = 8;
localparam integer CL2_ERR_INFO_BANK_LSB = 16;
localparam integer CL2_ERR_INFO_BANK_W = 2;
localparam integer CL2_ERR_ADDR_HI_W = 12;
localparam integer CL2_ERR_CLEAR_VALID = 0;

// ERROR EVENT PORTS OF A BANK
// Every port carries its own valid, type, line and syndrome, so a bank can
// report one event per port in the same cycle.
localparam integer CL2_ERR_PORTS = 4;
localparam integer CL2_ERR_PORT_ARRAY = 0;  // data-array reads, ECC events
localparam integer CL2_ERR_PORT_FILL = 1;  // fill bus errors
localparam integer CL2_ERR_PORT_PROTOCOL = 2;  // protocol errors
localparam integer CL2_ERR_PORT_VICTIM = 3;  // victim RAM reads, ECC events

// ERROR COUNTERS
localparam integer CL2_CNT_W = 32;

// MAINTENANCE
localparam integer CL2_MNT_CMD_OP_LSB = 0;
localparam integer CL2_MNT_STATUS_BUSY = 0;
localparam integer CL2_MNT_STATUS_FLUSH = 1;
localparam integer CL2_MNT_STATUS_OP_LSB = 4;  // status of the last operation, 2 bits
localparam integer CL2_MNT_STATUS_FLUSH_ERR = 6;
localparam integer CL2_MNT_ADDR_HI_W = 12;
localparam integer CL2_MNT_ROW_WAY_LSB = 0;
localparam integer CL2_MNT_ROW_SET_LSB = 4;
localparam integer CL2_MNT_ROW_SET_W = 16;
localparam integer CL2_MNT_ROW_BANK_LSB = 24;
localparam integer CL2_FLUSH_CTRL_START = 0;

// PREFETCHER
localparam integer CL2_PF_ENABLE = 0;
localparam integer CL2_PF_DEGREE_LSB = 4;
localparam integer CL2_PF_DEGREE_W = 3;
localparam integer CL2_PF_DISTANCE_LSB = 8;
localparam integer CL2_PF_DISTANCE_W = 4;
localparam integer CL2_PF_THRESHOLD_W = 6;
localparam integer CL2_PF_THRESHOLD_MAX = 32;
localparam integer CL2_PF_THRESHOLD_RESET = 24;

// PERFORMANCE COUNTERS
localparam integer CL2_PERF_CTRL_FREEZE = 0;
localparam integer CL2_PERF_CTRL_CLEAR = 1;
localparam integer CL2_PERF_LOW_W = 32;  // bits 31:0 at +0, bits 47:32 at +4
localparam integer CL2_PERF_STRIDE = 8;
localparam integer CL2_PERF_AXI_STRIDE = 16;
localparam integer CL2_PERF_BANK_STRIDE = 128;
