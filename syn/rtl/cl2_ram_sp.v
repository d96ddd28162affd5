// Single-port SRAM wrapper for synthesis, tiled onto ASAP7 fakeram macros.
module cl2_ram_sp #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived, leave at default
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // MACRO CHOICE
  // The macro with the least total area wins. Arrays of 4,096 bits or less
  // stay in flops.
  localparam integer FLOP_BITS = 4096;
  localparam integer MACRO_2048X39 = 0;
  localparam integer MACRO_256X256 = 1;
  localparam integer MACRO_64X256 = 2;
  localparam integer KINDS = 3;

  function integer macro_depth;
    input integer kind;
    macro_depth = (kind == MACRO_2048X39) ? 2048 : (kind == MACRO_256X256) ? 256 : 64;
  endfunction

  function integer macro_width;
    input integer kind;
    macro_width = (kind == MACRO_2048X39) ? 39 : 256;
  endfunction

  function integer macro_area;  // square micrometres from the liberty files
    input integer kind;
    macro_area = (kind == MACRO_2048X39) ? 3354 : (kind == MACRO_256X256) ? 2752 : 1517;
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

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

      // INPUT REGISTER
      reg              en_q;
      reg              we_q;
      reg [ADDR_W-1:0] addr_q;
      reg [ WIDTH-1:0] wdata_q;

      always @(posedge clk) begin
        en_q <= en;
        if (en) begin
          we_q    <= we;
          addr_q  <= addr;
          wdata_q <= wdata;
        end
      end

      // ARRAY AND READ REGISTER
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en_q) begin
          if (we_q) begin
            mem[addr_q] <= wdata_q;
          end else begin
            rdata_q <= mem[addr_q];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macros

      // The macro's own input latches take the place of the input register,
      // so the macro samples en, we, addr and wdata directly and its output
      // is captured in the read register one cycle later. Cycle timing is
      // that of the behavioural model.
      wire [ROW_W+MACRO_ADDR_W-1:0] full_addr = addr;  // zero-extended
      wire [               ROW_W-1:0] row = full_addr[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
      wire [        MACRO_ADDR_W-1:0] macro_addr = full_addr[MACRO_ADDR_W-1:0];
      wire [ COLUMNS*MACRO_WIDTH-1:0] macro_wdata = wdata;  // zero-extended
      wire [ COLUMNS*MACRO_WIDTH-1:0] macro_rdata[0:ROWS-1];

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire chip_enable = en && (row == r);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          if (KIND == MACRO_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == MACRO_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // READ REGISTER
      reg             read_q;
      reg [ROW_W-1:0] row_q;
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        read_q <= en && !we;
        if (en && !we) begin
          row_q <= row;
        end
        if (read_q) begin
          rdata_q <= macro_rdata[row_q][WIDTH-1:0];
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
