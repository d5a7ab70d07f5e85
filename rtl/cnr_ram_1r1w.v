module cnr_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer LANES  = 1
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // macro choice
  // the cost of a shape is the footprint of its macros with the 2 um placement halo, in 0.01 um2,
  // so a few large macros win over many small ones of the same bit area
  localparam integer RF_32X46 = 0;
  localparam integer RF_64X64 = 1;
  localparam integer RF_128X64 = 2;
  localparam integer SHAPES = RF_128X64 + 1;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        RF_32X46: shape_depth = 32;
        RF_64X64: shape_depth = 64;
        default:  shape_depth = 128;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        RF_32X46: shape_width = 46;
        default:  shape_width = 64;
      endcase
    end
  endfunction

  function integer shape_cost;
    input integer shape;
    begin
      case (shape)
        RF_32X46: shape_cost = 20966;
        RF_64X64: shape_cost = 39552;
        default:  shape_cost = 46474;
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

  // a macro line holds LANES words, picked by the low address bits and written under the mask
  localparam integer LANE_BITS = (LANES > 1) ? $clog2(LANES) : 0;
  localparam integer LANE_W = (LANES > 1) ? LANE_BITS : 1;
  localparam integer LINES = DEPTH / LANES;
  localparam integer WORDS_W = WIDTH * LANES;

  generate
    if (LANES < 1 || (1 << LANE_BITS) != LANES || LINES * LANES != DEPTH) begin : g_bad_lanes
      cnr_elab_error_ram_lanes u_error ();
    end
  endgenerate

  localparam integer SHAPE = best_shape(LINES, WORDS_W);
  localparam integer MACRO_DEPTH = shape_depth(SHAPE);
  localparam integer MACRO_WIDTH = shape_width(SHAPE);
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (LINES + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WORDS_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer LINE_W = COLUMNS * MACRO_WIDTH;
  localparam integer WIDE_ADDR_W = ADDR_W + MACRO_ADDR_W + ROW_W;

  generate
    if (USE_MACRO == 0) begin : g_model

      // simulation model of a one-read one-write macro
      // a read of the address written in the same cycle returns the old word
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

    end else begin : g_macro

      localparam integer ROW_SLOTS = (ROWS > 1) ? (1 << ROW_W) : 1;

      wire [     WIDE_ADDR_W-1:0] rd_wide;
      wire [     WIDE_ADDR_W-1:0] wr_wide;
      wire [    MACRO_ADDR_W-1:0] rd_word;
      wire [    MACRO_ADDR_W-1:0] wr_word;
      wire [           ROW_W-1:0] rd_row;
      wire [           ROW_W-1:0] wr_row;
      wire [          LANE_W-1:0] rd_lane;
      wire [          LANE_W-1:0] wr_lane;
      wire [          LINE_W-1:0] wr_line;
      wire [          LINE_W-1:0] wr_mask;
      wire [          LINE_W-1:0] rd_line;
      wire [ROW_SLOTS*LINE_W-1:0] rd_lines;
      wire                        unused_bits;

      // address split
      assign rd_wide = {{(MACRO_ADDR_W + ROW_W) {1'b0}}, rd_addr} >> LANE_BITS;
      assign wr_wide = {{(MACRO_ADDR_W + ROW_W) {1'b0}}, wr_addr} >> LANE_BITS;
      assign rd_word = rd_wide[MACRO_ADDR_W-1:0];
      assign wr_word = wr_wide[MACRO_ADDR_W-1:0];
      assign rd_row = (ROWS > 1) ? rd_wide[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
      assign wr_row = (ROWS > 1) ? wr_wide[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
      assign rd_lane = (LANES > 1) ? rd_addr[LANE_W-1:0] : {LANE_W{1'b0}};
      assign wr_lane = (LANES > 1) ? wr_addr[LANE_W-1:0] : {LANE_W{1'b0}};
      assign unused_bits = ^{rd_wide, wr_wide, rd_lines, rd_line, rd_lane};

      // write word in every lane, the mask keeps the other lanes
      genvar lane;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam [LANE_W-1:0] LANE_INDEX = lane;

        assign wr_line[lane*WIDTH+:WIDTH] = wr_data;
        assign wr_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_INDEX}};
      end
      if (LINE_W > WORDS_W) begin : g_pad
        assign wr_line[LINE_W-1:WORDS_W] = {(LINE_W - WORDS_W) {1'b0}};
        assign wr_mask[LINE_W-1:WORDS_W] = {(LINE_W - WORDS_W) {1'b1}};
      end

      // read row select
      // the row of the last read picks the output, because a macro that is not read holds its word
      if (ROWS > 1) begin : g_select
        reg [ROW_W-1:0] rd_row_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_reg <= rd_row;
          end
        end

        assign rd_line = rd_lines[rd_row_reg*LINE_W+:LINE_W];

        if (ROW_SLOTS > ROWS) begin : g_spare
          assign rd_lines[ROW_SLOTS*LINE_W-1:ROWS*LINE_W] = {(ROW_SLOTS - ROWS) * LINE_W{1'b0}};
        end
      end else begin : g_single
        assign rd_line = rd_lines[LINE_W-1:0];
      end

      // read lane select, registered like the row
      if (LANES > 1) begin : g_lanes
        reg [LANE_W-1:0] rd_lane_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_lane_reg <= rd_lane;
          end
        end

        always @(*) begin
          rd_data = rd_line[rd_lane_reg*WIDTH+:WIDTH];
        end
      end else begin : g_one_lane
        always @(*) begin
          rd_data = rd_line[WIDTH-1:0];
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;
        wire read;
        wire write;

        assign read  = rd_en && (rd_row == ROW_INDEX);
        assign write = wr_en && (wr_row == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer BASE = row * LINE_W + column * MACRO_WIDTH;
          localparam integer LANE = column * MACRO_WIDTH;

          if (SHAPE == RF_32X46) begin : g_rf_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read),
                .raddr_in (rd_word),
                .rdata_out(rd_lines[BASE+:MACRO_WIDTH]),
                .wen_in   (write),
                .waddr_in (wr_word),
                .wdata_in (wr_line[LANE+:MACRO_WIDTH]),
                .wmask_in (wr_mask[LANE+:MACRO_WIDTH])
            );
          end else if (SHAPE == RF_64X64) begin : g_rf_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read),
                .raddr_in (rd_word),
                .rdata_out(rd_lines[BASE+:MACRO_WIDTH]),
                .wen_in   (write),
                .waddr_in (wr_word),
                .wdata_in (wr_line[LANE+:MACRO_WIDTH]),
                .wmask_in (wr_mask[LANE+:MACRO_WIDTH])
            );
          end else begin : g_rf_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read),
                .raddr_in (rd_word),
                .rdata_out(rd_lines[BASE+:MACRO_WIDTH]),
                .wen_in   (write),
                .waddr_in (wr_word),
                .wdata_in (wr_line[LANE+:MACRO_WIDTH]),
                .wmask_in (wr_mask[LANE+:MACRO_WIDTH])
            );
          end
        end
      end

    end
  endgenerate

endmodule
