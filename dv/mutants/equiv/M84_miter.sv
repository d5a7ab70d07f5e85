`include "cnr_defs.vh"

module M84_miter (
    input wire clk,
    input wire rst_n,

    input wire [`CNR_PHASE_W-1:0] cfg_capture_limit,
    input wire                    valid,
    input wire [             1:0] ctx,
    input wire                    preamble,
    input wire                    known,
    input wire                    launch,
    input wire [`CNR_SAMPLE_W-1:0] x_i,
    input wire [`CNR_SAMPLE_W-1:0] x_q,
    input wire [`CNR_PHASE_W-1:0] coarse,
    input wire                    locked,
    input wire [             8:0] lock_n
);

  localparam integer WIDTH = 2 * (`CNR_SAMPLE_W + 4) + 3 + `CNR_SEG_W;

  wire             gold_record2;
  wire [WIDTH-1:0] gold_rd;
  wire             gold_wr_en;
  wire [4*WIDTH-1:0] gold_held;
  wire             gate_record2;
  wire [WIDTH-1:0] gate_rd;
  wire             gate_wr_en;
  wire [4*WIDTH-1:0] gate_held;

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
      .record2          (gold_record2),
      .segment_rd       (gold_rd),
      .segment_wr_en    (gold_wr_en),
      .segment_held     (gold_held)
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
      .record2          (gate_record2),
      .segment_rd       (gate_rd),
      .segment_wr_en    (gate_wr_en),
      .segment_held     (gate_held)
  );

  // the proof starts in reset, later resets are free
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // input rules: one carrier's records are never adjacent, and the labels come only with a record
  reg       last_record;
  reg [1:0] last_ctx;

  always @(posedge clk) begin
    last_record <= rst_n && valid;
    last_ctx    <= ctx;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started && rst_n && valid && last_record) assume (ctx != last_ctx);
    if (started && rst_n && (preamble || launch)) assume (last_record);
  end

  // both copies hold the same word for every carrier and read the same word for every record
  always @(posedge clk) begin
    if (started) begin
      assert (gold_record2 == gate_record2);
      assert (gold_held == gate_held);
      if (gold_record2) assert (gold_rd == gate_rd);
    end
  end

  // a write that only the row makes, with a nonzero word, is reachable
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (gate_wr_en && !gold_wr_en && gold_held != {4 * WIDTH{1'b0}});
    end
  end

endmodule
