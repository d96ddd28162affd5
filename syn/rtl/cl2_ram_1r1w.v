// Two-port SRAM wrapper for synthesis, tiled onto ASAP7 fakeregfile macros.
module cl2_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived, leave at default
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  // MACRO CHOICE
  // The macro with the least total area wins, and the array stays in flops
  // when flops take less area still. A stored bit in flops is counted at
  // 0.4 um2 (the flop, its write enable and its share of the read
  // multiplexer), so a 32x46 tile pays off from about 1,024 bits on and a
  // 2- or 4-entry line buffer stays in flops.
  localparam integer FLOP_BIT_AREA = 40;  // hundredths of a square micrometre
  localparam integer MACRO_128X64 = 0;
  localparam integer MACRO_64X64 = 1;
  localparam integer MACRO_32X46 = 2;
  localparam integer KINDS = 3;

  function integer macro_depth;
    input integer kind;
    macro_depth = (kind == MACRO_128X64) ? 128 : (kind == MACRO_64X64) ? 64 : 32;
  endfunction

  function integer macro_width;
    input integer kind;
    macro_width = (kind == MACRO_32X46) ? 46 : 64;
  endfunction

  function integer macro_area;  // square micrometres from the liberty files
    input integer kind;
    macro_area = (kind == MACRO_128X64) ? 275 : (kind == MACRO_64X64) ? 229 : 82;
  endfunction

  function integer tile_area;
    input integer kind;
    tile_area = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * macro_area(kind);
  endfunction

  function integer best_kind;
    input integer unused;
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < KINDS; kind = kind + 1) begin
        if (tile_area(kind) < tile_area(best_kind)) best_kind = kind;
      end
    end
  endfunction

  localparam integer KIND = best_kind(0);
  localparam integer MACRO_DEPTH = macro_depth(KIND);
  localparam integer MACRO_WIDTH = macro_width(KIND);
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer USE_FLOPS = DEPTH * WIDTH * FLOP_BIT_AREA <= tile_area(KIND) * 100;

  generate
    if (USE_FLOPS) begin : g_flops

      // INPUT REGISTERS
      reg              re_q;
      reg [ADDR_W-1:0] raddr_q;
      reg              we_q;
      reg [ADDR_W-1:0] waddr_q;
      reg [ WIDTH-1:0] wdata_q;

      always @(posedge clk) begin
        re_q <= re;
        we_q <= we;
        if (re) begin
          raddr_q <= raddr;
        end
        if (we) begin
          waddr_q <= waddr;
          wdata_q <= wdata;
        end
      end

      // ARRAY AND READ REGISTER
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we_q) begin
          mem[waddr_q] <= wdata_q;
        end
        if (re_q) begin
          rdata_q <= mem[raddr_q];
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macros

      // The macro's own input latches take the place of the input registers,
      // and its output is captured in the read register one cycle later. A
      // read and a write of one row in the same cycle must return the old
      // row, as in the behavioural model.
      wire [ROW_W+MACRO_ADDR_W-1:0] full_raddr = raddr;  // zero-extended
      wire [ROW_W+MACRO_ADDR_W-1:0] full_waddr = waddr;  // zero-extended
      wire [               ROW_W-1:0] read_row = full_raddr[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
      wire [               ROW_W-1:0] write_row = full_waddr[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
      wire [ COLUMNS*MACRO_WIDTH-1:0] macro_wdata = wdata;  // zero-extended
      wire [ COLUMNS*MACRO_WIDTH-1:0] macro_rdata[0:ROWS-1];

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire read_enable = re && (read_row == r);
        wire write_enable = we && (write_row == r);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          if (KIND == MACRO_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MACRO_ADDR_W-1:0]),
                .rdata_out(macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MACRO_ADDR_W-1:0]),
                .wdata_in (macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (KIND == MACRO_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MACRO_ADDR_W-1:0]),
                .rdata_out(macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MACRO_ADDR_W-1:0]),
                .wdata_in (macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MACRO_ADDR_W-1:0]),
                .rdata_out(macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MACRO_ADDR_W-1:0]),
                .wdata_in (macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // READ REGISTER
      reg             read_q;
      reg [ROW_W-1:0] row_q;
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        read_q <= re;
        if (re) begin
          row_q <= read_row;
        end
        if (read_q) begin
          rdata_q <= macro_rdata[row_q][WIDTH-1:0];
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
