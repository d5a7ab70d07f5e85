`include "cnr_defs.vh"

module cnr_acq_track #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer NUM_SEG = 16,
    parameter integer C_W = 13,
    parameter integer S_W = 29,
    parameter integer E_W = 26,
    parameter integer T_W = 29,
    parameter integer LATENCY = 13
) (
    input wire clk,
    input wire rst_n,

    // stage 3, record and its search tag
    input wire                   in_valid,
    input wire [ `CNR_CAR_W-1:0] in_carrier,
    input wire                   in_sample_valid,
    input wire                   srch_valid,
    input wire                   srch_active,
    input wire                   srch_first,
    input wire                   srch_last,
    input wire [ `CNR_SEG_W-1:0] srch_segments,
    input wire [`CNR_QIDX_W-1:0] srch_qidx,
    input wire [`CNR_CAND_W-1:0] srch_index,

    // stage 4
    output wire [`CNR_SEG_W-1:0] seg_tag,
    output wire [`CNR_SEG_W-1:0] seg_hold,
    input wire [2*C_W*NUM_SEG-1:0] corr,

    // stage LATENCY
    input wire [S_W-1:0] power_tag,
    input wire [S_W-1:0] power_hold,
    input wire [S_W-1:0] power_prior,
    input wire [E_W-1:0] energy,
    input wire [T_W-1:0] thresh,
    input wire           pass,

    // window end, stage LATENCY + 1
    output reg                      end_valid,
    output reg  [   `CNR_CAR_W-1:0] end_carrier,
    output reg  [  `CNR_QIDX_W-1:0] end_qidx,
    output reg  [   `CNR_SEG_W-1:0] end_segments,
    output reg                      end_found,
    output reg  [  `CNR_CAND_W-1:0] end_index,
    output reg  [          S_W-1:0] end_peak,
    output reg  [          T_W-1:0] end_thresh,
    output reg  [          S_W-1:0] end_runner,
    output reg  [          E_W-1:0] end_energy,
    output reg  [          S_W-1:0] end_before,
    output reg  [          S_W-1:0] end_after,
    output wire [2*C_W*NUM_SEG-1:0] end_corr
);

  localparam integer CAR_W = $clog2(NUM_CARRIERS);
  localparam integer CORR_W = 2 * C_W * NUM_SEG;
  localparam integer CTRL_W = 1 + `CNR_SEG_W + `CNR_QIDX_W;
  localparam integer DELAY = LATENCY - 4;

  // control bundle fields
  localparam integer B_CARRIER = 0;
  localparam integer B_ACTIVE = B_CARRIER + `CNR_CAR_W;
  localparam integer B_FIRST = B_ACTIVE + 1;
  localparam integer B_CLOSE = B_FIRST + 1;
  localparam integer B_SLOT = B_CLOSE + 1;
  localparam integer B_INDEX = B_SLOT + 1;
  localparam integer B_SEG_HOLD = B_INDEX + `CNR_CAND_W;
  localparam integer B_QIDX_HOLD = B_SEG_HOLD + `CNR_SEG_W;
  localparam integer BUNDLE_W = B_QIDX_HOLD + `CNR_QIDX_W;

  // window statistics fields
  localparam integer W_INDEX = 0;
  localparam integer W_PEAK = W_INDEX + `CNR_CAND_W;
  localparam integer W_PASS = W_PEAK + S_W;
  localparam integer W_THRESH = W_PASS + 1;
  localparam integer W_ENERGY = W_THRESH + T_W;
  localparam integer W_BEFORE = W_ENERGY + E_W;
  localparam integer W_AFTER = W_BEFORE + S_W;
  localparam integer W_AFTER_OK = W_AFTER + S_W;
  localparam integer W_RUNNER = W_AFTER_OK + 1;
  localparam integer W_OLDER = W_RUNNER + S_W;
  localparam integer W_LAST1 = W_OLDER + S_W;
  localparam integer W_LAST2 = W_LAST1 + S_W;
  localparam integer STATS_W = W_LAST2 + S_W;

  generate
    if (LATENCY - 3 > `CNR_LOOP_SPAN || NUM_CARRIERS < `CNR_LOOP_SPAN) begin : g_bad_span
      cnr_elab_error_acq_loop_span u_error ();
    end
  endgenerate

  // stage 4
  reg                       valid4_reg;
  reg                       sample_valid4_reg;
  reg                       active4_reg;
  reg                       first4_reg;
  reg                       last4_reg;
  reg  [    `CNR_CAR_W-1:0] carrier4_reg;
  reg  [    `CNR_SEG_W-1:0] segments4_reg;
  reg  [   `CNR_QIDX_W-1:0] qidx4_reg;
  reg  [   `CNR_CAND_W-1:0] index4_reg;
  wire [        CTRL_W-1:0] ctrl;
  wire [        CTRL_W-1:0] ctrl_next;
  wire                      ctrl_pending;
  wire [    `CNR_SEG_W-1:0] ctrl_seg;
  wire [   `CNR_QIDX_W-1:0] ctrl_qidx;
  wire                      slot;
  wire                      close4;
  wire                      open_last;
  wire [      BUNDLE_W-1:0] bundle4;

  // delay to the statistics stage
  reg  [         DELAY-1:0] valid_pipe_reg;
  reg  [BUNDLE_W*DELAY-1:0] bundle_pipe_reg;
  wire                      read_valid;
  wire [         CAR_W-1:0] read_carrier;
  wire                      update_valid;
  wire [      BUNDLE_W-1:0] update_bundle;

  // stage LATENCY
  wire [       STATS_W-1:0] stats;
  reg  [       STATS_W-1:0] stats_next;
  wire                      update_active;
  wire                      update_first;
  wire                      update_close;
  wire                      update_slot;
  wire [   `CNR_CAND_W-1:0] update_index;
  wire [    `CNR_CAR_W-1:0] update_carrier;
  wire [   `CNR_CAND_W-1:0] peak_index;
  wire [           S_W-1:0] peak_power;
  wire                      peak_pass;
  wire [           S_W-1:0] last1;
  wire [           S_W-1:0] last2;
  wire [           S_W-1:0] older;
  wire [           S_W-1:0] runner;
  wire                      better;
  wire                      far;
  wire                      adjacent;
  wire [           S_W-1:0] after_final;
  wire                      flip;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid4_reg  <= 1'b0;
      active4_reg <= 1'b0;
    end else begin
      valid4_reg  <= in_valid;
      active4_reg <= srch_valid && srch_active;
    end
  end

  always @(posedge clk) begin
    sample_valid4_reg <= in_sample_valid;
    first4_reg        <= srch_first;
    last4_reg         <= srch_last;
    carrier4_reg      <= in_carrier;
    segments4_reg     <= srch_segments;
    qidx4_reg         <= srch_qidx;
    index4_reg        <= srch_index;
  end

  // pending trailing neighbour, segments and queue index of the window that waits for it
  cnr_context_ram #(
      .WIDTH       (CTRL_W),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier[CAR_W-1:0]),
      .rd_data   (ctrl),
      .wr_en     (valid4_reg),
      .wr_carrier(carrier4_reg[CAR_W-1:0]),
      .wr_data   (ctrl_next)
  );

  assign {ctrl_qidx, ctrl_seg, ctrl_pending} = ctrl;
  assign close4 = valid4_reg && sample_valid4_reg && ctrl_pending;
  assign open_last = active4_reg && last4_reg;
  assign ctrl_next = {
    open_last ? qidx4_reg : ctrl_qidx,
    open_last ? segments4_reg : ctrl_seg,
    open_last || (ctrl_pending && !close4)
  };

  assign seg_tag = segments4_reg;
  assign seg_hold = ctrl_seg;

  // the peak's segment correlations sit in slot "slot", a new candidate goes to the other one
  cnr_context_ram #(
      .WIDTH       (1),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_slot (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier[CAR_W-1:0]),
      .rd_data   (slot),
      .wr_en     (flip),
      .wr_carrier(update_carrier[CAR_W-1:0]),
      .wr_data   (!update_slot)
  );

  cnr_context_ram #(
      .WIDTH       (CORR_W),
      .NUM_CARRIERS(2 * NUM_CARRIERS)
  ) u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (update_close),
      .rd_carrier({update_carrier[CAR_W-1:0], update_slot}),
      .rd_data   (end_corr),
      .wr_en     (active4_reg),
      .wr_carrier({carrier4_reg[CAR_W-1:0], !slot}),
      .wr_data   (corr)
  );

  assign bundle4 = {
    ctrl_qidx, ctrl_seg, index4_reg, slot, close4, first4_reg, active4_reg, carrier4_reg
  };

  always @(posedge clk) begin : p_valid_pipe
    integer d;
    if (!rst_n) begin
      valid_pipe_reg <= {DELAY{1'b0}};
    end else begin
      valid_pipe_reg[0] <= active4_reg || close4;
      for (d = 1; d < DELAY; d = d + 1) begin
        valid_pipe_reg[d] <= valid_pipe_reg[d-1];
      end
    end
  end

  always @(posedge clk) begin : p_bundle_pipe
    integer d;
    bundle_pipe_reg[0+:BUNDLE_W] <= bundle4;
    for (d = 1; d < DELAY; d = d + 1) begin
      bundle_pipe_reg[d*BUNDLE_W+:BUNDLE_W] <= bundle_pipe_reg[(d-1)*BUNDLE_W+:BUNDLE_W];
    end
  end

  assign read_valid = valid_pipe_reg[DELAY-2];
  assign read_carrier = bundle_pipe_reg[(DELAY-2)*BUNDLE_W+B_CARRIER+:CAR_W];
  assign update_valid = valid_pipe_reg[DELAY-1];
  assign update_bundle = bundle_pipe_reg[(DELAY-1)*BUNDLE_W+:BUNDLE_W];

  // window statistics
  cnr_context_ram #(
      .WIDTH       (STATS_W),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (read_valid),
      .rd_carrier(read_carrier),
      .rd_data   (stats),
      .wr_en     (update_active),
      .wr_carrier(update_carrier[CAR_W-1:0]),
      .wr_data   (stats_next)
  );

  assign update_carrier = update_bundle[B_CARRIER+:`CNR_CAR_W];
  assign update_active = update_valid && update_bundle[B_ACTIVE];
  assign update_first = update_bundle[B_FIRST];
  assign update_close = update_valid && update_bundle[B_CLOSE];
  assign update_slot = update_bundle[B_SLOT];
  assign update_index = update_bundle[B_INDEX+:`CNR_CAND_W];

  assign peak_index = stats[W_INDEX+:`CNR_CAND_W];
  assign peak_power = stats[W_PEAK+:S_W];
  assign peak_pass = stats[W_PASS];
  assign last1 = stats[W_LAST1+:S_W];
  assign last2 = stats[W_LAST2+:S_W];
  assign older = stats[W_OLDER+:S_W];
  assign runner = stats[W_RUNNER+:S_W];

  // a passing candidate beats any failing one, ties keep the earlier candidate
  assign better = (pass && !peak_pass) || ((pass == peak_pass) && (power_tag > peak_power));
  assign far = {1'b0, update_index} > {1'b0, peak_index} + 8'd2;
  assign adjacent = update_index == peak_index + 1'b1;
  assign flip = update_active && (update_first || better);

  always @(*) begin
    stats_next = stats;
    stats_next[W_OLDER+:S_W] = (last2 > older) ? last2 : older;
    stats_next[W_LAST2+:S_W] = last1;
    stats_next[W_LAST1+:S_W] = power_tag;
    if (update_first || better) begin
      stats_next[W_INDEX+:`CNR_CAND_W] = update_index;
      stats_next[W_PEAK+:S_W] = power_tag;
      stats_next[W_PASS] = pass;
      stats_next[W_THRESH+:T_W] = thresh;
      stats_next[W_ENERGY+:E_W] = energy;
      // the first candidate's neighbour before the window is the previous sample at this window's length
      stats_next[W_BEFORE+:S_W] = update_first ? power_prior : last1;
      stats_next[W_AFTER_OK] = 1'b0;
      stats_next[W_RUNNER+:S_W] = older;
    end else begin
      if (far && (power_tag > runner)) begin
        stats_next[W_RUNNER+:S_W] = power_tag;
      end
      if (adjacent) begin
        stats_next[W_AFTER+:S_W] = power_tag;
        stats_next[W_AFTER_OK]   = 1'b1;
      end
    end
    if (update_first) begin
      stats_next[W_OLDER+:S_W]  = {S_W{1'b0}};
      stats_next[W_LAST2+:S_W]  = {S_W{1'b0}};
      stats_next[W_RUNNER+:S_W] = {S_W{1'b0}};
    end
  end

  // window end, the neighbour after the last candidate is this visit's power at the held length
  assign after_final = stats[W_AFTER_OK] ? stats[W_AFTER+:S_W] : power_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
    end else begin
      end_valid <= update_close;
    end
  end

  always @(posedge clk) begin
    end_carrier  <= update_carrier;
    end_qidx     <= update_bundle[B_QIDX_HOLD+:`CNR_QIDX_W];
    end_segments <= update_bundle[B_SEG_HOLD+:`CNR_SEG_W];
    end_found    <= peak_pass;
    end_index    <= peak_index;
    end_peak     <= peak_power;
    end_thresh   <= stats[W_THRESH+:T_W];
    end_runner   <= runner;
    end_energy   <= stats[W_ENERGY+:E_W];
    end_before   <= stats[W_BEFORE+:S_W];
    end_after    <= after_final;
  end

endmodule
