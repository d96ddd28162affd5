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
localparam integer CL2_INT_W = 5;
localparam integer CL2_INT_ECC_CORR = 0;
localparam integer CL2_INT_ECC_UNCORR = 1;
localparam integer CL2_INT_FILL_BUS = 2;
localparam integer CL2_INT_WB_BUS = 3;
localparam integer CL2_INT_PROTOCOL = 4;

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

// ERROR COUNTERS
localparam integer CL2_CNT_W = 32;
