`include "cnr_ldpc_defs.vh"

module issue_miter (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            start,
    input wire                            flush,
    input wire [    `CNR_LDPC_CODE_W-1:0] code,
    input wire [    `CNR_LDPC_ITER_W-1:0] max_iter,
    input wire [    `CNR_LDPC_EDGE_W-1:0] rom_edge,
    input wire [`CNR_LDPC_EDGE_IDX_W-1:0] rom_edges,
    input wire                            wr_valid,
    input wire [     `CNR_LDPC_COL_W-1:0] wr_column,
    input wire                            queue_pop,
    input wire                            layer_done
);

  localparam integer QUEUE_W = 6;
  localparam integer COLUMN_SLOTS = 1 << `CNR_LDPC_COL_W;

  wire [`CNR_LDPC_CODE_W-1:0] gold_rom_code;
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] gold_rom_index;
  wire gold_rd_valid;
  wire gold_rd_bypass;
  wire [`CNR_LDPC_COL_W-1:0] gold_rd_column;
  wire [`CNR_LDPC_SHIFT_W-1:0] gold_rd_shift;
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] gold_rd_edge;
  wire [`CNR_LDPC_COL_W-1:0] gold_rd_position;
  wire gold_rd_layer_last;
  wire gold_rd_iter_last;
  wire gold_rd_first_iter;
  wire [`CNR_LDPC_ITER_W-1:0] gold_rd_iter;
  wire [QUEUE_W-1:0] gold_rd_slot;

  wire [`CNR_LDPC_CODE_W-1:0] gate_rom_code;
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] gate_rom_index;
  wire gate_rd_valid;
  wire gate_rd_bypass;
  wire [`CNR_LDPC_COL_W-1:0] gate_rd_column;
  wire [`CNR_LDPC_SHIFT_W-1:0] gate_rd_shift;
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] gate_rd_edge;
  wire [`CNR_LDPC_COL_W-1:0] gate_rd_position;
  wire gate_rd_layer_last;
  wire gate_rd_iter_last;
  wire gate_rd_first_iter;
  wire [`CNR_LDPC_ITER_W-1:0] gate_rd_iter;
  wire [QUEUE_W-1:0] gate_rd_slot;

  cnr_ldpc_engine_issue #(
      .QUEUE_DEPTH(64),
      .QUEUE_W    (QUEUE_W),
      .LAYER_DEPTH(2)
  ) gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .flush        (flush),
      .code         (code),
      .max_iter     (max_iter),
      .rom_edge     (rom_edge),
      .rom_edges    (rom_edges),
      .wr_valid     (wr_valid),
      .wr_column    (wr_column),
      .queue_pop    (queue_pop),
      .layer_done   (layer_done),
      .rom_code     (gold_rom_code),
      .rom_index    (gold_rom_index),
      .rd_valid     (gold_rd_valid),
      .rd_bypass    (gold_rd_bypass),
      .rd_column    (gold_rd_column),
      .rd_shift     (gold_rd_shift),
      .rd_edge      (gold_rd_edge),
      .rd_position  (gold_rd_position),
      .rd_layer_last(gold_rd_layer_last),
      .rd_iter_last (gold_rd_iter_last),
      .rd_first_iter(gold_rd_first_iter),
      .rd_iter      (gold_rd_iter),
      .rd_slot      (gold_rd_slot)
  );

  cnr_ldpc_engine_issue #(
      .QUEUE_DEPTH(64),
      .QUEUE_W    (QUEUE_W),
      .LAYER_DEPTH(2)
  ) gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .flush        (flush),
      .code         (code),
      .max_iter     (max_iter),
      .rom_edge     (rom_edge),
      .rom_edges    (rom_edges),
      .wr_valid     (wr_valid),
      .wr_column    (wr_column),
      .queue_pop    (queue_pop),
      .layer_done   (layer_done),
      .rom_code     (gate_rom_code),
      .rom_index    (gate_rom_index),
      .rd_valid     (gate_rd_valid),
      .rd_bypass    (gate_rd_bypass),
      .rd_column    (gate_rd_column),
      .rd_shift     (gate_rd_shift),
      .rd_edge      (gate_rd_edge),
      .rd_position  (gate_rd_position),
      .rd_layer_last(gate_rd_layer_last),
      .rd_iter_last (gate_rd_iter_last),
      .rd_first_iter(gate_rd_first_iter),
      .rd_iter      (gate_rd_iter),
      .rd_slot      (gate_rd_slot)
  );

  // both copies power up in the same state
  reg     init = 1'b1;
  integer column;
  integer entry;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  always @(*) begin
    if (init) begin
      assume (gold.max_iter_reg == gate.max_iter_reg);
      assume (gold.code_reg == gate.code_reg);
      assume (gold.gen_active_reg == gate.gen_active_reg);
      assume (gold.gen_index_reg == gate.gen_index_reg);
      assume (gold.gen_position_reg == gate.gen_position_reg);
      assume (gold.gen_iter_reg == gate.gen_iter_reg);
      assume (gold.prefetch_wr_reg == gate.prefetch_wr_reg);
      assume (gold.prefetch_rd_reg == gate.prefetch_rd_reg);
      assume (gold.prefetch_count_reg == gate.prefetch_count_reg);
      assume (gold.queue_used_reg == gate.queue_used_reg);
      assume (gold.queue_slot_reg == gate.queue_slot_reg);
      assume (gold.layers_reg == gate.layers_reg);
      for (entry = 0; entry < 4; entry = entry + 1) begin
        assume (gold.prefetch_mem[entry] == gate.prefetch_mem[entry]);
      end
      for (column = 0; column < COLUMN_SLOTS; column = column + 1) begin
        assume (gold.pending_reg[column] == gate.pending_reg[column]);
      end
    end
  end

  // ports
  always @(*) begin
    assert (gold_rom_code == gate_rom_code);
    assert (gold_rom_index == gate_rom_index);
    assert (gold_rd_valid == gate_rd_valid);
    assert (gold_rd_bypass == gate_rd_bypass);
    assert (gold_rd_column == gate_rd_column);
    assert (gold_rd_shift == gate_rd_shift);
    assert (gold_rd_edge == gate_rd_edge);
    assert (gold_rd_position == gate_rd_position);
    assert (gold_rd_layer_last == gate_rd_layer_last);
    assert (gold_rd_iter_last == gate_rd_iter_last);
    assert (gold_rd_first_iter == gate_rd_first_iter);
    assert (gold_rd_iter == gate_rd_iter);
    assert (gold_rd_slot == gate_rd_slot);
  end

  // The limit is read only while the generator runs, and every start loads it, so it must agree only then.
  // Every other register must agree always, which makes the ports' equality inductive.
  always @(*) begin
    if (gold.gen_active_reg) begin
      assert (gold.max_iter_reg == gate.max_iter_reg);
    end
    assert (gold.code_reg == gate.code_reg);
    assert (gold.gen_active_reg == gate.gen_active_reg);
    assert (gold.gen_index_reg == gate.gen_index_reg);
    assert (gold.gen_position_reg == gate.gen_position_reg);
    assert (gold.gen_iter_reg == gate.gen_iter_reg);
    assert (gold.prefetch_wr_reg == gate.prefetch_wr_reg);
    assert (gold.prefetch_rd_reg == gate.prefetch_rd_reg);
    assert (gold.prefetch_count_reg == gate.prefetch_count_reg);
    assert (gold.queue_used_reg == gate.queue_used_reg);
    assert (gold.queue_slot_reg == gate.queue_slot_reg);
    assert (gold.layers_reg == gate.layers_reg);
    for (entry = 0; entry < 4; entry = entry + 1) begin
      assert (gold.prefetch_mem[entry] == gate.prefetch_mem[entry]);
    end
    for (column = 0; column < COLUMN_SLOTS; column = column + 1) begin
      assert (gold.pending_reg[column] == gate.pending_reg[column]);
    end
  end

endmodule

config issue_miter_config;
  design work.issue_miter;
  instance issue_miter.gold use gold_rtl.cnr_ldpc_engine_issue;
  instance issue_miter.gate use gate_rtl.cnr_ldpc_engine_issue;
endconfig
