`include "cnr_ldpc_defs.vh"

module cnr_ldpc_demap (
    input wire clk,

    input  wire signed [ `CNR_LDPC_SOFT_W-1:0] soft_i,
    input  wire signed [ `CNR_LDPC_SOFT_W-1:0] soft_q,
    input  wire        [  `CNR_LDPC_MOD_W-1:0] modulation,
    input  wire        [`CNR_LDPC_SCALE_W-1:0] scale,
    input  wire                                erasure,
    output wire        [3*`CNR_LDPC_LLR_W-1:0] llrs
);

  localparam integer POINT_W = 18;
  localparam integer DIFF_W = 19;
  localparam integer PRODUCT_W = DIFF_W + `CNR_LDPC_SCALE_W + 1;
  localparam integer LLR_MAX = (1 << (`CNR_LDPC_LLR_W - 1)) - 1;

  integer b;

  // axis terms
  reg signed [POINT_W-1:0] full_i_reg;
  reg signed [POINT_W-1:0] full_q_reg;
  reg signed [POINT_W-1:0] diag_i_reg;
  reg signed [POINT_W-1:0] diag_q_reg;
  reg [`CNR_LDPC_MOD_W-1:0] mod1_reg;
  reg [`CNR_LDPC_SCALE_W-1:0] scale1_reg;
  reg erasure1_reg;

  // point correlations, index k at angle k pi / 4
  reg signed [POINT_W-1:0] point_reg[0:7];
  reg [`CNR_LDPC_MOD_W-1:0] mod2_reg;
  reg [`CNR_LDPC_SCALE_W-1:0] scale2_reg;
  reg erasure2_reg;

  // bit metrics
  reg signed [DIFF_W-1:0] diff_reg[0:2];
  reg [`CNR_LDPC_SCALE_W-1:0] scale3_reg;
  reg erasure3_reg;

  // the scale multiply in two halves of 6 bits, added in the next stage
  reg signed [DIFF_W+6:0] high_reg[0:2];
  reg signed [DIFF_W+6:0] low_reg[0:2];
  reg erasure4_reg;
  reg signed [PRODUCT_W-1:0] product_reg[0:2];
  reg erasure5_reg;

  reg [`CNR_LDPC_LLR_W-1:0] llr_reg[0:2];

  reg signed [POINT_W-1:0] clear_max[0:2];
  reg signed [POINT_W-1:0] set_max[0:2];
  reg signed [DIFF_W-1:0] diff_next[0:2];
  reg signed [PRODUCT_W-1:0] rounded[0:2];

  function signed [POINT_W-1:0] max4;
    input signed [POINT_W-1:0] first;
    input signed [POINT_W-1:0] second;
    input signed [POINT_W-1:0] third;
    input signed [POINT_W-1:0] fourth;
    reg signed [POINT_W-1:0] low_pair;
    reg signed [POINT_W-1:0] high_pair;
    begin
      low_pair = (first > second) ? first : second;
      high_pair = (third > fourth) ? third : fourth;
      max4 = (low_pair > high_pair) ? low_pair : high_pair;
    end
  endfunction

  always @(posedge clk) begin
    full_i_reg <= {{(POINT_W - `CNR_LDPC_SOFT_W) {soft_i[`CNR_LDPC_SOFT_W-1]}}, soft_i} <<< 8;
    full_q_reg <= {{(POINT_W - `CNR_LDPC_SOFT_W) {soft_q[`CNR_LDPC_SOFT_W-1]}}, soft_q} <<< 8;
    diag_i_reg <= soft_i * $signed(10'sd181);
    diag_q_reg <= soft_q * $signed(10'sd181);
    mod1_reg <= modulation;
    scale1_reg <= scale;
    erasure1_reg <= erasure;

    point_reg[0] <= full_i_reg;
    point_reg[1] <= diag_i_reg + diag_q_reg;
    point_reg[2] <= full_q_reg;
    point_reg[3] <= diag_q_reg - diag_i_reg;
    point_reg[4] <= -full_i_reg;
    point_reg[5] <= -diag_i_reg - diag_q_reg;
    point_reg[6] <= -full_q_reg;
    point_reg[7] <= diag_i_reg - diag_q_reg;
    mod2_reg <= mod1_reg;
    scale2_reg <= scale1_reg;
    erasure2_reg <= erasure1_reg;

    for (b = 0; b < 3; b = b + 1) begin
      diff_reg[b] <= diff_next[b];
    end
    scale3_reg   <= scale2_reg;
    erasure3_reg <= erasure2_reg;

    for (b = 0; b < 3; b = b + 1) begin
      high_reg[b] <= diff_reg[b] * $signed({1'b0, scale3_reg[11:6]});
      low_reg[b]  <= diff_reg[b] * $signed({1'b0, scale3_reg[5:0]});
    end
    erasure4_reg <= erasure3_reg;

    for (b = 0; b < 3; b = b + 1) begin
      product_reg[b] <= {{(PRODUCT_W - DIFF_W - 13) {high_reg[b][DIFF_W+6]}}, high_reg[b], 6'd0} +
          {{(PRODUCT_W - DIFF_W - 7) {low_reg[b][DIFF_W+6]}}, low_reg[b]};
    end
    erasure5_reg <= erasure4_reg;

    for (b = 0; b < 3; b = b + 1) begin
      if (erasure5_reg) begin
        llr_reg[b] <= {`CNR_LDPC_LLR_W{1'b0}};
      end else if (rounded[b] > LLR_MAX) begin
        llr_reg[b] <= LLR_MAX[`CNR_LDPC_LLR_W-1:0];
      end else if (rounded[b] < -LLR_MAX) begin
        llr_reg[b] <= -LLR_MAX[`CNR_LDPC_LLR_W-1:0];
      end else begin
        llr_reg[b] <= rounded[b][`CNR_LDPC_LLR_W-1:0];
      end
    end
  end

  // 8PSK sets by label bit, labels 0 1 3 2 6 7 5 4 for points 0 to 7
  always @(*) begin
    clear_max[0] = max4(point_reg[0], point_reg[3], point_reg[4], point_reg[7]);
    set_max[0]   = max4(point_reg[1], point_reg[2], point_reg[5], point_reg[6]);
    clear_max[1] = max4(point_reg[0], point_reg[1], point_reg[6], point_reg[7]);
    set_max[1]   = max4(point_reg[2], point_reg[3], point_reg[4], point_reg[5]);
    clear_max[2] = max4(point_reg[0], point_reg[1], point_reg[2], point_reg[3]);
    set_max[2]   = max4(point_reg[4], point_reg[5], point_reg[6], point_reg[7]);

    for (b = 0; b < 3; b = b + 1) begin
      diff_next[b] = clear_max[b] - set_max[b];
    end

    // BPSK 512 I, QPSK 362 I and 362 Q
    case (mod2_reg)
      `CNR_LDPC_MOD_BPSK: begin
        diff_next[0] = point_reg[0] <<< 1;
        diff_next[1] = {DIFF_W{1'b0}};
        diff_next[2] = {DIFF_W{1'b0}};
      end
      `CNR_LDPC_MOD_QPSK: begin
        diff_next[0] = point_reg[1] + point_reg[7];
        diff_next[1] = point_reg[1] - point_reg[7];
        diff_next[2] = {DIFF_W{1'b0}};
      end
      default: ;
    endcase

    for (b = 0; b < 3; b = b + 1) begin
      rounded[b] = (product_reg[b] + (1 <<< 15)) >>> 16;
    end
  end

  assign llrs = {llr_reg[2], llr_reg[1], llr_reg[0]};

endmodule
