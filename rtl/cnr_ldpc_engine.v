`include "cnr_ldpc_defs.vh"

// the bench can read another table in place of the generated one
`ifndef CNR_LDPC_CODES_FILE
`define CNR_LDPC_CODES_FILE "cnr_ldpc_codes.vh"
`endif

module cnr_ldpc_engine #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer POOL_ADDR_W  = $clog2(2 * NUM_CARRIERS * 48)
) (
    input wire clk,
    input wire rst_n,

    // run dispatch
    input  wire                                      run_valid,
    output wire                                      run_ready,
    input  wire [                  `CNR_LDPC_CODE_W-1:0] run_code,
    input  wire [                                   2:0] run_count,
    input  wire [                  `CNR_LDPC_ITER_W-1:0] run_max_iter,
    input  wire [4*$clog2(2*NUM_CARRIERS)-1:0] run_slots,

    // pool reads
    output wire                   pool_rd_valid,
    input  wire                   pool_rd_ready,
    output wire [POOL_ADDR_W-1:0] pool_rd_addr,
    input  wire                   pool_rd_data_valid,
    input  wire [          239:0] pool_rd_data,

    // slot release
    output wire                                load_done,
    output wire [4*$clog2(2*NUM_CARRIERS)-1:0] load_slots,
    output wire [                           2:0] load_count,

    // results
    output wire                          res_valid,
    output wire [                   2:0] res_count,
    output wire [4*`CNR_LDPC_ITER_W-1:0] res_iter,
    output wire [                   3:0] res_decoded,
    input  wire                          res_rd_en,
    input  wire [                   1:0] res_rd_cw,
    input  wire [                   4:0] res_rd_beat,
    output wire [  `CNR_LDPC_DATA_W-1:0] res_rd_data,
    input  wire                          res_done
);

`include `CNR_LDPC_CODES_FILE

  localparam integer SLOT_W = $clog2(2 * NUM_CARRIERS);
  localparam integer LANES = `CNR_LDPC_LANES;
  localparam integer APP_W = `CNR_LDPC_APP_W;
  localparam integer MSG_W = `CNR_LDPC_MSG_W;
  localparam integer ITER_W = `CNR_LDPC_ITER_W;
  localparam integer QUARTER_W = LANES / 4 * APP_W;
  localparam integer QUEUE_DEPTH = 64;
  localparam integer QUEUE_W = 6;
  localparam integer LAYER_DEPTH = 2;
  localparam integer LAYER_SLOT_W = 1;
  localparam integer MAG_W = APP_W - 1;
  localparam integer RESULT_W = 2 * MAG_W + `CNR_LDPC_COL_W + 1;
  localparam integer ENTRY_W = APP_W + 1;
  localparam integer QUEUE_DATA_W = LANES * ENTRY_W + `CNR_LDPC_COL_W + `CNR_LDPC_SHIFT_W;

  function integer max_edges;
    input integer unused;
    integer code_id;
    integer edges;
    begin
      max_edges = 1;
      for (code_id = 0; code_id < 16; code_id = code_id + 1) begin
        edges = {24'd0, cnr_ldpc_code_edges(code_id[`CNR_LDPC_CODE_W-1:0])};
        if (edges > max_edges) begin
          max_edges = edges;
        end
      end
      max_edges = max_edges + 0 * unused;
    end
  endfunction

  localparam integer MSG_DEPTH = max_edges(0);

  // column store halves
  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_LOADING = 2'd1;
  localparam [1:0] HALF_LOADED = 2'd2;
  localparam [1:0] HALF_BUSY = 2'd3;

  reg  [                 1:0] half_state_reg   [0:1];
  reg  [`CNR_LDPC_CODE_W-1:0] half_code_reg    [0:1];
  reg  [                 2:0] half_count_reg   [0:1];
  reg  [          ITER_W-1:0] half_iter_reg    [0:1];
  reg                         load_half_reg;
  reg                         loader_half_reg;
  reg                         decode_half_reg;
  reg                         core_half_reg;
  reg                         core_busy_reg;
  reg  [4*SLOT_W-1:0]         load_slots_reg;
  reg  [                 2:0] load_count_reg;
  wire                        run_take;
  wire                        loader_busy;
  wire                        loaded;
  wire                        core_start;
  wire                        app_free;
  wire                        out_half;
  integer                     half;

  assign run_ready = rst_n && (half_state_reg[load_half_reg] == HALF_FREE) && !loader_busy;
  assign run_take = run_valid && run_ready;

  // finished run, held until the output unit takes it
  reg                         hold_valid_reg;
  reg                         hold_half_reg;
  reg  [`CNR_LDPC_CODE_W-1:0] hold_code_reg;
  reg  [                 2:0] hold_count_reg;
  reg  [        4*ITER_W-1:0] hold_iter_reg;
  reg  [                 3:0] hold_decoded_reg;
  wire                        hold_take;
  wire                        finish;
  wire [        4*ITER_W-1:0] finish_iter;
  wire [                 3:0] finish_decoded;

  assign core_start = (half_state_reg[decode_half_reg] == HALF_LOADED) && !core_busy_reg && !hold_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (half = 0; half < 2; half = half + 1) begin
        half_state_reg[half] <= HALF_FREE;
      end
      load_half_reg   <= 1'b0;
      loader_half_reg <= 1'b0;
      decode_half_reg <= 1'b0;
      core_half_reg   <= 1'b0;
      core_busy_reg   <= 1'b0;
      hold_valid_reg  <= 1'b0;
    end else begin
      if (run_take) begin
        half_state_reg[load_half_reg] <= HALF_LOADING;
        loader_half_reg <= load_half_reg;
        load_half_reg <= !load_half_reg;
      end
      if (loaded) begin
        half_state_reg[loader_half_reg] <= HALF_LOADED;
      end
      if (core_start) begin
        half_state_reg[decode_half_reg] <= HALF_BUSY;
        core_half_reg <= decode_half_reg;
        decode_half_reg <= !decode_half_reg;
        core_busy_reg <= 1'b1;
      end
      if (finish) begin
        core_busy_reg  <= 1'b0;
        hold_valid_reg <= 1'b1;
      end else if (hold_take) begin
        hold_valid_reg <= 1'b0;
      end
      if (app_free) begin
        half_state_reg[out_half] <= HALF_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (run_take) begin
      half_code_reg[load_half_reg]  <= run_code;
      half_count_reg[load_half_reg] <= run_count;
      half_iter_reg[load_half_reg]  <= run_max_iter;
      load_slots_reg                <= run_slots;
      load_count_reg                <= run_count;
    end
    if (finish) begin
      hold_half_reg    <= core_half_reg;
      hold_code_reg    <= half_code_reg[core_half_reg];
      hold_count_reg   <= half_count_reg[core_half_reg];
      hold_iter_reg    <= finish_iter;
      hold_decoded_reg <= finish_decoded;
    end
  end

  // loader
  wire [                  3:0] loader_wr_en;
  wire [4*`CNR_LDPC_COL_W-1:0] loader_wr_addr;
  wire [        4*QUARTER_W-1:0] loader_wr_data;

  cnr_ldpc_engine_loader #(
      .SLOT_W     (SLOT_W),
      .POOL_ADDR_W(POOL_ADDR_W)
  ) u_loader (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (run_take),
      .busy              (loader_busy),
      .lift              (run_code[`CNR_LDPC_CODE_LIFT]),
      .count             (run_count),
      .slots             (run_slots),
      .pool_rd_valid     (pool_rd_valid),
      .pool_rd_ready     (pool_rd_ready),
      .pool_rd_addr      (pool_rd_addr),
      .pool_rd_data_valid(pool_rd_data_valid),
      .pool_rd_data      (pool_rd_data),
      .load_done         (load_done),
      .loaded            (loaded),
      .wr_en             (loader_wr_en),
      .wr_addr           (loader_wr_addr),
      .wr_data           (loader_wr_data)
  );

  assign load_slots = load_slots_reg;
  assign load_count = load_count_reg;

  // code table
  wire [    `CNR_LDPC_CODE_W-1:0] rom_code;
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] rom_index;
  wire [    `CNR_LDPC_EDGE_W-1:0] rom_edge;
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] rom_edges;
  wire [   `CNR_LDPC_LAYER_W-1:0] rom_layers;

  cnr_ldpc_code_rom u_rom (
      .code_id   (rom_code),
      .edge_index(rom_index),
      .edge_word(rom_edge),
      .edges    (rom_edges),
      .layers   (rom_layers)
  );

  // decoder pipeline
  wire [`CNR_LDPC_CODE_W-1:0] core_code = half_code_reg[decode_half_reg];
  wire [                 1:0] core_lift = half_code_reg[core_half_reg][`CNR_LDPC_CODE_LIFT];
  wire                        flush;
  wire                        rd_valid;
  wire                        rd_bypass;
  wire [     `CNR_LDPC_COL_W-1:0] rd_column;
  wire [   `CNR_LDPC_SHIFT_W-1:0] rd_shift;
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] rd_edge;
  wire [     `CNR_LDPC_COL_W-1:0] rd_position;
  wire                            rd_layer_last;
  wire                            rd_iter_last;
  wire                            rd_first_iter;
  wire [              ITER_W-1:0] rd_iter;
  wire [             QUEUE_W-1:0] rd_slot;
  wire                            wr_valid;
  wire [                     3:0] wr_quarter;
  wire [     `CNR_LDPC_COL_W-1:0] wr_column;
  wire [         LANES*APP_W-1:0] wr_data;
  wire                            queue_pop;
  wire                            layer_done;
  wire [         LANES*APP_W-1:0] core_rd_data;

  cnr_ldpc_engine_issue #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .QUEUE_W    (QUEUE_W),
      .LAYER_DEPTH(LAYER_DEPTH)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (core_start),
      .flush        (flush),
      .code         (core_code),
      .max_iter     (half_iter_reg[decode_half_reg]),
      .rom_code     (rom_code),
      .rom_index    (rom_index),
      .rom_edge     (rom_edge),
      .rom_edges    (rom_edges),
      .wr_valid     (wr_valid),
      .wr_column    (wr_column),
      .queue_pop    (queue_pop),
      .layer_done   (layer_done),
      .rd_valid     (rd_valid),
      .rd_bypass    (rd_bypass),
      .rd_column    (rd_column),
      .rd_shift     (rd_shift),
      .rd_edge      (rd_edge),
      .rd_position  (rd_position),
      .rd_layer_last(rd_layer_last),
      .rd_iter_last (rd_iter_last),
      .rd_first_iter(rd_first_iter),
      .rd_iter      (rd_iter),
      .rd_slot      (rd_slot)
  );

  wire                                  msg_rd_en;
  wire [      `CNR_LDPC_EDGE_IDX_W-1:0] msg_rd_addr;
  wire [               LANES*MSG_W-1:0] msg_rd_data;
  wire                                  msg_wr_en;
  wire [      `CNR_LDPC_EDGE_IDX_W-1:0] msg_wr_addr;
  wire [               LANES*MSG_W-1:0] msg_wr_data;
  wire                                  queue_wr_en;
  wire [                   QUEUE_W-1:0] queue_wr_addr;
  wire [              QUEUE_DATA_W-1:0] queue_wr_data;
  wire                                  queue_rd_en;
  wire [                   QUEUE_W-1:0] queue_rd_addr;
  wire [              QUEUE_DATA_W-1:0] queue_rd_data;
  wire                                  layer_ready;
  wire [                   QUEUE_W-1:0] layer_slot;
  wire [      `CNR_LDPC_EDGE_IDX_W-1:0] layer_edge;
  wire [           `CNR_LDPC_COL_W-1:0] layer_position;
  wire                                  layer_iter_last;
  wire [                    ITER_W-1:0] layer_iter;
  wire [              LAYER_SLOT_W-1:0] result_slot;
  wire [            LANES*RESULT_W-1:0] result_data;
  wire                                  parity_valid;
  wire [              LAYER_SLOT_W-1:0] parity_slot;
  wire [                           3:0] parity_fail;

  cnr_ldpc_engine_minsum #(
      .QUEUE_W     (QUEUE_W),
      .LAYER_SLOT_W(LAYER_SLOT_W)
  ) u_minsum (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .lift           (core_lift),
      .rd_valid       (rd_valid),
      .rd_bypass      (rd_bypass),
      .rd_column      (rd_column),
      .rd_shift       (rd_shift),
      .rd_edge        (rd_edge),
      .rd_position    (rd_position),
      .rd_layer_last  (rd_layer_last),
      .rd_iter_last   (rd_iter_last),
      .rd_first_iter  (rd_first_iter),
      .rd_iter        (rd_iter),
      .rd_slot        (rd_slot),
      .app_data       (core_rd_data),
      .wr_quarter     (wr_quarter),
      .wr_data        (wr_data),
      .msg_rd_en      (msg_rd_en),
      .msg_rd_addr    (msg_rd_addr),
      .msg_rd_data    (msg_rd_data),
      .queue_wr_en    (queue_wr_en),
      .queue_wr_addr  (queue_wr_addr),
      .queue_wr_data  (queue_wr_data),
      .layer_ready    (layer_ready),
      .layer_slot     (layer_slot),
      .layer_edge     (layer_edge),
      .layer_position (layer_position),
      .layer_iter_last(layer_iter_last),
      .layer_iter     (layer_iter),
      .result_slot    (result_slot),
      .result_data    (result_data),
      .parity_valid   (parity_valid),
      .parity_slot    (parity_slot),
      .parity_fail    (parity_fail)
  );

  cnr_ldpc_engine_update #(
      .QUEUE_W     (QUEUE_W),
      .LAYER_DEPTH (LAYER_DEPTH),
      .LAYER_SLOT_W(LAYER_SLOT_W)
  ) u_update (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (core_start),
      .lift           (core_lift),
      .count          (half_count_reg[decode_half_reg]),
      .max_iter       (half_iter_reg[core_half_reg]),
      .flush          (flush),
      .finish         (finish),
      .finish_iter    (finish_iter),
      .finish_decoded (finish_decoded),
      .layer_ready    (layer_ready),
      .layer_slot     (layer_slot),
      .layer_edge     (layer_edge),
      .layer_position (layer_position),
      .layer_iter_last(layer_iter_last),
      .layer_iter     (layer_iter),
      .result_slot    (result_slot),
      .result_data    (result_data),
      .parity_valid   (parity_valid),
      .parity_slot    (parity_slot),
      .parity_fail    (parity_fail),
      .queue_rd_en    (queue_rd_en),
      .queue_rd_addr  (queue_rd_addr),
      .queue_rd_data  (queue_rd_data),
      .queue_pop      (queue_pop),
      .layer_done     (layer_done),
      .msg_wr_en      (msg_wr_en),
      .msg_wr_addr    (msg_wr_addr),
      .msg_wr_data    (msg_wr_data),
      .wr_valid       (wr_valid),
      .wr_quarter     (wr_quarter),
      .wr_column      (wr_column),
      .wr_data        (wr_data)
  );

  // check messages per edge and the layer queue
  cnr_ram_1r1w #(
      .WIDTH(LANES * MSG_W),
      .DEPTH(MSG_DEPTH)
  ) u_messages (
      .clk    (clk),
      .rd_en  (msg_rd_en),
      .rd_addr(msg_rd_addr[$clog2(MSG_DEPTH)-1:0]),
      .rd_data(msg_rd_data),
      .wr_en  (msg_wr_en),
      .wr_addr(msg_wr_addr[$clog2(MSG_DEPTH)-1:0]),
      .wr_data(msg_wr_data)
  );

  cnr_ram_1r1w #(
      .WIDTH(QUEUE_DATA_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rd_en  (queue_rd_en),
      .rd_addr(queue_rd_addr),
      .rd_data(queue_rd_data),
      .wr_en  (queue_wr_en),
      .wr_addr(queue_wr_addr),
      .wr_data(queue_wr_data)
  );

  // output unit
  wire                       out_rd_en;
  wire [`CNR_LDPC_COL_W-1:0] out_rd_addr;
  wire [    LANES*APP_W-1:0] out_rd_data;

  wire                       out_ready;

  assign hold_take = hold_valid_reg && out_ready;

  cnr_ldpc_engine_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .finish_valid  (hold_valid_reg),
      .finish_ready  (out_ready),
      .finish_half   (hold_half_reg),
      .finish_code   (hold_code_reg),
      .finish_count  (hold_count_reg),
      .finish_iter   (hold_iter_reg),
      .finish_decoded(hold_decoded_reg),
      .app_rd_en     (out_rd_en),
      .app_rd_half   (out_half),
      .app_rd_addr   (out_rd_addr),
      .app_rd_data   (out_rd_data),
      .app_free      (app_free),
      .res_valid     (res_valid),
      .res_count     (res_count),
      .res_iter      (res_iter),
      .res_decoded   (res_decoded),
      .res_rd_en     (res_rd_en),
      .res_rd_cw     (res_rd_cw),
      .res_rd_beat   (res_rd_beat),
      .res_rd_data   (res_rd_data),
      .res_done      (res_done)
  );

  // column store, two halves of four quarters; a quarter is one codeword's lanes at Z = 24
  wire [LANES*APP_W-1:0] half_rd_data[0:1];

  genvar store_half;
  genvar quarter;
  generate
    for (store_half = 0; store_half < 2; store_half = store_half + 1) begin : g_half
      wire decode_here = core_busy_reg && (core_half_reg == store_half);
      wire unload_here = out_rd_en && (out_half == store_half);
      wire load_here = (loader_half_reg == store_half);

      for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_quarter
        wire                       write_load = load_here && loader_wr_en[quarter];
        wire                       write_decode = decode_here && wr_quarter[quarter];
        wire [`CNR_LDPC_COL_W-1:0] write_addr = write_load ?
            loader_wr_addr[quarter*`CNR_LDPC_COL_W+:`CNR_LDPC_COL_W] : wr_column;
        wire [      QUARTER_W-1:0] write_data = write_load ?
            loader_wr_data[quarter*QUARTER_W+:QUARTER_W] : wr_data[quarter*QUARTER_W+:QUARTER_W];

        cnr_ram_1r1w #(
            .WIDTH(QUARTER_W),
            .DEPTH(`CNR_LDPC_COLUMNS)
        ) u_app (
            .clk    (clk),
            .rd_en  ((decode_here && rd_valid) || unload_here),
            .rd_addr(decode_here ? rd_column : out_rd_addr),
            .rd_data(half_rd_data[store_half][quarter*QUARTER_W+:QUARTER_W]),
            .wr_en  (write_load || write_decode),
            .wr_addr(write_addr),
            .wr_data(write_data)
        );
      end
    end
  endgenerate

  assign core_rd_data = half_rd_data[core_half_reg];
  assign out_rd_data  = half_rd_data[out_half];

  wire unused = ^{rom_layers, msg_rd_addr, msg_wr_addr};

endmodule
