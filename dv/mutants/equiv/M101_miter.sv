`include "cnr_defs.vh"

module M101_miter (
    input wire clk,
    input wire rst_n,

    input wire [ `CNR_PHASE_W-1:0] cfg_capture_limit,
    input wire                     valid,
    input wire [              1:0] ctx,
    input wire                     preamble,
    input wire                     known,
    input wire                     launch,
    input wire [`CNR_SAMPLE_W-1:0] x_i,
    input wire [`CNR_SAMPLE_W-1:0] x_q,
    input wire [ `CNR_PHASE_W-1:0] coarse,
    input wire                     locked,
    input wire [              8:0] lock_n
);

  localparam integer SEGMENT_W = 2 * (`CNR_SAMPLE_W + 4) + 3 + `CNR_SEG_W;
  localparam integer CLASS_W = 2 * (`CNR_SAMPLE_W - 6) + 8 + 2 * (`CNR_SAMPLE_W - 4) + 7;
  localparam integer TERMS_W = 8 * `CNR_SAMPLE_W;

  wire [            6:2] gold_records;
  wire [            7:0] gold_contexts;
  wire [            5:3] gold_preambles;
  wire [            5:3] gold_launches;
  wire [    TERMS_W-1:0] gold_terms3;
  wire [    TERMS_W-1:0] gold_terms4;
  wire [    TERMS_W-1:0] gold_terms5;
  wire [            5:3] gold_blank;
  wire [  SEGMENT_W-1:0] gold_segment_rd;
  wire [4*SEGMENT_W-1:0] gold_segment_held;
  wire [    CLASS_W-1:0] gold_class_rd;
  wire                   gold_class_wr_en;
  wire [            1:0] gold_class_wr_ctx;
  wire                   gold_class_clear;
  wire [    CLASS_W-1:0] gold_class_sums;
  wire [  4*CLASS_W-1:0] gold_class_held;
  wire [            6:2] gate_records;
  wire [            7:0] gate_contexts;
  wire [            5:3] gate_preambles;
  wire [            5:3] gate_launches;
  wire [    TERMS_W-1:0] gate_terms3;
  wire [    TERMS_W-1:0] gate_terms4;
  wire [    TERMS_W-1:0] gate_terms5;
  wire [            5:3] gate_blank;
  wire [  SEGMENT_W-1:0] gate_segment_rd;
  wire [4*SEGMENT_W-1:0] gate_segment_held;
  wire [    CLASS_W-1:0] gate_class_rd;
  wire                   gate_class_wr_en;
  wire [            1:0] gate_class_wr_ctx;
  wire                   gate_class_clear;
  wire [    CLASS_W-1:0] gate_class_sums;
  wire [  4*CLASS_W-1:0] gate_class_held;

  gold_fine gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_capture_limit(cfg_capture_limit),
      .valid            (valid),
      .ctx              (ctx),
      .preamble         (preamble),
      .known            (known),
      .launch           (launch),
      .x_i              (x_i),
      .x_q              (x_q),
      .coarse           (coarse),
      .locked           (locked),
      .lock_n           (lock_n),
      .fine             (),
      .freq_pass        (),
      .lock_pass        (),
      .records          (gold_records),
      .contexts         (gold_contexts),
      .preambles        (gold_preambles),
      .launches         (gold_launches),
      .terms3           (gold_terms3),
      .terms4           (gold_terms4),
      .terms5           (gold_terms5),
      .blank            (gold_blank),
      .segment_rd       (gold_segment_rd),
      .segment_held     (gold_segment_held),
      .class_rd         (gold_class_rd),
      .class_wr_en      (gold_class_wr_en),
      .class_wr_ctx     (gold_class_wr_ctx),
      .class_clear      (gold_class_clear),
      .class_sums       (gold_class_sums),
      .class_held       (gold_class_held)
  );

  gate_fine gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_capture_limit(cfg_capture_limit),
      .valid            (valid),
      .ctx              (ctx),
      .preamble         (preamble),
      .known            (known),
      .launch           (launch),
      .x_i              (x_i),
      .x_q              (x_q),
      .coarse           (coarse),
      .locked           (locked),
      .lock_n           (lock_n),
      .fine             (),
      .freq_pass        (),
      .lock_pass        (),
      .records          (gate_records),
      .contexts         (gate_contexts),
      .preambles        (gate_preambles),
      .launches         (gate_launches),
      .terms3           (gate_terms3),
      .terms4           (gate_terms4),
      .terms5           (gate_terms5),
      .blank            (gate_blank),
      .segment_rd       (gate_segment_rd),
      .segment_held     (gate_segment_held),
      .class_rd         (gate_class_rd),
      .class_wr_en      (gate_class_wr_en),
      .class_wr_ctx     (gate_class_wr_ctx),
      .class_clear      (gate_class_clear),
      .class_sums       (gate_class_sums),
      .class_held       (gate_class_held)
  );

  // the proof starts in reset, later resets are free
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // records as the unit stages them, with their labels and whether their carrier was launched before them
  reg           record_pipe  [2:6];
  reg     [1:0] ctx_pipe     [2:6];
  reg           preamble_pipe[3:6];
  reg           launch_pipe  [3:6];
  reg           used_pipe    [3:6];
  reg     [3:0] launched;
  reg     [3:0] cleared;
  reg     [2:0] age;
  integer       k;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 2; k <= 6; k = k + 1) begin
        record_pipe[k] <= 1'b0;
      end
      launched <= 4'd0;
      cleared  <= 4'd0;
      age      <= 3'd0;
    end else begin
      record_pipe[2] <= valid;
      for (k = 3; k <= 6; k = k + 1) begin
        record_pipe[k] <= record_pipe[k-1];
      end
      if (record_pipe[2] && launch) begin
        launched[ctx_pipe[2]] <= 1'b1;
      end
      if (record_pipe[6] && launch_pipe[6]) begin
        cleared[ctx_pipe[6]] <= 1'b1;
      end
      if (age != 3'd7) begin
        age <= age + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    ctx_pipe[2]      <= ctx;
    ctx_pipe[3]      <= ctx_pipe[2];
    preamble_pipe[3] <= preamble;
    launch_pipe[3]   <= launch;
    used_pipe[3]     <= launched[ctx_pipe[2]];
    for (k = 4; k <= 6; k = k + 1) begin
      ctx_pipe[k]      <= ctx_pipe[k-1];
      preamble_pipe[k] <= preamble_pipe[k-1];
      launch_pipe[k]   <= launch_pipe[k-1];
      used_pipe[k]     <= used_pipe[k-1];
    end
  end

  // input rules: one carrier's records are never adjacent, the labels come only with a record, and a
  // preamble symbol comes only after a launch of its carrier since reset
  always @(*) begin
    if (!started) assume (!rst_n);
    if (started && rst_n && valid && record_pipe[2]) assume (ctx != ctx_pipe[2]);
    if (started && rst_n && (preamble || launch)) assume (record_pipe[2]);
    if (started && rst_n && preamble) assume (launched[ctx_pipe[2]]);
  end

  // a carrier is launched and not yet cleared only while its launch is on its way to the class write
  reg [3:0] pending;

  always @(*) begin
    pending = 4'd0;
    for (k = 3; k <= 6; k = k + 1) begin
      if (record_pipe[k] && launch_pipe[k]) pending[ctx_pipe[k]] = 1'b1;
    end
  end

  // both copies stage the records as the rules give them. Labels without a record and the row's writes
  // without one are left only by a reset, in its first cycles, and no launch is cleared before age 6
  always @(posedge clk) begin
    if (started) begin
      assert (launched == (cleared | pending));
      assert (cleared == 4'd0 || age >= 3'd6);
      assert (launched == 4'd0 || age >= 3'd2);
      assert (gold_class_wr_en == (record_pipe[6] && (preamble_pipe[6] || launch_pipe[6])));
      assert (!gate_class_wr_en || record_pipe[6] || age < 3'd4);
      if (record_pipe[6]) begin
        assert (gold_class_wr_ctx == ctx_pipe[6] && gate_class_wr_ctx == ctx_pipe[6]);
        assert (gold_class_clear == launch_pipe[6] && gate_class_clear == launch_pipe[6]);
      end
      for (k = 2; k <= 6; k = k + 1) begin
        assert (gold_records[k] == record_pipe[k] && gate_records[k] == record_pipe[k]);
        if (record_pipe[k]) assert (age >= k - 1);
        if (k < 6 && record_pipe[k] && record_pipe[k+1]) assert (ctx_pipe[k] != ctx_pipe[k+1]);
        if (k < 6 && record_pipe[k]) begin
          assert (gold_contexts[2*(k-2)+:2] == ctx_pipe[k] && gate_contexts[2*(k-2)+:2] == ctx_pipe[k]);
        end
      end
      for (k = 3; k <= 6; k = k + 1) begin
        if (record_pipe[k] && used_pipe[k]) assert (age >= k);
        if (record_pipe[k] && cleared[ctx_pipe[k]]) assert (used_pipe[k]);
        if (k < 6 && record_pipe[k]) begin
          assert (gold_preambles[k] == preamble_pipe[k] && gate_preambles[k] == preamble_pipe[k]);
          assert (gold_launches[k] == launch_pipe[k] && gate_launches[k] == launch_pipe[k]);
        end
        if (k < 6 && !record_pipe[k]) begin
          assert (!(gold_preambles[k] || gold_launches[k]) || age < 3'd3);
          assert (!(gate_preambles[k] || gate_launches[k]) || age < 3'd3);
        end
      end
    end
  end

  // both copies form the same terms for every record, from the same segment context
  always @(posedge clk) begin
    if (started) begin
      assert (gold_segment_held == gate_segment_held);
      if (record_pipe[2]) assert (gold_segment_rd == gate_segment_rd);
      if (record_pipe[3]) assert (gold_terms3 == gate_terms3);
      if (record_pipe[4]) assert (gold_terms4 == gate_terms4);
      if (record_pipe[5]) assert (gold_terms5 == gate_terms5);
      for (k = 3; k <= 5; k = k + 1) begin
        if (record_pipe[k] && !preamble_pipe[k]) assert (gold_blank[k]);
      end
    end
  end

  // both copies hold the same class word for every carrier whose launch has cleared it. Every record of a
  // launched carrier and every preamble symbol reads the same class word and forms the same sums, which are
  // all that its class depends on
  always @(posedge clk) begin
    if (started) begin
      for (k = 0; k < 4; k = k + 1) begin
        if (cleared[k])
          assert (gold_class_held[k*CLASS_W+:CLASS_W] == gate_class_held[k*CLASS_W+:CLASS_W]);
      end
      if (record_pipe[5] && (used_pipe[5] || preamble_pipe[5]))
        assert (gold_class_rd == gate_class_rd);
      if (record_pipe[6] && (used_pipe[6] || preamble_pipe[6]))
        assert (gold_class_sums == gate_class_sums);
    end
  end

  // the row writes a nonzero word that the original does not to a cleared carrier, the copies differ on
  // another one, and a record of a launched carrier reads a nonzero word
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (gate_class_wr_en && !gold_class_wr_en && cleared[ctx_pipe[6]] &&
             gold_class_held[ctx_pipe[6]*CLASS_W+:CLASS_W] != 0);
      cover (gold_class_held != gate_class_held);
      cover (record_pipe[5] && used_pipe[5] && gold_class_rd != 0);
    end
  end

endmodule
