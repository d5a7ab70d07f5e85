`include "cnr_defs.vh"

module cnr_carrier_status #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CTX_AW       = 5,
    parameter integer FREQ_W       = 24,
    parameter integer REC_W        = 105
) (
    input wire clk,
    input wire rst_n,

    // stage 9: in-band state
    input wire [`CNR_BST_W-1:0] state,

    // stage 14: equalizer trained after the symbol's power update
    input wire trained14,

    // stage 11: fine frequency context read, to the loop at stage 12
    input  wire              freq_rd_en,
    input  wire [CTX_AW-1:0] freq_rd_ctx,
    output wire [  FREQ_W:0] freq_load_rd,

    // stage 13: loop results
    input wire [     CTX_AW-1:0] ctx13,
    input wire                   launch13,
    input wire                   freq_used13,
    input wire                   locked13,
    input wire [`CNR_SLIP_W-1:0] slips13,
    input wire [            2:0] amb_position13,

    // stage 19: segment index j, class q and modulation
    input wire [  `CNR_SEG_W-1:0] segment19,
    input wire [`CNR_CLASS_W-1:0] class19,
    input wire [  `CNR_MOD_W-1:0] mod19,

    // stage 21: status context read
    input wire status_rd_en,

    // stage 22: fine frequency, checks and record
    input wire [`CNR_PHASE_W-1:0] fine,
    input wire                    freq_pass,
    input wire                    lock_pass,
    input wire [       REC_W-1:0] rec22,

    // symbol record to the output unit
    output reg                           sym_valid,
    output reg [         `CNR_CAR_W-1:0] sym_carrier,
    output reg                           sym_strobe,
    output reg [        `CNR_KIND_W-1:0] sym_kind,
    output reg [      `CNR_SAMPLE_W-1:0] sym_i,
    output reg [      `CNR_SAMPLE_W-1:0] sym_q,
    output reg                           sym_last,
    output reg                           sym_launch,
    output reg                           sym_abort,
    output reg [        `CNR_QIDX_W-1:0] sym_qidx,
    output reg [         `CNR_PAY_W-1:0] sym_payload,
    output reg                           sym_gap,
    output reg                           sym_end,
    output reg [        `CNR_QIDX_W-1:0] sym_end_qidx,
    output reg [         `CNR_OUT_W-1:0] sym_outcome,
    output reg [         `CNR_RSN_W-1:0] sym_reason,
    output reg                           sym_tlock,
    output reg                           sym_clock,
    output reg                           sym_frozen,
    output reg [        `CNR_SLIP_W-1:0] sym_slips,
    output reg [       `CNR_PHASE_W-1:0] sym_fine_freq,
    output reg [    `CNR_FRAME_LO_W-1:0] sym_arrival_lo,
    output reg [`CNR_ARRIVAL_FRAC_W-1:0] sym_arrival_frac
);

  localparam integer SW = `CNR_SAMPLE_W;

  `include "cnr_carrier_rec.vh"

  // status context, written after the end-of-preamble checks
  localparam integer S_DEAD = 0;
  localparam integer S_QIDX = S_DEAD + 1;
  localparam integer S_FINE = S_QIDX + `CNR_QIDX_W;
  localparam integer S_HOLD = S_FINE + `CNR_PHASE_W;
  localparam integer S_W = S_HOLD + 1;

  generate
    if (REC_W != R_W) begin : g_bad_width
      cnr_elab_error_carrier_status_width u_error ();
    end
  endgenerate

  integer k;

  // stages 13 to 21: loop results beside the fine frequency
  reg [FREQ_W:0] freq_load_reg;
  reg [FREQ_W:0] freq_load_pipe[13:21];

  always @(posedge clk) begin
    freq_load_pipe[13] <= freq_load_rd;
    for (k = 14; k <= 21; k = k + 1) begin
      freq_load_pipe[k] <= freq_load_pipe[k-1];
    end
    freq_load_reg <= freq_load_pipe[21];
  end

  reg                   amb_pass_pipe  [14:22];
  reg                   lock13_pipe    [14:22];
  reg [`CNR_SLIP_W-1:0] slips_pipe     [14:22];
  reg [     CTX_AW-1:0] status_ctx_pipe[14:22];
  reg                   launch_pipe    [14:22];
  reg                   freq_used_pipe [14:22];
  reg [ `CNR_BST_W-1:0] state_pipe     [10:22];
  reg                   trained_pipe   [15:22];

  always @(posedge clk) begin
    amb_pass_pipe[14]   <= amb_position13 == 3'd0;
    lock13_pipe[14]     <= locked13;
    slips_pipe[14]      <= slips13;
    status_ctx_pipe[14] <= ctx13;
    launch_pipe[14]     <= launch13;
    freq_used_pipe[14]  <= freq_used13;
    for (k = 15; k <= 22; k = k + 1) begin
      freq_used_pipe[k]  <= freq_used_pipe[k-1];
      lock13_pipe[k]     <= lock13_pipe[k-1];
      slips_pipe[k]      <= slips_pipe[k-1];
      status_ctx_pipe[k] <= status_ctx_pipe[k-1];
      launch_pipe[k]     <= launch_pipe[k-1];
      amb_pass_pipe[k]   <= amb_pass_pipe[k-1];
    end
  end

  always @(posedge clk) begin
    state_pipe[10] <= state;
    for (k = 11; k <= 22; k = k + 1) begin
      state_pipe[k] <= state_pipe[k-1];
    end
    trained_pipe[15] <= trained14;
    for (k = 16; k <= 22; k = k + 1) begin
      trained_pipe[k] <= trained_pipe[k-1];
    end
  end

  // stage 19: hold class Q_HOLD of the modulation and j
  wire [`CNR_MOD_W+`CNR_SEG_W-1:0] hold_index = {mod19, segment19};
  reg  [         `CNR_CLASS_W-1:0] hold_class;
  reg  [         `CNR_CLASS_W-1:0] hold_class_reg;
  reg  [         `CNR_CLASS_W-1:0] class_reg;

  always @(*) begin
    case (hold_index)
      `include "cnr_carrier_hold_table.vh"
      default: hold_class = {`CNR_CLASS_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    hold_class_reg <= hold_class;
    class_reg      <= class19;
  end

  // stage 20: class test, carried to the decision
  reg hold_pass_pipe[21:22];

  always @(posedge clk) begin
    hold_pass_pipe[21] <= class_reg >= hold_class_reg;
    hold_pass_pipe[22] <= hold_pass_pipe[21];
  end

  // stage 22: end-of-preamble decision
  wire [         S_W-1:0] status_rd;
  reg                     status_wr_en_reg;
  reg  [      CTX_AW-1:0] status_wr_ctx_reg;
  reg  [         S_W-1:0] status_wr_reg;
  reg  [         S_W-1:0] status_next;
  reg                     tracking;
  reg                     fail;
  reg  [  `CNR_RSN_W-1:0] fail_reason;
  reg                     strobe;
  reg                     pass_end;
  reg                     pass_abort;
  reg  [        FREQ_W:0] freq_load_next;
  reg  [        FREQ_W:0] freq_load_wr_reg;
  reg  [`CNR_PHASE_W-1:0] end_fine;
  reg                     end_hold;

  always @(*) begin
    status_next = status_rd;
    fail        = 1'b0;
    fail_reason = `CNR_RSN_CARRIER;
    strobe      = rec22[R_SYM] && !status_rd[S_DEAD];
    pass_end    = rec22[R_END] && !status_rd[S_DEAD];
    pass_abort  = rec22[R_ABORT] && !status_rd[S_DEAD];

    if (rec22[R_END] && status_rd[S_DEAD] && rec22[R_EQIDX+:`CNR_QIDX_W] == status_rd[S_QIDX+:`CNR_QIDX_W]) begin
      status_next[S_DEAD] = 1'b0;
    end
    if (rec22[R_ABORT]) begin
      status_next[S_DEAD] = 1'b0;
    end

    // training can end on the last preamble symbol itself
    tracking = state_pipe[22] == `CNR_BST_TRACKING ||
        (state_pipe[22] == `CNR_BST_TRAINING && trained_pipe[22]);

    if (strobe && rec22[R_PRE]) begin
      status_next[S_FINE+:`CNR_PHASE_W] = fine;
      status_next[S_HOLD]               = hold_pass_pipe[22];
      if (!tracking) begin
        fail        = 1'b1;
        fail_reason = (state_pipe[22] == `CNR_BST_TRAINING) ? `CNR_RSN_TRAINING : `CNR_RSN_TIMING;
      end else if (!lock_pass) begin
        fail = 1'b1;
      end else if (!freq_pass) begin
        fail        = 1'b1;
        fail_reason = `CNR_RSN_FREQUENCY;
      end else if (!amb_pass_pipe[22]) begin
        fail        = 1'b1;
        fail_reason = `CNR_RSN_AMBIGUITY;
      end
    end
    if (fail) begin
      status_next[S_DEAD] = 1'b1;
      strobe              = 1'b0;
    end

    freq_load_next = {1'b0, freq_load_reg[FREQ_W-1:0]};

    if (!freq_used_pipe[22]) begin
      freq_load_next = freq_load_reg;
    end

    // cycles per sample * 2^16 to cycles per symbol * 2^24
    if (strobe && rec22[R_PRE]) begin
      if (fine[15] == fine[14]) begin
        freq_load_next = {1'b1, fine[14:0], 9'd0};
      end else begin
        freq_load_next = {1'b1, fine[15], {(FREQ_W - 1) {!fine[15]}}};
      end
    end

    if (fail) begin
      freq_load_next = {(FREQ_W + 1) {1'b0}};
    end

    // a launch can share its record with the end of the burst before it, which reports the fine
    // frequency and the class test held before the launch clears them
    end_fine = status_next[S_FINE+:`CNR_PHASE_W];
    end_hold = status_next[S_HOLD];

    if (launch_pipe[22]) begin
      status_next                      = {S_W{1'b0}};
      freq_load_next                   = {(FREQ_W + 1) {1'b0}};
      status_next[S_QIDX+:`CNR_QIDX_W] = rec22[R_QIDX+:`CNR_QIDX_W];
    end
  end

  // the record's flags clear with its valid, so that none outlives a one-cycle reset
  always @(posedge clk) begin
    if (!rst_n) begin
      sym_valid        <= 1'b0;
      status_wr_en_reg <= 1'b0;
      sym_strobe       <= 1'b0;
      sym_last         <= 1'b0;
      sym_launch       <= 1'b0;
      sym_abort        <= 1'b0;
      sym_end          <= 1'b0;
    end else begin
      sym_valid        <= rec22[R_VALID];
      status_wr_en_reg <= rec22[R_VALID];
      sym_strobe       <= rec22[R_VALID] && strobe;
      sym_last         <= rec22[R_VALID] && strobe && rec22[R_LAST];
      sym_launch       <= rec22[R_VALID] && rec22[R_LAUNCH];
      sym_abort        <= rec22[R_VALID] && pass_abort;
      sym_end          <= rec22[R_VALID] && (pass_end || fail);
    end
  end

  always @(posedge clk) begin
    status_wr_ctx_reg <= status_ctx_pipe[22];
    status_wr_reg     <= status_next;
    freq_load_wr_reg  <= freq_load_next;
    sym_carrier       <= rec22[R_CAR+:`CNR_CAR_W];
    sym_kind          <= rec22[R_KIND+:`CNR_KIND_W];
    sym_i             <= rec22[R_ZI+:SW];
    sym_q             <= rec22[R_ZQ+:SW];
    sym_qidx          <= rec22[R_QIDX+:`CNR_QIDX_W];
    sym_payload       <= rec22[R_PAY+:`CNR_PAY_W];
    sym_gap           <= rec22[R_GAP];
    sym_end_qidx      <= fail ? status_rd[S_QIDX+:`CNR_QIDX_W] : rec22[R_EQIDX+:`CNR_QIDX_W];
    sym_outcome       <= fail ? `CNR_OUT_MISSED : rec22[R_OUTC+:`CNR_OUT_W];
    sym_reason        <= fail ? fail_reason : rec22[R_RSN+:`CNR_RSN_W];
    sym_tlock         <= fail ? (state_pipe[22] != `CNR_BST_TIMING) : rec22[R_TLOCK];
    sym_clock         <= lock13_pipe[22] && end_hold;
    sym_frozen        <= rec22[R_FROZEN];
    sym_slips         <= slips_pipe[22];
    sym_fine_freq     <= end_fine;
    sym_arrival_lo    <= rec22[R_ARRLO+:`CNR_FRAME_LO_W];
    sym_arrival_frac  <= rec22[R_ARRFR+:`CNR_ARRIVAL_FRAC_W];
  end

  cnr_context_ram #(
      .WIDTH       (FREQ_W + 1),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_freq_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (freq_rd_en),
      .rd_carrier(freq_rd_ctx),
      .rd_data   (freq_load_rd),
      .wr_en     (status_wr_en_reg),
      .wr_carrier(status_wr_ctx_reg),
      .wr_data   (freq_load_wr_reg)
  );

  cnr_context_ram #(
      .WIDTH       (S_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_status_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (status_rd_en),
      .rd_carrier(status_ctx_pipe[21]),
      .rd_data   (status_rd),
      .wr_en     (status_wr_en_reg),
      .wr_carrier(status_wr_ctx_reg),
      .wr_data   (status_wr_reg)
  );

endmodule
