`include "cnr_defs.vh"

module m100_miter (
    input wire clk,
    input wire rst_n,

    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_trk,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_trk,
    input wire [               15:0] cfg_cr_lock_thr,
    input wire [   `CNR_PHASE_W-1:0] cfg_capture_limit,

    input wire                    tm_valid,
    input wire [  `CNR_CAR_W-1:0] tm_carrier,
    input wire                    tm_launch,
    input wire [`CNR_PHASE_W-1:0] tm_freq,

    input wire                     eqc_preamble,
    input wire                     eqc_known,
    input wire                     eqc_launch,
    input wire [`CNR_SAMPLE_W-1:0] eqc_x_i,
    input wire [`CNR_SAMPLE_W-1:0] eqc_x_q,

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

    // free terms of E and C, which the script puts in place of those of both estimators
    input wire [19:0] free_energy_term,
    input wire [25:0] free_coherent_term
);

  localparam integer NUM_CARRIERS = 4;
  localparam integer CTX_AW = 2;
  localparam integer SW = `CNR_SAMPLE_W;

  `include "cnr_carrier_rec.vh"

  integer k;
  integer c;

  // original carrier unit
  cnr_carrier #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_cr_kp_acq    (cfg_cr_kp_acq),
      .cfg_cr_ki_acq    (cfg_cr_ki_acq),
      .cfg_cr_kp_trk    (cfg_cr_kp_trk),
      .cfg_cr_ki_trk    (cfg_cr_ki_trk),
      .cfg_cr_lock_thr  (cfg_cr_lock_thr),
      .cfg_capture_limit(cfg_capture_limit),
      .tm_valid         (tm_valid),
      .tm_carrier       (tm_carrier),
      .tm_launch        (tm_launch),
      .tm_freq          (tm_freq),
      .rot_cos          (),
      .rot_sin          (),
      .eqc_preamble     (eqc_preamble),
      .eqc_known        (eqc_known),
      .eqc_launch       (eqc_launch),
      .eqc_x_i          (eqc_x_i),
      .eqc_x_q          (eqc_x_q),
      .eqo_valid        (eqo_valid),
      .eqo_carrier      (eqo_carrier),
      .eqo_sym          (eqo_sym),
      .eqo_z_i          (eqo_z_i),
      .eqo_z_q          (eqo_z_q),
      .eqo_decision     (eqo_decision),
      .eqo_kind         (eqo_kind),
      .eqo_known        (eqo_known),
      .eqo_pre_end      (eqo_pre_end),
      .eqo_last         (eqo_last),
      .eqo_state        (eqo_state),
      .eqo_launch       (eqo_launch),
      .eqo_abort        (eqo_abort),
      .eqo_qidx         (eqo_qidx),
      .eqo_mod          (eqo_mod),
      .eqo_payload      (eqo_payload),
      .eqo_gap          (eqo_gap),
      .eqo_end          (eqo_end),
      .eqo_end_qidx     (eqo_end_qidx),
      .eqo_outcome      (eqo_outcome),
      .eqo_reason       (eqo_reason),
      .eqo_tlock        (eqo_tlock),
      .eqo_frozen       (eqo_frozen),
      .eqo_trained      (eqo_trained),
      .eqo_arrival_lo   (eqo_arrival_lo),
      .eqo_arrival_frac (eqo_arrival_frac),
      .sym_valid        (),
      .sym_carrier      (),
      .sym_strobe       (),
      .sym_kind         (),
      .sym_i            (),
      .sym_q            (),
      .sym_last         (),
      .sym_launch       (),
      .sym_abort        (),
      .sym_qidx         (),
      .sym_payload      (),
      .sym_gap          (),
      .sym_end          (),
      .sym_end_qidx     (),
      .sym_outcome      (),
      .sym_reason       (),
      .sym_tlock        (),
      .sym_clock        (),
      .sym_frozen       (),
      .sym_slips        (),
      .sym_fine_freq    (),
      .sym_arrival_lo   (),
      .sym_arrival_frac ()
  );

  // the mutant's estimator, on the inputs of the original's
  cnr_carrier_fine #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CTX_AW      (CTX_AW),
      .LOCK_N_W    (9),
      .OUT_STAGE   (22)
  ) gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_capture_limit(cfg_capture_limit),
      .valid            (gold.u_fine.valid),
      .ctx              (gold.u_fine.ctx),
      .preamble         (gold.u_fine.preamble),
      .known            (gold.u_fine.known),
      .launch           (gold.u_fine.launch),
      .x_i              (gold.u_fine.x_i),
      .x_q              (gold.u_fine.x_q),
      .coarse           (gold.u_fine.coarse),
      .locked           (gold.u_fine.locked),
      .lock_n           (gold.u_fine.lock_n),
      .fine             (),
      .freq_pass        (),
      .lock_pass        ()
  );

  `include "M100_state.vh"

  // the proof starts in reset from equal registers, later resets are free. The rules hold from the
  // third cycle, because at power-up the units upstream may leave their first reset cycle one cycle late
  reg [1:0] cycle_reg = 2'd0;
  wire      started = cycle_reg != 2'd0;
  wire      rules_on = cycle_reg == 2'd2;

  always @(posedge clk) begin
    if (cycle_reg != 2'd2) begin
      cycle_reg <= cycle_reg + 2'd1;
    end
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
      assume (same_start);
    end
  end

  // input rules: a carrier's records at least two cycles apart, and the end of a preamble on a valid
  // record of a carrier launched on an earlier record since reset. The unit's record head, which is the
  // ports' record one and two cycles back and cleared by reset, stands in for a copy of them
  reg                    rst_n_prev_reg = 1'b0;
  reg [NUM_CARRIERS-1:0] launched_reg = {NUM_CARRIERS{1'b0}};
  reg [             9:3] ready_pipe = 7'd0;

  wire                   head_valid = gold.u_fine.valid_pipe[2];
  wire [     CTX_AW-1:0] head_ctx = gold.u_fine.ctx_pipe[2];

  always @(posedge clk) begin
    rst_n_prev_reg <= rst_n;
    if (!rst_n) begin
      launched_reg <= {NUM_CARRIERS{1'b0}};
      ready_pipe   <= 7'd0;
    end else begin
      if (head_valid && eqc_launch) begin
        launched_reg[head_ctx] <= 1'b1;
      end
      ready_pipe <= {ready_pipe[8:3], head_valid && launched_reg[head_ctx]};
    end
  end

  always @(*) begin
    if (rules_on) begin
      if (rst_n && tm_valid && gold.u_fine.valid) begin
        assume (tm_carrier[CTX_AW-1:0] != gold.u_fine.ctx);
      end
      if (eqo_sym && eqo_pre_end) begin
        assume (ready_pipe[9]);
      end
    end
  end

  // carriers whose class context the original has cleared since reset
  reg [NUM_CARRIERS-1:0] clean_reg = {NUM_CARRIERS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      clean_reg <= {NUM_CARRIERS{1'b0}};
    end else if (gold.u_fine.class_wr_en_reg && gold.u_fine.class_clear_reg) begin
      clean_reg[gold.u_fine.class_wr_ctx_reg] <= 1'b1;
    end
  end

  // a launched carrier is clean or has its clear on the way
  reg [NUM_CARRIERS-1:0] clearing;

  always @(*) begin
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
      clearing[c] = gold.u_fine.class_wr_en_reg && gold.u_fine.class_clear_reg &&
          gold.u_fine.class_wr_ctx_reg == c;
      for (k = 3; k <= 5; k = k + 1) begin
        clearing[c] = clearing[c] || (gold.u_fine.valid_pipe[k] && gold.u_fine.launch_pipe[k] &&
            gold.u_fine.ctx_pipe[k] == c);
      end
    end
  end

  // records with the same E and C in both, from stage 6 to the estimate
  wire        same_sums = `M100_SAME(energy_reg) && `M100_SAME(coherent_reg);
  reg  [22:7] same_pipe = {16{1'b1}};

  always @(posedge clk) begin
    same_pipe <= {same_pipe[21:7], same_sums};
  end

  always @(*) begin
    if (started) begin
      // a carrier's records apart in the pipeline, and the class write beside its record
      assert (!(gold.u_fine.valid && gold.u_fine.valid_pipe[2] && gold.u_fine.ctx == gold.u_fine.ctx_pipe[2]));
      for (k = 2; k < 18; k = k + 1) begin
        assert (!(gold.u_fine.valid_pipe[k] && gold.u_fine.valid_pipe[k+1] &&
            gold.u_fine.ctx_pipe[k] == gold.u_fine.ctx_pipe[k+1]));
      end
      assert (gold.u_fine.class_wr_ctx_reg == gold.u_fine.ctx_pipe[6]);
      assert (gold.u_fine.class_clear_reg == gold.u_fine.launch_pipe[6]);
      assert (!gold.u_fine.class_wr_en_reg || gold.u_fine.valid_pipe[6]);
      for (k = 3; k <= 9; k = k + 1) begin
        assert (!ready_pipe[k] || gold.u_fine.valid_pipe[k]);
      end

      // the mutant's write enable differs only in the cycle after a reset
      assert (!rst_n_prev_reg || `M100_SAME(class_wr_en_reg));
      assert (`M100_SAME(class_clear_reg) && `M100_SAME(class_wr_ctx_reg));

      // class contexts and reads
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        assert (!launched_reg[c] || clean_reg[c] || clearing[c]);
        assert (!clean_reg[c] || gold_word[c] == gate_word[c]);
      end
      assert (!ready_pipe[5] || clean_reg[gold.u_fine.ctx_pipe[5]]);
      assert (!(gold.u_fine.valid_pipe[5] && clean_reg[gold.u_fine.ctx_pipe[5]]) ||
          `M100_SAME(class_rd));
      assert (!(gold.u_fine.class_wr_en_reg && !gold.u_fine.class_clear_reg &&
          clean_reg[gold.u_fine.class_wr_ctx_reg]) || same_sums);

      // from the read to the estimate
      assert (!ready_pipe[6] || same_sums);
      for (k = 7; k <= 9; k = k + 1) begin
        assert (!ready_pipe[k] || same_pipe[k]);
      end
      assert (rules_on || (&same_pipe && same_sums));
      for (k = 10; k <= 21; k = k + 1) begin
        assert (!(gold.record_pipe[k][R_SYM] && gold.record_pipe[k][R_PRE]) || same_pipe[k]);
      end
    end
  end

  // the mutant's extra word and an estimate read beside it are reachable under the rules, the estimate
  // on a record that came in when the rules held
  reg [4:0] age_reg = 5'd0;
  reg       word_differs;

  always @(posedge clk) begin
    if (age_reg != 5'd24) begin
      age_reg <= age_reg + 5'd1;
    end
  end

  always @(*) begin
    word_differs = 1'b0;
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
      word_differs = word_differs || gold_word[c] != gate_word[c];
    end
    if (rules_on) begin
      cover (word_differs);
      cover (age_reg == 5'd24 && word_differs && gold.u_status.rec22[R_VALID] && gold.u_status.strobe &&
          gold.u_status.rec22[R_PRE]);
    end
  end

  // sums of the record whose estimate the status stage can read
  always @(*) begin
    if (started && gold.u_status.rec22[R_SYM] && gold.u_status.rec22[R_PRE]) begin
      assert (same_pipe[22]);
    end
  end

endmodule

config m100_config;
  design work.m100_miter;
  default liblist gold;
  instance m100_miter.gate liblist gate;
endconfig
