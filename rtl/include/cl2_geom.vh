// Bank and set geometry derived from the BANKS and SETS parameters.
//
// Included inside a module body that declares the parameters BANKS (1, 2 or
// 4) and SETS (a power of two, at least 2). Needs cl2_defs.vh first.

// DERIVED WIDTHS
localparam integer CL2_BANK_W  = (BANKS > 1) ? $clog2(BANKS) : 0;
localparam integer CL2_SET_W   = $clog2(SETS);
localparam integer CL2_TAG_W   = CL2_LA_W - CL2_BANK_W - CL2_SET_W;
localparam integer CL2_TAG_LSB = CL2_BANK_W + CL2_SET_W;
localparam integer CL2_SEL_W   = (CL2_BANK_W > 0) ? CL2_BANK_W : 1;
localparam integer CL2_ROWS    = SETS * CL2_WAYS;
localparam integer CL2_ROW_W   = CL2_SET_W + CL2_WAY_W;

// BANK HASH
/* verilator lint_off UNUSEDSIGNAL */  // each function uses only its own field of the line address
// The bank is the low line-address bits folded with the lowest tag bits, so
// the full line address can be rebuilt from bank, set and stored tag.
function [CL2_BANK_ID_W-1:0] cl2_bank_of;
  input [CL2_LA_W-1:0] line_addr;
  begin
    cl2_bank_of = {CL2_BANK_ID_W{1'b0}};
    if (CL2_BANK_W > 0) begin
      cl2_bank_of[CL2_SEL_W-1:0] = line_addr[CL2_SEL_W-1:0]
                                 ^ line_addr[CL2_TAG_LSB+:CL2_SEL_W];
    end
  end
endfunction

function [CL2_SET_W-1:0] cl2_set_of;
  input [CL2_LA_W-1:0] line_addr;
  begin
    cl2_set_of = line_addr[CL2_BANK_W+:CL2_SET_W];
  end
endfunction

function [CL2_TAG_W-1:0] cl2_tag_of;
  input [CL2_LA_W-1:0] line_addr;
  begin
    cl2_tag_of = line_addr[CL2_TAG_LSB+:CL2_TAG_W];
  end
endfunction

function [CL2_LA_W-1:0] cl2_line_of;
  input [CL2_BANK_ID_W-1:0] bank;
  input [CL2_SET_W-1:0]     set;
  input [CL2_TAG_W-1:0]     tag;
  reg   [CL2_LA_W-1:0]      line_addr;
  begin
    line_addr = {CL2_LA_W{1'b0}};
    line_addr[CL2_TAG_LSB+:CL2_TAG_W] = tag;
    line_addr[CL2_BANK_W+:CL2_SET_W]  = set;
    if (CL2_BANK_W > 0) begin
      line_addr[CL2_SEL_W-1:0] = bank[CL2_SEL_W-1:0] ^ tag[CL2_SEL_W-1:0];
    end
    cl2_line_of = line_addr;
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */
