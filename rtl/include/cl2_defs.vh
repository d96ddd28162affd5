// Chalcocite-L2 constants shared by every unit.
//
// Included inside a module body, after its parameter list. There is no
// include guard because every module needs its own copy of the localparams.

// GEOMETRY
localparam integer CL2_NCORE       = 8;
localparam integer CL2_CORE_W      = 3;
localparam integer CL2_WAYS        = 16;
localparam integer CL2_WAY_W       = 4;
localparam integer CL2_PA_W        = 44;
localparam integer CL2_LA_W        = 38;
localparam integer CL2_OFFSET_W    = 6;
localparam integer CL2_BEAT_W      = 256;
localparam integer CL2_LINE_W      = 512;
localparam integer CL2_BEAT_BYTES  = 32;
localparam integer CL2_LINE_BYTES  = 64;
localparam integer CL2_ECC_W       = 64;
localparam integer CL2_BANK_ID_W   = 2;
localparam integer CL2_PLRU_W      = 15;

// REQUEST SOURCES AT A BANK
localparam integer CL2_NSRC        = 10;
localparam integer CL2_SRC_W       = 4;
localparam [3:0]   CL2_SRC_IO      = 4'd8;
localparam [3:0]   CL2_SRC_PF      = 4'd9;

// RESOURCES PER BANK
localparam integer CL2_MSHRS       = 32;
localparam integer CL2_MSHR_W      = 5;
localparam integer CL2_VICTIMS     = 8;
localparam integer CL2_VICTIM_W    = 3;
localparam integer CL2_TRACKERS    = 32;
localparam integer CL2_TRACKER_W   = 5;
localparam integer CL2_RSP_SLOTS   = 3;  // per core, any message
localparam integer CL2_WBACK_SLOTS = 2;  // per core, WbAck only

// CORE PORT CREDITS
localparam integer CL2_REQ_CREDITS  = 3;
localparam integer CL2_SRSP_CREDITS = 2;
localparam integer CL2_ACK_CREDITS  = 4;
localparam integer CL2_CREDIT_W     = 4;

// CORE PORT FIELD WIDTHS
localparam integer CL2_TXN_W       = 6;
localparam integer CL2_CTAG_W      = 7;
localparam integer CL2_STAG_W      = 8;
localparam integer CL2_STAG_IDX_W  = 6;
localparam integer CL2_REQ_OP_W    = 2;
localparam integer CL2_SNP_OP_W    = 1;
localparam integer CL2_SRSP_OP_W   = 3;
localparam integer CL2_RSP_OP_W    = 3;
localparam integer CL2_STATUS_W    = 2;
localparam integer CL2_AMO_OP_W    = 4;
localparam integer CL2_AMO_W       = 64;

// REQ OPCODES
localparam [1:0] CL2_REQ_READ_SHARED  = 2'd0;
localparam [1:0] CL2_REQ_READ_UNIQUE  = 2'd1;
localparam [1:0] CL2_REQ_CLEAN_UNIQUE = 2'd2;
localparam [1:0] CL2_REQ_AMO          = 2'd3;

// BANK OPERATION OPCODES
// Opcode of a request at the crossbar and in the bank. Core requests keep
// their REQ code in the low bits.
localparam integer CL2_BOP_W            = 3;
localparam [2:0]   CL2_BOP_READ_SHARED  = 3'd0;
localparam [2:0]   CL2_BOP_READ_UNIQUE  = 3'd1;
localparam [2:0]   CL2_BOP_CLEAN_UNIQUE = 3'd2;
localparam [2:0]   CL2_BOP_AMO          = 3'd3;
localparam [2:0]   CL2_BOP_IO_READ      = 3'd4;
localparam [2:0]   CL2_BOP_IO_WRITE     = 3'd5;
localparam [2:0]   CL2_BOP_IO_MERGE     = 3'd6;
localparam [2:0]   CL2_BOP_PREFETCH     = 3'd7;

// MAINTENANCE OPCODES
localparam integer CL2_MOP_W              = 3;
localparam [2:0]   CL2_MOP_CLEAN_ADDR     = 3'd0;
localparam [2:0]   CL2_MOP_CLEAN_INV_ADDR = 3'd1;
localparam [2:0]   CL2_MOP_CLEAN_WAY      = 3'd2;
localparam [2:0]   CL2_MOP_CLEAN_INV_WAY  = 3'd3;
localparam [2:0]   CL2_MOP_SCRUB_WAY      = 3'd4;

// SNP OPCODES
localparam [0:0] CL2_SNP_SHARED     = 1'b0;
localparam [0:0] CL2_SNP_INVALIDATE = 1'b1;

// SRSP OPCODES
localparam [2:0] CL2_SRSP_INV        = 3'd0;
localparam [2:0] CL2_SRSP_SHARED     = 3'd1;
localparam [2:0] CL2_SRSP_INV_DATA   = 3'd2;
localparam [2:0] CL2_SRSP_SHARED_DATA = 3'd3;
localparam [2:0] CL2_SRSP_WRITEBACK  = 3'd4;
localparam [2:0] CL2_SRSP_EVICT      = 3'd5;

// RSP OPCODES
localparam [2:0] CL2_RSP_DATA_SHARED = 3'd0;
localparam [2:0] CL2_RSP_DATA_UNIQUE = 3'd1;
localparam [2:0] CL2_RSP_UPGRADE_ACK = 3'd2;
localparam [2:0] CL2_RSP_WB_ACK      = 3'd3;
localparam [2:0] CL2_RSP_AMO_RESULT  = 3'd4;
localparam [2:0] CL2_RSP_IO_DATA     = 3'd5;
localparam [2:0] CL2_RSP_IO_DONE     = 3'd6;

// RESPONSE STATUS
localparam [1:0] CL2_STATUS_OKAY    = 2'd0;
localparam [1:0] CL2_STATUS_BUS_ERR = 2'd1;
localparam [1:0] CL2_STATUS_ECC_ERR = 2'd2;
localparam [1:0] CL2_STATUS_UNSUPP  = 2'd3;
// On I/O responses code 3 carries a DECERR from memory.
localparam [1:0] CL2_STATUS_DEC_ERR = 2'd3;

// AMO OPERATIONS
localparam [3:0] CL2_AMO_SWAP = 4'd0;
localparam [3:0] CL2_AMO_ADD  = 4'd1;
localparam [3:0] CL2_AMO_AND  = 4'd2;
localparam [3:0] CL2_AMO_OR   = 4'd3;
localparam [3:0] CL2_AMO_XOR  = 4'd4;
localparam [3:0] CL2_AMO_MIN  = 4'd5;
localparam [3:0] CL2_AMO_MAX  = 4'd6;
localparam [3:0] CL2_AMO_MINU = 4'd7;
localparam [3:0] CL2_AMO_MAXU = 4'd8;

// MERGE PATH KINDS
localparam integer CL2_RMW_KIND_W       = 2;
localparam [1:0]   CL2_RMW_AMO          = 2'd0;
localparam [1:0]   CL2_RMW_MERGE        = 2'd1;
localparam [1:0]   CL2_RMW_SCRUB        = 2'd2;
localparam integer CL2_SCRUB_INTERVAL_W = 24;

// BYTE-MERGE AND AMO OPERAND FIELDS
localparam integer CL2_STRB_W      = 64;
localparam integer CL2_WORDS       = 8;

// DIRECTORY ENTRY (dirty, sharers, owner valid, owner)
localparam integer CL2_DIR_W         = 13;
localparam integer CL2_DIR_OWNER_LSB = 0;
localparam integer CL2_DIR_OWNER_V   = 3;
localparam integer CL2_DIR_SHARER_LSB = 4;
localparam integer CL2_DIR_DIRTY     = 12;

// ERROR EVENT TYPES
localparam integer CL2_ERR_TYPE_W      = 3;
localparam [2:0]   CL2_ERR_NONE        = 3'd0;
localparam [2:0]   CL2_ERR_ECC_CORR    = 3'd1;
localparam [2:0]   CL2_ERR_ECC_UNCORR  = 3'd2;
localparam [2:0]   CL2_ERR_FILL_BUS    = 3'd3;
localparam [2:0]   CL2_ERR_WB_BUS      = 3'd4;
localparam [2:0]   CL2_ERR_PROTOCOL    = 3'd5;
localparam integer CL2_SYNDROME_W      = 8;

// PERFORMANCE EVENTS OF A BANK (one pulse each per cycle)
localparam integer CL2_PEV_HIT        = 0;
localparam integer CL2_PEV_MISS       = 1;
localparam integer CL2_PEV_EVICT      = 2;
localparam integer CL2_PEV_DIRTY_WB   = 3;
localparam integer CL2_PEV_SNOOP      = 4;
localparam integer CL2_PEV_C2C        = 5;
localparam integer CL2_PEV_WP_RIGHT   = 6;
localparam integer CL2_PEV_WP_WRONG   = 7;
localparam integer CL2_PEV_MSHR_FULL  = 8;
localparam integer CL2_PEV_PF_ISSUE   = 9;
localparam integer CL2_PEV_PF_USEFUL  = 10;
localparam integer CL2_PEV_ECC_CORR   = 11;
localparam integer CL2_PEV_ECC_UNCORR = 12;
localparam integer CL2_PEV_N          = 13;
localparam integer CL2_PERF_CNT_W     = 48;

// AXI
localparam integer CL2_AXI_ID_W     = 6;
localparam integer CL2_IO_ID_W      = 6;
localparam [1:0]   CL2_AXI_OKAY     = 2'b00;
localparam [1:0]   CL2_AXI_EXOKAY   = 2'b01;
localparam [1:0]   CL2_AXI_SLVERR   = 2'b10;
localparam [1:0]   CL2_AXI_DECERR   = 2'b11;
localparam [1:0]   CL2_AXI_FIXED    = 2'b00;
localparam [1:0]   CL2_AXI_INCR     = 2'b01;
localparam [1:0]   CL2_AXI_WRAP     = 2'b10;

// APB
localparam integer CL2_APB_ADDR_W = 12;
localparam integer CL2_APB_DATA_W = 32;

// MAINTENANCE SLOT
localparam integer CL2_MAINT_PERIOD = 32;

// PREFETCH ISSUE
// Cycles a bank's full prefetch queue holds its offered lines before it drops them.
localparam integer CL2_PF_STALL   = 15;
localparam integer CL2_PF_STALL_W = 4;
