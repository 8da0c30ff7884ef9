module cs_ram_macro_sp #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 576,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // Compiler shapes: the array's depth rounded up to a power of two, and its
  // width in equal columns of at most 144 bits, each a multiple of 8. An
  // array without a compiler shape is tiled from the platform's macros of 64
  // or 256 rows of 256 bits.
  localparam integer SHAPE_AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer SHAPE_DEPTH = 1 << SHAPE_AW;
  localparam integer SHAPE_COLS = (WIDTH + 143) / 144;
  localparam integer SHAPE_W = ((WIDTH + SHAPE_COLS - 1) / SHAPE_COLS + 7) / 8 * 8;
  localparam integer SHAPE = (SHAPE_DEPTH == 32 && SHAPE_W == 144) ? 1 : 0;

  localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam integer MACRO_AW = (DEPTH <= 64) ? 6 : 8;
  localparam integer MACRO_W = (SHAPE != 0) ? SHAPE_W : 256;
  localparam integer COLS = (SHAPE != 0) ? SHAPE_COLS : (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS = (SHAPE != 0) ? 1 : (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_W;

  wire [     PAD_W-1:0] macro_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
  wire [          15:0] shape_addr = {{(16 - ADDR_W) {1'b0}}, ram_addr};
  wire [  MACRO_AW-1:0] macro_addr;
  wire [     ROW_W-1:0] macro_row;
  wire [PAD_W*ROWS-1:0] macro_rdata;
  reg  [     ROW_W-1:0] macro_row_q;

  // address split
  generate
    if (SHAPE == 0 && ADDR_W > MACRO_AW) begin : g_split
      assign macro_addr = ram_addr[MACRO_AW-1:0];
      assign macro_row  = ram_addr[ADDR_W-1:MACRO_AW];
    end else begin : g_narrow
      assign macro_addr = shape_addr[MACRO_AW-1:0];
      assign macro_row  = {ROW_W{1'b0}};
    end
  endgenerate

  // read row follows the access by one cycle
  always @(posedge clk) begin
    if (ram_en && !ram_we) macro_row_q <= macro_row;
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire macro_ce = ram_en && (macro_row == row[ROW_W-1:0]);
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (SHAPE == 1) begin : g_32x144
          fakeram7_32x144 u_macro (
              .clk    (clk),
              .ce_in  (macro_ce),
              .we_in  (ram_we),
              .addr_in(shape_addr[4:0]),
              .wd_in  (macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_DEPTH == 64) begin : g_small
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (macro_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end else begin : g_large
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (macro_ce),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

  assign ram_rdata = macro_rdata[macro_row_q*PAD_W+:WIDTH];

endmodule
