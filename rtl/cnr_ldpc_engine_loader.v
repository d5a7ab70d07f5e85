`include "cnr_ldpc_defs.vh"

module cnr_ldpc_engine_loader #(
    parameter integer SLOT_W = 6,
    parameter integer POOL_ADDR_W = 12
) (
    input wire clk,
    input wire rst_n,

    // run to load
    input  wire                  start,
    output wire                  busy,
    input  wire [           1:0] lift,
    input  wire [           2:0] count,
    input  wire [4*SLOT_W-1:0] slots,

    // pool reads
    output wire                   pool_rd_valid,
    input  wire                   pool_rd_ready,
    output wire [POOL_ADDR_W-1:0] pool_rd_addr,
    input  wire                   pool_rd_data_valid,
    input  wire [          239:0] pool_rd_data,

    // every word read
    output wire load_done,
    output reg loaded,

    // quarter writes into the column store
    output reg  [                                  3:0] wr_en,
    output wire [              4*`CNR_LDPC_COL_W-1:0] wr_addr,
    output wire [4*`CNR_LDPC_LANES/4*`CNR_LDPC_APP_W-1:0] wr_data
);

  localparam integer LLR_W = `CNR_LDPC_LLR_W;
  localparam integer APP_W = `CNR_LDPC_APP_W;
  localparam integer QUARTER = `CNR_LDPC_LANES / 4;
  localparam integer QUARTER_W = QUARTER * APP_W;
  localparam integer WORD_W = 6;
  localparam integer INDEX_W = WORD_W;
  localparam integer LATENCY = 2;

  reg                 active_reg;
  reg  [         1:0] lift_reg;
  reg  [         1:0] group_bits_reg;
  reg  [4*SLOT_W-1:0] slots_reg;
  reg  [ INDEX_W-1:0] index_reg;
  reg  [ INDEX_W-1:0] last_reg;
  reg                 gap_reg;
  reg  [ LATENCY-1:0] flight_reg;
  reg  [ INDEX_W-1:0] flight_index_reg[0:LATENCY-1];
  reg                 held_reg;
  wire                request;
  wire                absent;
  reg                 four_reg;
  reg                 load_done_reg;
  wire [         1:0] group;
  wire [  WORD_W-1:0] word;
  wire [  SLOT_W-1:0] slot;

  // request j reads word j >> log2(count) of codeword j & (count - 1)
  assign group = index_reg[1:0] & ((group_bits_reg == 2'd2) ? 2'd3 : (group_bits_reg == 2'd1) ? 2'd1 : 2'd0);
  assign word = index_reg >> group_bits_reg;
  assign slot = slots_reg[group*SLOT_W+:SLOT_W];
  assign absent = (group_bits_reg == 2'd2) && (index_reg[1:0] == 2'd3) && !four_reg;
  assign pool_rd_valid = active_reg && !absent && !gap_reg && rst_n;
  assign pool_rd_addr = ({{(POOL_ADDR_W - SLOT_W) {1'b0}}, slot} << 5) +
      ({{(POOL_ADDR_W - SLOT_W) {1'b0}}, slot} << 4) + {{(POOL_ADDR_W - WORD_W) {1'b0}}, word};
  assign request = pool_rd_valid && pool_rd_ready;
  assign load_done = load_done_reg && rst_n;
  assign busy = active_reg || (flight_reg != {LATENCY{1'b0}}) || held_reg;

  // One codeword at Z = 24 writes both halves of a word into one quarter, so its requests go out every other
  // cycle to leave the second write a free cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      gap_reg        <= 1'b0;
      four_reg       <= 1'b0;
      index_reg      <= {INDEX_W{1'b0}};
      last_reg       <= {INDEX_W{1'b0}};
      lift_reg       <= 2'd0;
      group_bits_reg <= 2'd0;
      slots_reg      <= {4 * SLOT_W{1'b0}};
    end else if (start) begin
      active_reg     <= 1'b1;
      gap_reg        <= 1'b0;
      index_reg      <= {INDEX_W{1'b0}};
      lift_reg       <= lift;
      group_bits_reg <= (count[2] || (count == 3'd3)) ? 2'd2 : (count == 3'd2) ? 2'd1 : 2'd0;
      four_reg       <= (count == 3'd4);
      slots_reg      <= slots;
      last_reg       <= (((lift == `CNR_LDPC_LIFT_96) ? 6'd48 : (lift == `CNR_LDPC_LIFT_48) ? 6'd24 : 6'd12) <<
          ((count[2] || (count == 3'd3)) ? 2 : (count == 3'd2) ? 1 : 0)) - ((count == 3'd3) ? 6'd2 : 6'd1);
    end else begin
      gap_reg <= request && (lift_reg == `CNR_LDPC_LIFT_24) && (group_bits_reg == 2'd0);
      if (request) begin
        if (index_reg == last_reg) begin
          active_reg <= 1'b0;
        end
        index_reg <= index_reg + 1'b1;
      end else if (active_reg && absent) begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  // data returns a fixed latency after the accepted request
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= {LATENCY{1'b0}};
    end else begin
      flight_reg <= {flight_reg[LATENCY-2:0], request};
    end
    flight_index_reg[0] <= index_reg;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      flight_index_reg[stage] <= flight_index_reg[stage-1];
    end
  end

  wire                arrive = flight_reg[LATENCY-1];
  wire [INDEX_W-1:0] arrive_index = flight_index_reg[LATENCY-1];
  wire [        1:0] arrive_group = arrive_index[1:0] &
      ((group_bits_reg == 2'd2) ? 2'd3 : (group_bits_reg == 2'd1) ? 2'd1 : 2'd0);
  wire [ WORD_W-1:0] arrive_word = arrive_index >> group_bits_reg;

  // LLRs sign-extended to APP words, low and high half of the pool word
  reg  [QUARTER_W-1:0] low_half;
  reg  [QUARTER_W-1:0] high_half;
  integer              llr;

  always @(*) begin
    for (llr = 0; llr < QUARTER; llr = llr + 1) begin
      low_half[llr*APP_W+:APP_W] = {
        {(APP_W - LLR_W) {pool_rd_data[llr*LLR_W+LLR_W-1]}}, pool_rd_data[llr*LLR_W+:LLR_W]
      };
      high_half[llr*APP_W+:APP_W] = {
        {(APP_W - LLR_W) {pool_rd_data[(llr+QUARTER)*LLR_W+LLR_W-1]}},
        pool_rd_data[(llr+QUARTER)*LLR_W+:LLR_W]
      };
    end
  end

  // quarter writes
  reg [`CNR_LDPC_COL_W-1:0] addr_reg  [0:3];
  reg [      QUARTER_W-1:0] data_reg  [0:3];
  reg [      QUARTER_W-1:0] held_data_reg;
  reg [`CNR_LDPC_COL_W-1:0] held_addr_reg;
  reg [                1:0] held_quarter_reg;
  reg [                3:0] wr_en_next;
  integer                   quarter;

  always @(*) begin
    wr_en_next = 4'h0;
    if (arrive) begin
      case (lift_reg)
        `CNR_LDPC_LIFT_96: wr_en_next = arrive_word[0] ? 4'hC : 4'h3;
        `CNR_LDPC_LIFT_48: wr_en_next = arrive_group[0] ? 4'hC : 4'h3;
        default: wr_en_next = 4'h1 << arrive_group;
      endcase
    end
    if (held_reg) begin
      wr_en_next[held_quarter_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en     <= 4'h0;
      held_reg  <= 1'b0;
      load_done_reg <= 1'b0;
      loaded    <= 1'b0;
    end else begin
      wr_en     <= wr_en_next;
      held_reg  <= arrive && (lift_reg == `CNR_LDPC_LIFT_24);
      load_done_reg <= arrive && (arrive_index == last_reg);
      loaded    <= (arrive && (arrive_index == last_reg) && (lift_reg != `CNR_LDPC_LIFT_24)) ||
          (held_reg && !active_reg && (flight_reg == {LATENCY{1'b0}}));
    end
  end

  always @(posedge clk) begin
    held_data_reg    <= high_half;
    held_addr_reg    <= {arrive_word[`CNR_LDPC_COL_W-2:0], 1'b1};
    held_quarter_reg <= arrive_group;
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      if (held_reg && (held_quarter_reg == quarter[1:0])) begin
        addr_reg[quarter] <= held_addr_reg;
        data_reg[quarter] <= held_data_reg;
      end else begin
        case (lift_reg)
          `CNR_LDPC_LIFT_96: addr_reg[quarter] <= arrive_word[`CNR_LDPC_COL_W:1];
          `CNR_LDPC_LIFT_48: addr_reg[quarter] <= arrive_word[`CNR_LDPC_COL_W-1:0];
          default: addr_reg[quarter] <= {arrive_word[`CNR_LDPC_COL_W-2:0], 1'b0};
        endcase
        data_reg[quarter] <= quarter[0] && (lift_reg != `CNR_LDPC_LIFT_24) ? high_half : low_half;
      end
    end
  end

  // the return follows the fixed latency, which the checker compares with the valid
  wire unused_valid = pool_rd_data_valid;

  genvar out;
  generate
    for (out = 0; out < 4; out = out + 1) begin : g_out
      assign wr_addr[out*`CNR_LDPC_COL_W+:`CNR_LDPC_COL_W] = addr_reg[out];
      assign wr_data[out*QUARTER_W+:QUARTER_W] = data_reg[out];
    end
  endgenerate

endmodule
