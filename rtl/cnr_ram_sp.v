module cnr_ram_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  // macro choice
  // the cost of a shape is the footprint of its macros with the 2 um placement halo, in 0.01 um2,
  // so a few large macros win over many small ones of the same bit area
  localparam integer RAM_64X21 = 0;
  localparam integer RAM_64X25 = 1;
  localparam integer RAM_64X28 = 2;
  localparam integer RAM_64X256 = 3;
  localparam integer RAM_128X64 = 4;
  localparam integer RAM_256X32 = 5;
  localparam integer RAM_256X34 = 6;
  localparam integer RAM_256X256 = 7;
  localparam integer RAM_2048X39 = 8;
  localparam integer SHAPES = RAM_2048X39 + 1;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        RAM_64X21: shape_depth = 64;
        RAM_64X25: shape_depth = 64;
        RAM_64X28: shape_depth = 64;
        RAM_64X256: shape_depth = 64;
        RAM_128X64: shape_depth = 128;
        RAM_256X32: shape_depth = 256;
        RAM_256X34: shape_depth = 256;
        RAM_256X256: shape_depth = 256;
        default: shape_depth = 2048;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        RAM_64X21: shape_width = 21;
        RAM_64X25: shape_width = 25;
        RAM_64X28: shape_width = 28;
        RAM_64X256: shape_width = 256;
        RAM_128X64: shape_width = 64;
        RAM_256X32: shape_width = 32;
        RAM_256X34: shape_width = 34;
        RAM_256X256: shape_width = 256;
        default: shape_width = 39;
      endcase
    end
  endfunction

  function integer shape_cost;
    input integer shape;
    begin
      case (shape)
        RAM_64X21: shape_cost = 14455;
        RAM_64X25: shape_cost = 17110;
        RAM_64X28: shape_cost = 18630;
        RAM_64X256: shape_cost = 189230;
        RAM_128X64: shape_cost = 53043;
        RAM_256X32: shape_cost = 56856;
        RAM_256X34: shape_cost = 59478;
        RAM_256X256: shape_cost = 327800;
        default: shape_cost = 415070;
      endcase
    end
  endfunction

  function integer best_shape;
    input integer depth;
    input integer width;
    integer shape;
    integer cost;
    integer best_cost;
    begin
      best_shape = 0;
      best_cost  = 0;
      for (shape = 0; shape < SHAPES; shape = shape + 1) begin
        cost = ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
            ((width + shape_width(shape) - 1) / shape_width(shape)) * shape_cost(shape);
        if (shape == 0 || cost < best_cost) begin
          best_shape = shape;
          best_cost  = cost;
        end
      end
    end
  endfunction

`ifdef CNR_RAM_MACROS
  localparam integer MACRO_LIMIT = 4096;
  localparam integer USE_MACRO = (WIDTH * DEPTH > MACRO_LIMIT) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  localparam integer SHAPE = best_shape(DEPTH, WIDTH);
  localparam integer MACRO_DEPTH = shape_depth(SHAPE);
  localparam integer MACRO_WIDTH = shape_width(SHAPE);
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer LINE_W = COLUMNS * MACRO_WIDTH;
  localparam integer WIDE_ADDR_W = ADDR_W + MACRO_ADDR_W + ROW_W;

  generate
    if (USE_MACRO == 0) begin : g_model

      // simulation model of a one-port macro without write mask
      // a write cycle leaves the read data unchanged
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata <= mem[addr];
          end
        end
      end

    end else begin : g_macro

      localparam integer ROW_SLOTS = (ROWS > 1) ? (1 << ROW_W) : 1;

      wire [     WIDE_ADDR_W-1:0] addr_wide;
      wire [    MACRO_ADDR_W-1:0] word;
      wire [           ROW_W-1:0] row_addr;
      wire [          LINE_W-1:0] wdata_line;
      wire [ROW_SLOTS*LINE_W-1:0] rd_lines;
      wire                        unused_bits;

      // address split
      assign addr_wide = {{(MACRO_ADDR_W + ROW_W) {1'b0}}, addr};
      assign word = addr_wide[MACRO_ADDR_W-1:0];
      assign row_addr = (ROWS > 1) ? addr_wide[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
      assign unused_bits = ^{addr_wide, rd_lines};

      // write word padding
      assign wdata_line[WIDTH-1:0] = wdata;
      if (LINE_W > WIDTH) begin : g_pad
        assign wdata_line[LINE_W-1:WIDTH] = {(LINE_W - WIDTH) {1'b0}};
      end

      // read row select
      // the row of the last read picks the output, because a write or an idle cycle leaves every macro
      // holding its word
      if (ROWS > 1) begin : g_select
        reg [ROW_W-1:0] row_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            row_reg <= row_addr;
          end
        end

        always @(*) begin
          rdata = rd_lines[row_reg*LINE_W+:WIDTH];
        end

        if (ROW_SLOTS > ROWS) begin : g_spare
          assign rd_lines[ROW_SLOTS*LINE_W-1:ROWS*LINE_W] = {(ROW_SLOTS - ROWS) * LINE_W{1'b0}};
        end
      end else begin : g_single
        always @(*) begin
          rdata = rd_lines[WIDTH-1:0];
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;
        wire select;

        assign select = en && (row_addr == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer BASE = row * LINE_W + column * MACRO_WIDTH;
          localparam integer LANE = column * MACRO_WIDTH;

          if (SHAPE == RAM_64X21) begin : g_ram_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end else if (SHAPE == RAM_64X25) begin : g_ram_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end else if (SHAPE == RAM_64X28) begin : g_ram_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end else if (SHAPE == RAM_64X256) begin : g_ram_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end else if (SHAPE == RAM_128X64) begin : g_ram_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end else if (SHAPE == RAM_256X32) begin : g_ram_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end else if (SHAPE == RAM_256X34) begin : g_ram_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end else if (SHAPE == RAM_256X256) begin : g_ram_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end else begin : g_ram_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_line[LANE+:MACRO_WIDTH]),
                .rd_out (rd_lines[BASE+:MACRO_WIDTH])
            );
          end
        end
      end

    end
  endgenerate

endmodule
