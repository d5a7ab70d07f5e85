`include "cnr_ldpc_defs.vh"

module cnr_ldpc_engine_output (
    input wire clk,
    input wire rst_n,

    // finished run
    input  wire                            finish_valid,
    output wire                            finish_ready,
    input  wire                            finish_half,
    input  wire [    `CNR_LDPC_CODE_W-1:0] finish_code,
    input  wire [                     2:0] finish_count,
    input  wire [4*`CNR_LDPC_ITER_W-1:0] finish_iter,
    input  wire [                     3:0] finish_decoded,

    // hard decisions from the column store
    output wire                                       app_rd_en,
    output wire                                       app_rd_half,
    output wire [                `CNR_LDPC_COL_W-1:0] app_rd_addr,
    input  wire [`CNR_LDPC_LANES*`CNR_LDPC_APP_W-1:0] app_rd_data,
    output reg                                        app_free,

    // results
    output wire                            res_valid,
    output wire [                     2:0] res_count,
    output wire [4*`CNR_LDPC_ITER_W-1:0] res_iter,
    output wire [                     3:0] res_decoded,
    input  wire                            res_rd_en,
    input  wire [                     1:0] res_rd_cw,
    input  wire [                     4:0] res_rd_beat,
    output reg  [    `CNR_LDPC_DATA_W-1:0] res_rd_data,
    input  wire                            res_done
);

  localparam integer LANES = `CNR_LDPC_LANES;
  localparam integer APP_W = `CNR_LDPC_APP_W;
  localparam integer BEATS = 32;
  localparam integer HALF_BITS = BEATS * `CNR_LDPC_DATA_W;
  localparam integer ITER_W = `CNR_LDPC_ITER_W;

  // unload of the information columns
  reg                        unload_reg;
  reg                        unload_half_reg;
  reg [`CNR_LDPC_COL_W-1:0] unload_column_reg;
  reg [`CNR_LDPC_COL_W-1:0] unload_last_reg;
  reg [                1:0] unload_lift_reg;
  reg                        clear_reg;
  reg                        arrive_reg;
  reg                        arrive_last_reg;
  reg [`CNR_LDPC_COL_W-1:0] arrive_column_reg;
  reg                        write_reg;
  reg                        write_last_reg;
  reg [`CNR_LDPC_COL_W-1:0] write_column_reg;
  reg [          LANES-1:0] decision_reg;

  // output halves
  reg  [     HALF_BITS-1:0] bits_reg           [0:1];
  reg  [               1:0] full_reg;
  reg                        fill_reg;
  reg                        drain_reg;
  reg  [               2:0] count_reg          [0:1];
  reg  [      4*ITER_W-1:0] iter_reg           [0:1];
  reg  [               3:0] decoded_reg        [0:1];
  reg  [               1:0] half_lift_reg      [0:1];
  wire                       accept;
  integer                    lane;

  assign finish_ready = !unload_reg && !write_reg && !arrive_reg && !full_reg[fill_reg] && rst_n;
  assign accept = finish_valid && finish_ready;
  assign app_rd_en = unload_reg;
  assign app_rd_half = unload_half_reg;
  assign app_rd_addr = unload_column_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unload_reg <= 1'b0;
      clear_reg <= 1'b0;
      arrive_reg <= 1'b0;
      write_reg <= 1'b0;
      app_free <= 1'b0;
      full_reg <= 2'b00;
      fill_reg <= 1'b0;
      drain_reg <= 1'b0;
    end else begin
      clear_reg  <= accept;
      arrive_reg <= unload_reg;
      write_reg  <= arrive_reg;
      app_free   <= write_reg && write_last_reg;
      if (accept) begin
        unload_reg <= 1'b1;
      end else if (unload_reg && (unload_column_reg == unload_last_reg)) begin
        unload_reg <= 1'b0;
      end
      if (write_reg && write_last_reg) begin
        full_reg[fill_reg] <= 1'b1;
        fill_reg <= !fill_reg;
      end
      if (res_done && full_reg[drain_reg]) begin
        full_reg[drain_reg] <= 1'b0;
        drain_reg <= !drain_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      unload_half_reg <= finish_half;
      unload_column_reg <= {`CNR_LDPC_COL_W{1'b0}};
      unload_lift_reg <= finish_code[`CNR_LDPC_CODE_LIFT];
      case (finish_code[`CNR_LDPC_CODE_RATE])
        2'd0: unload_last_reg <= 5'd11;
        2'd1: unload_last_reg <= 5'd15;
        2'd2: unload_last_reg <= 5'd17;
        default: unload_last_reg <= 5'd19;
      endcase
      count_reg[fill_reg] <= finish_count;
      iter_reg[fill_reg] <= finish_iter;
      decoded_reg[fill_reg] <= finish_decoded;
      half_lift_reg[fill_reg] <= finish_code[`CNR_LDPC_CODE_LIFT];
    end else if (unload_reg) begin
      unload_column_reg <= unload_column_reg + 1'b1;
    end
    arrive_last_reg <= unload_reg && (unload_column_reg == unload_last_reg);
    arrive_column_reg <= unload_column_reg;
    write_last_reg <= arrive_last_reg;
    write_column_reg <= arrive_column_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      decision_reg[lane] <= app_rd_data[lane*APP_W+APP_W-1];
    end
  end

  // Every bit of a half has one column and lane per lifting size, so the column words are scattered into
  // codeword order with a fixed pattern. Codeword g of a run starts at beat g * 32 / G.
  reg [23:0] column_hot;
  integer column;

  always @(*) begin
    for (column = 0; column < 24; column = column + 1) begin
      column_hot[column] = write_reg && (write_column_reg == column[`CNR_LDPC_COL_W-1:0]);
    end
  end

  genvar position;
  generate
    for (position = 0; position < HALF_BITS; position = position + 1) begin : g_bit
      localparam integer REGION_24 = HALF_BITS / 4;
      localparam integer REGION_48 = HALF_BITS / 2;
      localparam integer COLUMN_24 = (position % REGION_24) / 24;
      localparam integer COLUMN_48 = (position % REGION_48) / 48;
      localparam integer COLUMN_96 = position / 96;
      localparam integer LANE_24 = (position / REGION_24) * 24 + (position % REGION_24) % 24;
      localparam integer LANE_48 = (position / REGION_48) * 48 + (position % REGION_48) % 48;
      localparam integer LANE_96 = position % 96;
      reg write;
      reg value;

      always @(*) begin
        case (unload_lift_reg)
          `CNR_LDPC_LIFT_24: begin
            write = (COLUMN_24 < 24) ? column_hot[COLUMN_24%24] : 1'b0;
            value = decision_reg[LANE_24];
          end
          `CNR_LDPC_LIFT_48: begin
            write = (COLUMN_48 < 24) ? column_hot[COLUMN_48%24] : 1'b0;
            value = decision_reg[LANE_48];
          end
          default: begin
            write = (COLUMN_96 < 24) ? column_hot[COLUMN_96%24] : 1'b0;
            value = decision_reg[LANE_96];
          end
        endcase
      end

      always @(posedge clk) begin
        if (clear_reg) begin
          bits_reg[fill_reg][position] <= 1'b0;
        end else if (write) begin
          bits_reg[fill_reg][position] <= value;
        end
      end
    end
  endgenerate

  // beat reads from the half that drains
  wire [1:0] drain_lift = half_lift_reg[drain_reg];
  wire [4:0] beat_base = (drain_lift == `CNR_LDPC_LIFT_24) ? {res_rd_cw, 3'b000} :
      (drain_lift == `CNR_LDPC_LIFT_48) ? {res_rd_cw[0], 4'b0000} : 5'd0;
  wire in_region = (drain_lift == `CNR_LDPC_LIFT_24) ? (res_rd_beat < 5'd8) :
      (drain_lift == `CNR_LDPC_LIFT_48) ? (res_rd_beat < 5'd16) : 1'b1;
  wire [4:0] beat = beat_base + res_rd_beat;
  wire [HALF_BITS-1:0] drain_bits = bits_reg[drain_reg];

  always @(posedge clk) begin
    if (res_rd_en) begin
      res_rd_data <= in_region ? drain_bits[beat*`CNR_LDPC_DATA_W+:`CNR_LDPC_DATA_W] :
          {`CNR_LDPC_DATA_W{1'b0}};
    end
  end

  assign res_valid = full_reg[drain_reg] && rst_n;
  assign res_count = count_reg[drain_reg];
  assign res_iter = iter_reg[drain_reg];
  assign res_decoded = decoded_reg[drain_reg];

endmodule
