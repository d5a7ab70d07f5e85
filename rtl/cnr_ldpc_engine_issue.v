`include "cnr_ldpc_defs.vh"

module cnr_ldpc_engine_issue #(
    parameter integer QUEUE_DEPTH = 64,
    parameter integer QUEUE_W = 6,
    parameter integer LAYER_DEPTH = 4,
    parameter integer PENDING_W = 3
) (
    input wire clk,
    input wire rst_n,

    // run control
    input wire                         start,
    input wire                         flush,
    input wire [ `CNR_LDPC_CODE_W-1:0] code,
    input wire [`CNR_LDPC_ITER_W-1:0] max_iter,

    // code table
    output wire [    `CNR_LDPC_CODE_W-1:0] rom_code,
    output wire [`CNR_LDPC_EDGE_IDX_W-1:0] rom_index,
    input  wire [    `CNR_LDPC_EDGE_W-1:0] rom_edge,
    input  wire [`CNR_LDPC_EDGE_IDX_W-1:0] rom_edges,

    // writes of the update stage
    input wire                        wr_valid,
    input wire [`CNR_LDPC_COL_W-1:0] wr_column,
    input wire                        queue_pop,
    input wire                        layer_done,

    // column reads
    output wire                            rd_valid,
    output wire                            rd_bypass,
    output wire [     `CNR_LDPC_COL_W-1:0] rd_column,
    output wire [   `CNR_LDPC_SHIFT_W-1:0] rd_shift,
    output wire [`CNR_LDPC_EDGE_IDX_W-1:0] rd_edge,
    output wire [     `CNR_LDPC_COL_W-1:0] rd_position,
    output wire                            rd_layer_last,
    output wire                            rd_iter_last,
    output wire                            rd_first_iter,
    output wire [    `CNR_LDPC_ITER_W-1:0] rd_iter,
    output wire [             QUEUE_W-1:0] rd_slot
);

  localparam integer PREFETCH = 4;
  localparam integer ENTRY_W = `CNR_LDPC_EDGE_W + `CNR_LDPC_EDGE_IDX_W + `CNR_LDPC_COL_W + 2 + `CNR_LDPC_ITER_W;
  localparam integer E_ITER = 0;
  localparam integer E_FIRST = E_ITER + `CNR_LDPC_ITER_W;
  localparam integer E_ITER_LAST = E_FIRST + 1;
  localparam integer E_POSITION = E_ITER_LAST + 1;
  localparam integer E_INDEX = E_POSITION + `CNR_LDPC_COL_W;
  localparam integer E_WORD = E_INDEX + `CNR_LDPC_EDGE_IDX_W;
  localparam [PENDING_W-1:0] PENDING_ONE = 1;
  localparam [2:0] PREFETCH_FULL = PREFETCH[2:0];
  localparam [QUEUE_W:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_W:0];
  localparam [2:0] LAYERS_FULL = LAYER_DEPTH[2:0];
  localparam [`CNR_LDPC_ITER_W-1:0] FIRST_ITER = 1;

  // edge generator
  reg  [    `CNR_LDPC_CODE_W-1:0] code_reg;
  reg  [    `CNR_LDPC_ITER_W-1:0] max_iter_reg;
  reg                             gen_active_reg;
  reg  [`CNR_LDPC_EDGE_IDX_W-1:0] gen_index_reg;
  reg  [     `CNR_LDPC_COL_W-1:0] gen_position_reg;
  reg  [    `CNR_LDPC_ITER_W-1:0] gen_iter_reg;
  wire                            gen_push;
  wire                            gen_iter_last;

  // prefetch queue
  reg  [             ENTRY_W-1:0] prefetch_mem           [0:PREFETCH-1];
  reg  [                     1:0] prefetch_wr_reg;
  reg  [                     1:0] prefetch_rd_reg;
  reg  [                     2:0] prefetch_count_reg;
  wire [             ENTRY_W-1:0] head;
  wire                            head_valid;

  // scoreboard and credits
  reg  [           PENDING_W-1:0] pending_reg            [0:`CNR_LDPC_COLUMNS-1];
  reg  [               QUEUE_W:0] queue_used_reg;
  reg  [             QUEUE_W-1:0] queue_slot_reg;
  reg  [                     2:0] layers_reg;
  wire [           PENDING_W-1:0] head_pending;
  wire                            head_bypass;
  wire                            column_free;
  wire                            room;
  wire                            issue;
  integer                         column;

  assign rom_code = code_reg;
  assign rom_index = gen_index_reg;
  assign gen_iter_last = (gen_index_reg == rom_edges - 1'b1);
  assign gen_push = gen_active_reg && (prefetch_count_reg != PREFETCH_FULL);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gen_active_reg   <= 1'b0;
      gen_index_reg    <= {`CNR_LDPC_EDGE_IDX_W{1'b0}};
      gen_position_reg <= {`CNR_LDPC_COL_W{1'b0}};
      gen_iter_reg     <= {`CNR_LDPC_ITER_W{1'b0}};
      code_reg         <= {`CNR_LDPC_CODE_W{1'b0}};
      max_iter_reg     <= {`CNR_LDPC_ITER_W{1'b0}};
    end else if (start) begin
      gen_active_reg   <= 1'b1;
      gen_index_reg    <= {`CNR_LDPC_EDGE_IDX_W{1'b0}};
      gen_position_reg <= {`CNR_LDPC_COL_W{1'b0}};
      gen_iter_reg     <= {{(`CNR_LDPC_ITER_W - 1) {1'b0}}, 1'b1};
      code_reg         <= code;
      max_iter_reg     <= max_iter;
    end else if (gen_push) begin
      gen_index_reg    <= gen_iter_last ? {`CNR_LDPC_EDGE_IDX_W{1'b0}} : gen_index_reg + 1'b1;
      gen_position_reg <= rom_edge[`CNR_LDPC_EDGE_LAST] ? {`CNR_LDPC_COL_W{1'b0}} : gen_position_reg + 1'b1;
      if (gen_iter_last) begin
        gen_iter_reg <= gen_iter_reg + 1'b1;
        if (gen_iter_reg == max_iter_reg) begin
          gen_active_reg <= 1'b0;
        end
      end
    end
  end

  // prefetch queue
  always @(posedge clk) begin
    if (gen_push) begin
      prefetch_mem[prefetch_wr_reg] <= {
        rom_edge, gen_index_reg, gen_position_reg, gen_iter_last, gen_iter_reg == FIRST_ITER, gen_iter_reg
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      prefetch_wr_reg    <= 2'd0;
      prefetch_rd_reg    <= 2'd0;
      prefetch_count_reg <= 3'd0;
    end else begin
      if (gen_push) begin
        prefetch_wr_reg <= prefetch_wr_reg + 2'd1;
      end
      if (issue) begin
        prefetch_rd_reg <= prefetch_rd_reg + 2'd1;
      end
      prefetch_count_reg <= prefetch_count_reg + {2'd0, gen_push} - {2'd0, issue};
    end
  end

  assign head = prefetch_mem[prefetch_rd_reg];
  assign head_valid = (prefetch_count_reg != 3'd0);

  // A column read waits while a write to it from any layer in flight is pending. The last pending write
  // can be taken in the cycle it is made, through the bypass into the read data.
  assign head_pending = pending_reg[head[E_WORD+`CNR_LDPC_SHIFT_W+:`CNR_LDPC_COL_W]];
  assign head_bypass = (head_pending == PENDING_ONE) && wr_valid &&
      (wr_column == head[E_WORD+`CNR_LDPC_SHIFT_W+:`CNR_LDPC_COL_W]);
  assign column_free = (head_pending == {PENDING_W{1'b0}}) || head_bypass;
  assign room = (queue_used_reg != QUEUE_FULL) && (!head[E_WORD+`CNR_LDPC_EDGE_LAST] || (layers_reg != LAYERS_FULL));
  assign issue = head_valid && column_free && room;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (column = 0; column < `CNR_LDPC_COLUMNS; column = column + 1) begin
        pending_reg[column] <= {PENDING_W{1'b0}};
      end
      queue_used_reg <= {(QUEUE_W + 1) {1'b0}};
      queue_slot_reg <= {QUEUE_W{1'b0}};
      layers_reg     <= 3'd0;
    end else begin
      for (column = 0; column < `CNR_LDPC_COLUMNS; column = column + 1) begin
        pending_reg[column] <= pending_reg[column] +
            {{(PENDING_W - 1) {1'b0}}, issue && (rd_column == column[`CNR_LDPC_COL_W-1:0])} -
            {{(PENDING_W - 1) {1'b0}}, wr_valid && (wr_column == column[`CNR_LDPC_COL_W-1:0])};
      end
      queue_used_reg <= queue_used_reg + {{QUEUE_W{1'b0}}, issue} - {{QUEUE_W{1'b0}}, queue_pop};
      if (issue) begin
        queue_slot_reg <= queue_slot_reg + 1'b1;
      end
      layers_reg <= layers_reg + {2'd0, issue && rd_layer_last} - {2'd0, layer_done};
    end
  end

  assign rd_valid = issue;
  assign rd_bypass = head_bypass;
  assign rd_column = head[E_WORD+`CNR_LDPC_SHIFT_W+:`CNR_LDPC_COL_W];
  assign rd_shift = head[E_WORD+:`CNR_LDPC_SHIFT_W];
  assign rd_layer_last = head[E_WORD+`CNR_LDPC_EDGE_LAST];
  assign rd_edge = head[E_INDEX+:`CNR_LDPC_EDGE_IDX_W];
  assign rd_position = head[E_POSITION+:`CNR_LDPC_COL_W];
  assign rd_iter_last = head[E_ITER_LAST];
  assign rd_first_iter = head[E_FIRST];
  assign rd_iter = head[E_ITER+:`CNR_LDPC_ITER_W];
  assign rd_slot = queue_slot_reg;

endmodule
