`include "cnr_ldpc_defs.vh"

// Takes the place of cnr_ldpc_engine in the bank harness. A run is loaded word by word through the pool
// arbiter, waits for the decode stage, decodes for a free number of cycles up to ENGINE_DELAY and leaves its
// results in one output buffer until the output unit is done with them. The loader may skip a request cycle,
// but never two in a row. Iterations, decisions and data are
// free. In the proof the free values come from undriven wires that the script makes free inputs, in the
// simulator from $urandom.
`ifndef CNR_LDPC_ENGINE_DELAY
`define CNR_LDPC_ENGINE_DELAY 6
`endif

module cnr_ldpc_engine #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer POOL_ADDR_W  = $clog2(2 * NUM_CARRIERS * 48)
) (
    input wire clk,
    input wire rst_n,

    input  wire                                 run_valid,
    output wire                                 run_ready,
    input  wire [         `CNR_LDPC_CODE_W-1:0] run_code,
    input  wire [                          2:0] run_count,
    input  wire [         `CNR_LDPC_ITER_W-1:0] run_max_iter,
    input  wire [4*$clog2(2*NUM_CARRIERS)-1:0] run_slots,

    output wire                   pool_rd_valid,
    input  wire                   pool_rd_ready,
    output wire [POOL_ADDR_W-1:0] pool_rd_addr,
    input  wire                   pool_rd_data_valid,
    input  wire [          239:0] pool_rd_data,

    output wire                                load_done,
    output wire [4*$clog2(2*NUM_CARRIERS)-1:0] load_slots,
    output wire [                         2:0] load_count,

    output wire                          res_valid,
    output wire [                   2:0] res_count,
    output wire [4*`CNR_LDPC_ITER_W-1:0] res_iter,
    output wire [                   3:0] res_decoded,
    input  wire                          res_rd_en,
    input  wire [                   1:0] res_rd_cw,
    input  wire [                   4:0] res_rd_beat,
    output reg  [    `CNR_LDPC_DATA_W-1:0] res_rd_data,
    input  wire                          res_done
);

  localparam integer SLOT_W = $clog2(2 * NUM_CARRIERS);
  localparam integer DELAY = `CNR_LDPC_ENGINE_DELAY;
  localparam integer DELAY_W = $clog2(DELAY + 1);
  localparam integer FREE_W = 2 + 4 * `CNR_LDPC_ITER_W + 4 + `CNR_LDPC_DATA_W;

  // free choices
  wire [FREE_W-1:0] free;
  reg paused_reg;
  wire pause = free[0] && !paused_reg;
  wire finish_now = free[1];
  wire [4*`CNR_LDPC_ITER_W-1:0] free_iter = free[2+:4*`CNR_LDPC_ITER_W];
  wire [3:0] free_decoded = free[2+4*`CNR_LDPC_ITER_W+:4];
  wire [`CNR_LDPC_DATA_W-1:0] free_data = free[6+4*`CNR_LDPC_ITER_W+:`CNR_LDPC_DATA_W];

`ifndef FORMAL
  reg [FREE_W-1:0] random_reg;
  assign free = random_reg;
  always @(negedge clk) begin
    random_reg <= {$urandom, $urandom, $urandom, $urandom};
  end
`endif

  // loader
  reg                 load_active_reg;
  reg [4*SLOT_W-1:0]  load_slots_reg;
  reg [          2:0] load_count_reg;
  reg [          1:0] load_cw_reg;
  reg [          5:0] load_word_reg;
  reg [          5:0] load_last_word_reg;
  reg [          7:0] load_owed_reg;
  reg                 load_done_reg;
  reg [          1:0] load_lift_reg;
  wire                request = pool_rd_valid && pool_rd_ready;
  wire                last_request = request && load_word_reg == load_last_word_reg &&
      {1'b0, load_cw_reg} == load_count_reg - 1'b1;
  wire [SLOT_W-1:0]   load_slot = load_slots_reg[load_cw_reg*SLOT_W+:SLOT_W];

  // loaded run waiting for the decode stage, decode stage, output buffer
  reg                 staged_reg;
  reg [          2:0] staged_count_reg;
  reg                 decode_reg;
  reg [          2:0] decode_count_reg;
  reg [  DELAY_W-1:0] decode_time_reg;
  reg                 result_reg;
  reg [          2:0] result_count_reg;
  reg [4*`CNR_LDPC_ITER_W-1:0] result_iter_reg;
  reg [          3:0] result_decoded_reg;
  wire                take = run_valid && run_ready;
  wire                loaded = load_done_reg;
  wire                finish = decode_reg && !result_reg &&
      (finish_now || decode_time_reg == DELAY_W'(DELAY));
  wire                decode_start = staged_reg && (!decode_reg || finish);

  assign run_ready = rst_n && !load_active_reg && load_owed_reg == 8'd0 && !load_done_reg && !staged_reg;
  assign pool_rd_valid = rst_n && load_active_reg && !pause;
  assign pool_rd_addr = POOL_ADDR_W'(load_slot) * POOL_ADDR_W'(48) + POOL_ADDR_W'(load_word_reg);
  assign load_done = load_done_reg && rst_n;
  assign load_slots = load_slots_reg;
  assign load_count = load_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_active_reg <= 1'b0;
      load_owed_reg <= 8'd0;
      load_done_reg <= 1'b0;
      load_cw_reg <= 2'd0;
      load_word_reg <= 6'd0;
      staged_reg <= 1'b0;
      decode_reg <= 1'b0;
      result_reg <= 1'b0;
      paused_reg <= 1'b0;
    end else begin
      paused_reg <= pool_rd_valid == 1'b0 && load_active_reg;
      if (take) begin
        load_active_reg <= 1'b1;
        load_slots_reg <= run_slots;
        load_count_reg <= run_count;
        load_lift_reg <= run_code[`CNR_LDPC_CODE_LIFT];
        load_cw_reg <= 2'd0;
        load_word_reg <= 6'd0;
        load_last_word_reg <= (run_code[`CNR_LDPC_CODE_LIFT] == `CNR_LDPC_LIFT_24) ? 6'd11 :
            (run_code[`CNR_LDPC_CODE_LIFT] == `CNR_LDPC_LIFT_48) ? 6'd23 : 6'd47;
      end else if (request) begin
        if (last_request) begin
          load_active_reg <= 1'b0;
        end
        if (load_word_reg == load_last_word_reg) begin
          load_word_reg <= 6'd0;
          load_cw_reg <= load_cw_reg + 1'b1;
        end else begin
          load_word_reg <= load_word_reg + 1'b1;
        end
      end

      // every word requested has returned
      load_owed_reg <= load_owed_reg + 8'(request) - 8'(pool_rd_data_valid);
      load_done_reg <= !load_active_reg && load_owed_reg == 8'd1 && pool_rd_data_valid;

      if (loaded) begin
        staged_reg <= 1'b1;
        staged_count_reg <= load_count_reg;
      end else if (decode_start) begin
        staged_reg <= 1'b0;
      end

      if (decode_start) begin
        decode_reg <= 1'b1;
        decode_count_reg <= staged_count_reg;
        decode_time_reg <= '0;
      end else if (finish) begin
        decode_reg <= 1'b0;
      end else if (decode_reg && decode_time_reg != DELAY_W'(DELAY)) begin
        decode_time_reg <= decode_time_reg + 1'b1;
      end

      if (finish) begin
        result_reg <= 1'b1;
        result_count_reg <= decode_count_reg;
        result_iter_reg <= free_iter;
        result_decoded_reg <= free_decoded;
      end else if (res_done) begin
        result_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (res_rd_en) begin
      res_rd_data <= free_data;
    end
  end

  assign res_valid = result_reg && rst_n;
  assign res_count = result_count_reg;
  assign res_iter = result_iter_reg;
  assign res_decoded = result_decoded_reg;

  wire unused = ^{run_max_iter, pool_rd_data, res_rd_cw, res_rd_beat, load_lift_reg};

endmodule
