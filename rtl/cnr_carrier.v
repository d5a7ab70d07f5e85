`include "cnr_defs.vh"

module cnr_carrier #(
    parameter integer NUM_CARRIERS = 32
) (
    input wire clk,
    input wire rst_n,

    // registers
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_trk,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_trk,
    input wire [               15:0] cfg_cr_lock_thr,
    input wire [   `CNR_PHASE_W-1:0] cfg_capture_limit,

    // timing record head
    input wire                    tm_valid,
    // the context index takes the low bits, the slot index never exceeds the carrier count
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `CNR_CAR_W-1:0] tm_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    tm_launch,
    input wire [`CNR_PHASE_W-1:0] tm_freq,

    // rotation to the equalizer
    output reg [`CNR_SAMPLE_W-1:0] rot_cos,
    output reg [`CNR_SAMPLE_W-1:0] rot_sin,

    // centre sample of the equalizer's symbol before the rotation, seven cycles ahead of its record
    input wire                     eqc_preamble,
    input wire                     eqc_known,
    input wire                     eqc_launch,
    input wire [`CNR_SAMPLE_W-1:0] eqc_x_i,
    input wire [`CNR_SAMPLE_W-1:0] eqc_x_q,

    // equalized record
    input wire                           eqo_valid,
    input wire [         `CNR_CAR_W-1:0] eqo_carrier,
    input wire                           eqo_sym,
    input wire [      `CNR_SAMPLE_W-1:0] eqo_z_i,
    input wire [      `CNR_SAMPLE_W-1:0] eqo_z_q,
    input wire [                    2:0] eqo_decision,
    input wire [        `CNR_KIND_W-1:0] eqo_kind,
    input wire                           eqo_known,
    input wire                           eqo_pre_end,
    input wire                           eqo_last,
    input wire [         `CNR_BST_W-1:0] eqo_state,
    input wire                           eqo_launch,
    input wire                           eqo_abort,
    input wire [        `CNR_QIDX_W-1:0] eqo_qidx,
    input wire [         `CNR_MOD_W-1:0] eqo_mod,
    input wire [         `CNR_PAY_W-1:0] eqo_payload,
    input wire                           eqo_gap,
    input wire                           eqo_end,
    input wire [        `CNR_QIDX_W-1:0] eqo_end_qidx,
    input wire [         `CNR_OUT_W-1:0] eqo_outcome,
    input wire [         `CNR_RSN_W-1:0] eqo_reason,
    input wire                           eqo_tlock,
    input wire                           eqo_frozen,
    input wire                           eqo_trained,
    input wire [    `CNR_FRAME_LO_W-1:0] eqo_arrival_lo,
    input wire [`CNR_ARRIVAL_FRAC_W-1:0] eqo_arrival_frac,

    // symbol record to the output unit
    output wire                           sym_valid,
    output wire [         `CNR_CAR_W-1:0] sym_carrier,
    output wire                           sym_strobe,
    output wire [        `CNR_KIND_W-1:0] sym_kind,
    output wire [      `CNR_SAMPLE_W-1:0] sym_i,
    output wire [      `CNR_SAMPLE_W-1:0] sym_q,
    output wire                           sym_last,
    output wire                           sym_launch,
    output wire                           sym_abort,
    output wire [        `CNR_QIDX_W-1:0] sym_qidx,
    output wire [         `CNR_PAY_W-1:0] sym_payload,
    output wire                           sym_gap,
    output wire                           sym_end,
    output wire [        `CNR_QIDX_W-1:0] sym_end_qidx,
    output wire [         `CNR_OUT_W-1:0] sym_outcome,
    output wire [         `CNR_RSN_W-1:0] sym_reason,
    output wire                           sym_tlock,
    output wire                           sym_clock,
    output wire                           sym_frozen,
    output wire [        `CNR_SLIP_W-1:0] sym_slips,
    output wire [       `CNR_PHASE_W-1:0] sym_fine_freq,
    output wire [    `CNR_FRAME_LO_W-1:0] sym_arrival_lo,
    output wire [`CNR_ARRIVAL_FRAC_W-1:0] sym_arrival_frac
);

  localparam integer CTX_AW = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer THETA_W = 24;
  localparam integer FREQ_W = 24;
  localparam integer LOCK_N_W = 9;
  localparam integer AMB_W = 24;
  localparam integer PIL_W = 18;
  localparam integer ERR_W = 17;

  // pipeline stages, cycles after the timing record
  localparam integer THETA_READ_STAGE = 0;
  localparam integer IN_STAGE = 9;
  localparam integer LOOP_READ_STAGE = IN_STAGE - 1;
  localparam integer LOOP_WRITE_STAGE = 14;
  localparam integer FINE_STAGE = 22;
  localparam integer HOLD_STAGE = FINE_STAGE - 3;
  localparam integer STATUS_READ_STAGE = FINE_STAGE - 1;
  localparam integer STATUS_WRITE_STAGE = FINE_STAGE + 1;
  localparam integer FREQ_READ_STAGE = 11;
  localparam integer OUT_STAGE = FINE_STAGE + 1;

  generate
    if (LOOP_WRITE_STAGE - THETA_READ_STAGE > `CNR_LOOP_SPAN ||
        LOOP_WRITE_STAGE - LOOP_READ_STAGE > `CNR_LOOP_SPAN ||
        STATUS_WRITE_STAGE - STATUS_READ_STAGE > `CNR_LOOP_SPAN ||
        STATUS_WRITE_STAGE - FREQ_READ_STAGE > `CNR_LOOP_SPAN) begin : g_bad_loop
      cnr_elab_error_carrier_loop_span u_error ();
    end
  endgenerate

  // loop context beside the phase
  `include "cnr_carrier_ctx.vh"

  integer                    k;

  // head of the record
  reg                        head_valid_pipe [       1:OUT_STAGE-1];
  reg     [      CTX_AW-1:0] head_ctx_pipe   [1:LOOP_WRITE_STAGE-1];
  reg                        head_launch_pipe[1:LOOP_WRITE_STAGE-1];
  reg     [`CNR_PHASE_W-1:0] head_freq_pipe  [1:LOOP_WRITE_STAGE-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 1; k < OUT_STAGE; k = k + 1) begin
        head_valid_pipe[k] <= 1'b0;
      end
    end else begin
      head_valid_pipe[1] <= tm_valid;
      for (k = 2; k < OUT_STAGE; k = k + 1) begin
        head_valid_pipe[k] <= head_valid_pipe[k-1];
      end
    end
  end

  always @(posedge clk) begin
    head_ctx_pipe[1]    <= tm_carrier[CTX_AW-1:0];
    head_launch_pipe[1] <= tm_launch;
    head_freq_pipe[1]   <= tm_freq;
    for (k = 2; k < LOOP_WRITE_STAGE; k = k + 1) begin
      head_ctx_pipe[k]    <= head_ctx_pipe[k-1];
      head_launch_pipe[k] <= head_launch_pipe[k-1];
      head_freq_pipe[k]   <= head_freq_pipe[k-1];
    end
  end

  // phase and rotation
  wire [THETA_W-1:0] theta_rd;
  reg  [THETA_W-1:0] theta_pipe[1:12];
  wire [     SW-1:0] table_cos;
  wire [     SW-1:0] table_sin;

  cnr_carrier_sincos u_sincos (
      .clk    (clk),
      .phase  (theta_rd[THETA_W-1-:12]),
      .cos_out(table_cos),
      .sin_out(table_sin)
  );

  always @(posedge clk) begin
    rot_cos       <= table_cos;
    rot_sin       <= table_sin;
    theta_pipe[2] <= theta_rd;
    for (k = 3; k <= 12; k = k + 1) begin
      theta_pipe[k] <= theta_pipe[k-1];
    end
  end

  // stages 9 and 10: detector, pilot and preamble sums, sectors
  wire        [  M_W-1:0] loop_rd;
  wire        [  M_W-1:0] loop10;
  wire        [PIL_W-1:0] block_re;
  wire        [PIL_W-1:0] block_im;
  wire        [AMB_W-1:0] amb_re;
  wire        [AMB_W-1:0] amb_im;
  wire signed [ERR_W-1:0] err;
  wire        [      2:0] block_position;
  wire        [      2:0] amb_position;

  cnr_carrier_detect #(
      .FREQ_W  (FREQ_W),
      .LOCK_N_W(LOCK_N_W),
      .AMB_W   (AMB_W),
      .PIL_W   (PIL_W),
      .ERR_W   (ERR_W),
      .LOOP_W  (M_W)
  ) u_detect (
      .clk           (clk),
      .z_i           (eqo_z_i),
      .z_q           (eqo_z_q),
      .decision      (eqo_decision),
      .known         (eqo_known),
      .loop_rd       (loop_rd),
      .loop_state    (loop10),
      .block_re      (block_re),
      .block_im      (block_im),
      .amb_re        (amb_re),
      .amb_im        (amb_im),
      .err           (err),
      .block_position(block_position),
      .amb_position  (amb_position)
  );

  // record beside the loop
  `include "cnr_carrier_rec.vh"

  reg [R_W-1:0] record;
  reg [R_W-1:0] record_pipe[10:OUT_STAGE-1];

  always @(*) begin
    record                               = {R_W{1'b0}};
    record[R_VALID]                      = eqo_valid;
    record[R_CAR+:`CNR_CAR_W]            = eqo_carrier;
    record[R_SYM]                        = eqo_sym;
    record[R_ZI+:SW]                     = eqo_z_i;
    record[R_ZQ+:SW]                     = eqo_z_q;
    record[R_KIND+:`CNR_KIND_W]          = eqo_kind;
    record[R_KNOWN]                      = eqo_known;
    record[R_PRE]                        = eqo_pre_end;
    record[R_LAST]                       = eqo_last;
    record[R_LAUNCH]                     = eqo_launch;
    record[R_ABORT]                      = eqo_abort;
    record[R_QIDX+:`CNR_QIDX_W]          = eqo_qidx;
    record[R_MOD+:`CNR_MOD_W]            = eqo_mod;
    record[R_PAY+:`CNR_PAY_W]            = eqo_payload;
    record[R_GAP]                        = eqo_gap;
    record[R_END]                        = eqo_end;
    record[R_EQIDX+:`CNR_QIDX_W]         = eqo_end_qidx;
    record[R_OUTC+:`CNR_OUT_W]           = eqo_outcome;
    record[R_RSN+:`CNR_RSN_W]            = eqo_reason;
    record[R_TLOCK]                      = eqo_tlock;
    record[R_FROZEN]                     = eqo_frozen;
    record[R_ARRLO+:`CNR_FRAME_LO_W]     = eqo_arrival_lo;
    record[R_ARRFR+:`CNR_ARRIVAL_FRAC_W] = eqo_arrival_frac;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 10; k < OUT_STAGE; k = k + 1) begin
        record_pipe[k][R_VALID] <= 1'b0;
      end
    end else begin
      record_pipe[10][R_VALID] <= record[R_VALID];
      for (k = 11; k < OUT_STAGE; k = k + 1) begin
        record_pipe[k][R_VALID] <= record_pipe[k-1][R_VALID];
      end
    end
  end

  always @(posedge clk) begin
    record_pipe[10][R_W-1:1] <= record[R_W-1:1];
    for (k = 11; k < OUT_STAGE; k = k + 1) begin
      record_pipe[k][R_W-1:1] <= record_pipe[k-1][R_W-1:1];
    end
  end

  // stages 11 to 13: loop filter, slips, lock and ambiguity sum
  wire [FREQ_W:0] freq_load_rd;
  wire [M_W-1:0] loop_next;
  wire [THETA_W-1:0] theta_next;
  wire [`CNR_SLIP_W-1:0] slips_next;
  wire [2:0] amb_position13;
  wire freq_used;
  wire lock_flag;

  cnr_carrier_loop #(
      .THETA_W (THETA_W),
      .FREQ_W  (FREQ_W),
      .LOCK_N_W(LOCK_N_W),
      .AMB_W   (AMB_W),
      .PIL_W   (PIL_W),
      .ERR_W   (ERR_W),
      .LOOP_W  (M_W)
  ) u_loop (
      .clk            (clk),
      .cfg_cr_kp_acq  (cfg_cr_kp_acq),
      .cfg_cr_ki_acq  (cfg_cr_ki_acq),
      .cfg_cr_kp_trk  (cfg_cr_kp_trk),
      .cfg_cr_ki_trk  (cfg_cr_ki_trk),
      .cfg_cr_lock_thr(cfg_cr_lock_thr),
      .loop_state     (loop10),
      .block_re       (block_re),
      .block_im       (block_im),
      .amb_re         (amb_re),
      .amb_im         (amb_im),
      .err            (err),
      .block_position (block_position),
      .amb_position   (amb_position),
      .sym11          (record_pipe[11][R_SYM]),
      .kind11         (record_pipe[11][R_KIND+:`CNR_KIND_W]),
      .sym12          (record_pipe[12][R_SYM]),
      .theta          (theta_pipe[12]),
      .freq_load_rd   (freq_load_rd),
      .sym13          (record_pipe[13][R_SYM]),
      .kind13         (record_pipe[13][R_KIND+:`CNR_KIND_W]),
      .mod13          (record_pipe[13][R_MOD+:`CNR_MOD_W]),
      .launch         (record_pipe[13][R_LAUNCH]),
      .coarse_valid   (head_launch_pipe[13]),
      .coarse         (head_freq_pipe[13]),
      .loop_next      (loop_next),
      .theta_next     (theta_next),
      .slips_next     (slips_next),
      .amb_position13 (amb_position13),
      .freq_used      (freq_used),
      .lock_flag      (lock_flag)
  );

  reg               loop_wr_en_reg;
  reg [ CTX_AW-1:0] loop_wr_ctx_reg;
  reg [    M_W-1:0] loop_wr_reg;
  reg [THETA_W-1:0] theta_wr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_wr_en_reg <= 1'b0;
    end else begin
      loop_wr_en_reg <= head_valid_pipe[13] &&
          (record_pipe[13][R_SYM] || record_pipe[13][R_LAUNCH] || head_launch_pipe[13]);
    end
  end

  always @(posedge clk) begin
    loop_wr_ctx_reg <= head_ctx_pipe[13];
    loop_wr_reg <= loop_next;
    theta_wr_reg <= theta_next;
  end

  cnr_context_ram #(
      .WIDTH       (THETA_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_theta_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (tm_valid),
      .rd_carrier(tm_carrier[CTX_AW-1:0]),
      .rd_data   (theta_rd),
      .wr_en     (loop_wr_en_reg),
      .wr_carrier(loop_wr_ctx_reg),
      .wr_data   (theta_wr_reg)
  );

  cnr_context_ram #(
      .WIDTH       (M_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_loop_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (head_valid_pipe[LOOP_READ_STAGE]),
      .rd_carrier(head_ctx_pipe[LOOP_READ_STAGE]),
      .rd_data   (loop_rd),
      .wr_en     (loop_wr_en_reg),
      .wr_carrier(loop_wr_ctx_reg),
      .wr_data   (loop_wr_reg)
  );

  // stages 1 to 22: fine frequency and capture range
  wire [`CNR_PHASE_W-1:0] fine;
  wire freq_pass;
  wire lock_pass;
  wire [`CNR_SEG_W-1:0] segment_hold;
  wire [`CNR_CLASS_W-1:0] class_hold;

  cnr_carrier_fine #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CTX_AW      (CTX_AW),
      .LOCK_N_W    (LOCK_N_W),
      .OUT_STAGE   (FINE_STAGE)
  ) u_fine (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_capture_limit(cfg_capture_limit),
      .valid            (head_valid_pipe[1]),
      .ctx              (head_ctx_pipe[1]),
      .preamble         (eqc_preamble),
      .known            (eqc_known),
      .launch           (eqc_launch),
      .x_i              (eqc_x_i),
      .x_q              (eqc_x_q),
      .coarse           (loop_wr_reg[M_COARSE+:`CNR_PHASE_W]),
      .locked           (loop_wr_reg[M_GEAR]),
      .lock_n           (loop_wr_reg[M_NLOCK+:LOCK_N_W]),
      .segment_hold     (segment_hold),
      .class_hold       (class_hold),
      .fine             (fine),
      .freq_pass        (freq_pass),
      .lock_pass        (lock_pass)
  );

  // stages 13 to 23: end-of-preamble decision, status and symbol record
  cnr_carrier_status #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CTX_AW      (CTX_AW),
      .FREQ_W      (FREQ_W),
      .REC_W       (R_W)
  ) u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .state           (eqo_state),
      .trained14       (eqo_trained),
      .freq_rd_en      (head_valid_pipe[FREQ_READ_STAGE]),
      .freq_rd_ctx     (head_ctx_pipe[FREQ_READ_STAGE]),
      .freq_load_rd    (freq_load_rd),
      .ctx13           (head_ctx_pipe[13]),
      .launch13        (record_pipe[13][R_LAUNCH]),
      .freq_used13     (freq_used),
      .locked13        (lock_flag),
      .slips13         (slips_next),
      .amb_position13  (amb_position13),
      .segment19       (segment_hold),
      .class19         (class_hold),
      .mod19           (record_pipe[HOLD_STAGE][R_MOD+:`CNR_MOD_W]),
      .status_rd_en    (head_valid_pipe[STATUS_READ_STAGE]),
      .fine            (fine),
      .freq_pass       (freq_pass),
      .lock_pass       (lock_pass),
      .rec22           (record_pipe[OUT_STAGE-1]),
      .sym_valid       (sym_valid),
      .sym_carrier     (sym_carrier),
      .sym_strobe      (sym_strobe),
      .sym_kind        (sym_kind),
      .sym_i           (sym_i),
      .sym_q           (sym_q),
      .sym_last        (sym_last),
      .sym_launch      (sym_launch),
      .sym_abort       (sym_abort),
      .sym_qidx        (sym_qidx),
      .sym_payload     (sym_payload),
      .sym_gap         (sym_gap),
      .sym_end         (sym_end),
      .sym_end_qidx    (sym_end_qidx),
      .sym_outcome     (sym_outcome),
      .sym_reason      (sym_reason),
      .sym_tlock       (sym_tlock),
      .sym_clock       (sym_clock),
      .sym_frozen      (sym_frozen),
      .sym_slips       (sym_slips),
      .sym_fine_freq   (sym_fine_freq),
      .sym_arrival_lo  (sym_arrival_lo),
      .sym_arrival_frac(sym_arrival_frac)
  );

endmodule
