`include "cnr_ldpc_defs.vh"

module cnr_ldpc_engine_sva #(
    parameter integer SLOT_W = 6,
    parameter integer POOL_ADDR_W = 12,
    parameter integer LAYER_DEPTH = 2
) (
    input wire clk,
    input wire rst_n,

    // ports
    input wire                            run_valid,
    input wire                            run_ready,
    input wire [                     2:0] run_count,
    input wire                            pool_rd_valid,
    input wire                            pool_rd_ready,
    input wire [         POOL_ADDR_W-1:0] pool_rd_addr,
    input wire                            pool_rd_data_valid,
    input wire                            load_done,
    input wire                            res_valid,
    input wire                            res_done,
    input wire                            res_rd_en,

    // column store
    input wire                            core_busy,
    input wire                            core_half,
    input wire                            loader_half,
    input wire [                     3:0] loader_wr_en,
    input wire                            out_rd_en,
    input wire                            out_half,
    input wire [                     1:0] half_state_0,
    input wire [                     1:0] half_state_1,

    // reads and writes of the decoder
    input wire                            rd_valid,
    input wire [     `CNR_LDPC_COL_W-1:0] rd_column,
    input wire                            rd_bypass,
    input wire                            wr_valid,
    input wire [                     3:0] wr_quarter,
    input wire [     `CNR_LDPC_COL_W-1:0] wr_column,
    input wire [                     3:0] stopped,
    input wire [                     1:0] lift,
    input wire                            start,
    input wire                            flush,
    input wire [                     6:0] queue_used,
    input wire [                     2:0] layers,
    input wire                            layer_ready,
    input wire [     `CNR_LDPC_COL_W-1:0] layer_position,
    input wire                            loader_arrive
);

  localparam [1:0] HALF_LOADING = 2'd1;
  localparam [1:0] HALF_BUSY = 2'd3;

  // pending writes per column, counted here from the reads and writes
  int pending[`CNR_LDPC_COLUMNS];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int column = 0; column < `CNR_LDPC_COLUMNS; column++) pending[column] <= 0;
    end else begin
      for (int column = 0; column < `CNR_LDPC_COLUMNS; column++) begin
        pending[column] <= pending[column] + int'(rd_valid && int'(rd_column) == column) -
            int'(wr_valid && int'(wr_column) == column);
      end
    end
  end

  // a read never sees a stale column: nothing pending, or the one pending write made in the read cycle
  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rd_valid |->
      pending[rd_column] == 0 || (pending[rd_column] == 1 && wr_valid && wr_column == rd_column && rd_bypass))
  else $error("column %0d read with %0d writes pending", rd_column, pending[rd_column]);

  a_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wr_valid |-> pending[wr_column] > 0)
  else $error("column %0d written without a read", wr_column);

  // the lanes of a stopped codeword are never written again in its run
  logic [3:0] frozen_quarter;

  always_comb begin
    case (lift)
      `CNR_LDPC_LIFT_24: frozen_quarter = stopped;
      `CNR_LDPC_LIFT_48: frozen_quarter = {stopped[1], stopped[1], stopped[0], stopped[0]};
      default: frozen_quarter = {4{stopped[0]}};
    endcase
  end

  a_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_quarter & frozen_quarter) == 4'h0)
  else $error("write to the lanes of a stopped codeword");

  a_stopped_stays :
  assert property (@(posedge clk) disable iff (!rst_n) !start ##1 !start |-> (stopped & $past(
      stopped
  )) == $past(
      stopped
  ))
  else $error("a stopped codeword went on in its run");

  // runs never share a half: the loader fills a loading half, the decoder works on its own
  a_load_half :
  assert property (@(posedge clk) disable iff (!rst_n) loader_wr_en != 4'h0 |->
      (loader_half ? half_state_1 : half_state_0) == HALF_LOADING)
  else $error("loader writes a half that is not loading");

  a_decode_half :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_valid || wr_valid) |->
      core_busy && (core_half ? half_state_1 : half_state_0) == HALF_BUSY)
  else $error("decoder works on a half it does not own");

  a_load_not_decode :
  assert property (@(posedge clk) disable iff (!rst_n) loader_wr_en != 4'h0 && core_busy |-> loader_half != core_half)
  else $error("loader and decoder on one half");

  a_unload_half :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_en |->
      (out_half ? half_state_1 : half_state_0) == HALF_BUSY && !(core_busy && core_half == out_half))
  else $error("output unit reads a half that the decoder owns");

  // handshakes
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !run_ready && !pool_rd_valid && !res_valid && !load_done)
  else $error("handshake active in reset");

  a_pool_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pool_rd_valid && !pool_rd_ready |=>
      pool_rd_valid && $stable(pool_rd_addr))
  else $error("pool request withdrawn or changed before it was taken");

  a_pool_return :
  assert property (@(posedge clk) disable iff (!rst_n) loader_arrive == pool_rd_data_valid)
  else $error("pool data valid out of step with the requests");

  a_run_count :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid && run_ready |->
      run_count >= 3'd1 && run_count <= 3'd4)
  else $error("run of %0d codewords", run_count);

  a_res_done :
  assert property (@(posedge clk) disable iff (!rst_n) res_done |-> res_valid)
  else $error("results released while none wait");

  a_res_read :
  assert property (@(posedge clk) disable iff (!rst_n) res_rd_en |-> res_valid)
  else $error("results read while none wait");

  // loads: one release per run taken
  int loads;

  always_ff @(posedge clk) begin
    if (!rst_n) loads <= 0;
    else loads <= loads + int'(run_valid && run_ready) - int'(load_done);
  end

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) loads >= 0 && loads <= 2)
  else $error("%0d loads open", loads);

  // pipeline bounds
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_used <= 7'd64)
  else $error("layer queue holds %0d words", queue_used);

  a_layer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(layers) <= LAYER_DEPTH)
  else $error("%0d layers in flight", layers);

  // the update reads a layer's first queue word while the last is written, so a layer has two edges or more
  a_layer_weight :
  assert property (@(posedge clk) disable iff (!rst_n || flush) layer_ready |-> layer_position != '0)
  else $error("layer of one edge");

  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_bypass);

  c_partial_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_quarter != 4'h0 && (frozen_quarter != 4'h0));

endmodule

bind cnr_ldpc_engine cnr_ldpc_engine_sva #(
    .SLOT_W     (SLOT_W),
    .POOL_ADDR_W(POOL_ADDR_W),
    .LAYER_DEPTH(LAYER_DEPTH)
) u_engine_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .run_valid         (run_valid),
    .run_ready         (run_ready),
    .run_count         (run_count),
    .pool_rd_valid     (pool_rd_valid),
    .pool_rd_ready     (pool_rd_ready),
    .pool_rd_addr      (pool_rd_addr),
    .pool_rd_data_valid(pool_rd_data_valid),
    .load_done         (load_done),
    .res_valid         (res_valid),
    .res_done          (res_done),
    .res_rd_en         (res_rd_en),
    .core_busy         (core_busy_reg),
    .core_half         (core_half_reg),
    .loader_half       (loader_half_reg),
    .loader_wr_en      (loader_wr_en),
    .out_rd_en         (out_rd_en),
    .out_half          (out_half),
    .half_state_0      (half_state_reg[0]),
    .half_state_1      (half_state_reg[1]),
    .rd_valid          (rd_valid),
    .rd_column         (rd_column),
    .rd_bypass         (rd_bypass),
    .wr_valid          (wr_valid),
    .wr_quarter        (wr_quarter),
    .wr_column         (wr_column),
    .stopped           (u_update.stopped_reg),
    .lift              (core_lift),
    .start             (core_start),
    .flush             (flush),
    .queue_used        (u_issue.queue_used_reg),
    .layers            (u_issue.layers_reg),
    .layer_ready       (layer_ready),
    .layer_position    (layer_position),
    .loader_arrive     (u_loader.flight_reg[1])
);
