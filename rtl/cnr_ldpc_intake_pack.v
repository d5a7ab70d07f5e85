`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc_intake_pack #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    parameter integer SLOT_W = $clog2(2 * NUM_CARRIERS)
) (
    input wire clk,
    input wire rst_n,

    // operation from the classify stage
    input wire                              op_valid,
    input wire                              op_llrs,
    input wire [                       1:0] op_bits,
    input wire                              op_erasure,
    input wire [      `CNR_LDPC_SOFT_W-1:0] op_soft_i,
    input wire [      `CNR_LDPC_SOFT_W-1:0] op_soft_q,
    input wire [       `CNR_LDPC_MOD_W-1:0] op_modulation,
    input wire [     `CNR_LDPC_SCALE_W-1:0] op_scale,
    input wire [                 CAR_W-1:0] op_carrier,
    input wire [                SLOT_W-1:0] op_slot,
    input wire [`CNR_LDPC_WORD_INDEX_W-1:0] op_word,
    input wire [`CNR_LDPC_WORD_INDEX_W-1:0] op_pos,
    input wire                              op_write,
    input wire                              op_cw_valid,
    input wire [       `CNR_LDPC_ENT_W-1:0] op_cw_entry,
    input wire                              op_closure_valid,
    input wire [       `CNR_LDPC_ENT_W-1:0] op_closure_entry,

    // pool write
    output wire                              pool_wr_en,
    output wire [                SLOT_W-1:0] pool_wr_slot,
    output wire [`CNR_LDPC_WORD_INDEX_W-1:0] pool_wr_word,
    output wire [ `CNR_LDPC_POOL_WORD_W-1:0] pool_wr_data,

    // entries for the ready queue, the slot first
    output wire                       cw_valid,
    output wire [`CNR_LDPC_ENT_W-1:0] cw_entry,
    output wire                       closure_valid,
    output wire [`CNR_LDPC_ENT_W-1:0] closure_entry,

    output wire busy
);

  localparam integer DEMAP_LAT = 6;
  localparam integer SIDE_W = 1 + 2 + CAR_W + SLOT_W + 2 * `CNR_LDPC_WORD_INDEX_W + 1 + 2 + 2 * `CNR_LDPC_ENT_W;
  localparam integer LLRS = `CNR_LDPC_POOL_LLRS;
  localparam integer LLR_W = `CNR_LDPC_LLR_W;

  integer s;
  genvar k;

  reg [SIDE_W-1:0] side_reg[0:DEMAP_LAT-1];
  reg [DEMAP_LAT-1:0] valid_reg;
  wire [SIDE_W-1:0] side_in;
  wire [3*LLR_W-1:0] llrs;

  // merge stage
  reg merge_valid_reg;
  reg merge_llrs_reg;
  reg [1:0] merge_bits_reg;
  reg [CAR_W-1:0] merge_carrier_reg;
  reg [SLOT_W-1:0] merge_slot_reg;
  reg [`CNR_LDPC_WORD_INDEX_W-1:0] merge_word_reg;
  reg [`CNR_LDPC_WORD_INDEX_W-1:0] merge_pos_reg;
  reg merge_write_reg;
  reg merge_cw_valid_reg;
  reg merge_closure_valid_reg;
  reg [`CNR_LDPC_ENT_W-1:0] merge_cw_entry_reg;
  reg [`CNR_LDPC_ENT_W-1:0] merge_closure_entry_reg;
  reg [3*LLR_W-1:0] merge_llr_values_reg;
  wire [`CNR_LDPC_POOL_WORD_W-1:0] staged_word;
  wire [`CNR_LDPC_POOL_WORD_W-1:0] merged_word;

  // output stage
  reg out_wr_en_reg;
  reg [SLOT_W-1:0] out_wr_slot_reg;
  reg [`CNR_LDPC_WORD_INDEX_W-1:0] out_wr_word_reg;
  reg [`CNR_LDPC_POOL_WORD_W-1:0] out_wr_data_reg;
  reg out_cw_valid_reg;
  reg out_closure_valid_reg;
  reg [`CNR_LDPC_ENT_W-1:0] out_cw_entry_reg;
  reg [`CNR_LDPC_ENT_W-1:0] out_closure_entry_reg;

  wire d_llrs;
  wire [1:0] d_bits;
  wire [CAR_W-1:0] d_carrier;
  wire [SLOT_W-1:0] d_slot;
  wire [`CNR_LDPC_WORD_INDEX_W-1:0] d_word;
  wire [`CNR_LDPC_WORD_INDEX_W-1:0] d_pos;
  wire d_write;
  wire d_cw_valid;
  wire d_closure_valid;
  wire [`CNR_LDPC_ENT_W-1:0] d_cw_entry;
  wire [`CNR_LDPC_ENT_W-1:0] d_closure_entry;

  cnr_ldpc_demap u_demap (
      .clk       (clk),
      .soft_i    (op_soft_i),
      .soft_q    (op_soft_q),
      .modulation(op_modulation),
      .scale     (op_scale),
      .erasure   (op_erasure),
      .llrs      (llrs)
  );

  // operation alongside the demapper
  assign side_in = {
    op_llrs,
    op_bits,
    op_carrier,
    op_slot,
    op_word,
    op_pos,
    op_write,
    op_cw_valid,
    op_closure_valid,
    op_cw_entry,
    op_closure_entry
  };

  always @(posedge clk) begin
    side_reg[0] <= side_in;
    for (s = 1; s < DEMAP_LAT; s = s + 1) begin
      side_reg[s] <= side_reg[s-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEMAP_LAT{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEMAP_LAT-2:0], op_valid};
    end
  end

  assign {d_llrs, d_bits, d_carrier, d_slot, d_word, d_pos, d_write, d_cw_valid, d_closure_valid,
          d_cw_entry, d_closure_entry} = side_reg[DEMAP_LAT-1];

  // staging word, read in the cycle before the merge
  cnr_context_ram #(
      .WIDTH       (`CNR_LDPC_POOL_WORD_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W)
  ) u_staging (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (valid_reg[DEMAP_LAT-1] && (d_llrs || d_write)),
      .rd_carrier(d_carrier),
      .rd_data   (staged_word),
      .wr_en     (merge_valid_reg && merge_llrs_reg),
      .wr_carrier(merge_carrier_reg),
      .wr_data   (merged_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_valid_reg <= 1'b0;
      merge_cw_valid_reg <= 1'b0;
      merge_closure_valid_reg <= 1'b0;
      merge_write_reg <= 1'b0;
      merge_llrs_reg <= 1'b0;
    end else begin
      merge_valid_reg <= valid_reg[DEMAP_LAT-1];
      merge_cw_valid_reg <= valid_reg[DEMAP_LAT-1] && d_cw_valid;
      merge_closure_valid_reg <= valid_reg[DEMAP_LAT-1] && d_closure_valid;
      merge_write_reg <= valid_reg[DEMAP_LAT-1] && d_write;
      merge_llrs_reg <= valid_reg[DEMAP_LAT-1] && d_llrs;
    end
  end

  always @(posedge clk) begin
    merge_bits_reg <= d_bits;
    merge_carrier_reg <= d_carrier;
    merge_slot_reg <= d_slot;
    merge_word_reg <= d_word;
    merge_pos_reg <= d_pos;
    merge_cw_entry_reg <= d_cw_entry;
    merge_closure_entry_reg <= d_closure_entry;
    merge_llr_values_reg <= llrs;
  end

  // a word that starts at position 0 drops what the staging word held
  generate
    for (k = 0; k < LLRS; k = k + 1) begin : g_llr
      wire [`CNR_LDPC_WORD_INDEX_W-1:0] offset;
      wire hit;
      reg [LLR_W-1:0] value;

      assign offset = k[`CNR_LDPC_WORD_INDEX_W-1:0] - merge_pos_reg;
      assign hit = merge_llrs_reg && (k[`CNR_LDPC_WORD_INDEX_W-1:0] >= merge_pos_reg) &&
          (offset < {{(`CNR_LDPC_WORD_INDEX_W - 2) {1'b0}}, merge_bits_reg});

      always @(*) begin
        case (offset[1:0])
          2'd0: value = merge_llr_values_reg[0+:LLR_W];
          2'd1: value = merge_llr_values_reg[LLR_W+:LLR_W];
          default: value = merge_llr_values_reg[2*LLR_W+:LLR_W];
        endcase
        if (!hit) begin
          value = (merge_pos_reg == {`CNR_LDPC_WORD_INDEX_W{1'b0}}) ? {LLR_W{1'b0}} : staged_word[k*LLR_W+:LLR_W];
        end
      end

      assign merged_word[k*LLR_W+:LLR_W] = value;
    end
  endgenerate

  // pool write and entries
  always @(posedge clk) begin
    if (!rst_n) begin
      out_wr_en_reg <= 1'b0;
      out_cw_valid_reg <= 1'b0;
      out_closure_valid_reg <= 1'b0;
    end else begin
      out_wr_en_reg <= merge_write_reg;
      out_cw_valid_reg <= merge_cw_valid_reg;
      out_closure_valid_reg <= merge_closure_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_wr_slot_reg <= merge_slot_reg;
    out_wr_word_reg <= merge_word_reg;
    out_wr_data_reg <= merged_word;
    out_cw_entry_reg <= merge_cw_entry_reg;
    out_closure_entry_reg <= merge_closure_entry_reg;
  end

  assign pool_wr_en = out_wr_en_reg;
  assign pool_wr_slot = out_wr_slot_reg;
  assign pool_wr_word = out_wr_word_reg;
  assign pool_wr_data = out_wr_data_reg;
  assign cw_valid = out_cw_valid_reg;
  assign cw_entry = out_cw_entry_reg;
  assign closure_valid = out_closure_valid_reg;
  assign closure_entry = out_closure_entry_reg;
  assign busy = (valid_reg != {DEMAP_LAT{1'b0}}) || merge_valid_reg || out_cw_valid_reg ||
      out_closure_valid_reg || out_wr_en_reg;

endmodule
