`include "cnr_defs.vh"

module cnr_replay #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer REPLAY_DEPTH = 512
) (
    input wire clk,
    input wire rst_n,

    input wire                    mf_valid,
    input wire [  `CNR_CAR_W-1:0] mf_carrier,
    input wire                    mf_sample_valid,
    input wire                    mf_gap,
    input wire [`CNR_FRAME_W-1:0] mf_frame,
    input wire [ `CNR_SNUM_W-1:0] mf_sample_num,
    input wire [   `CNR_MF_W-1:0] mf_i,
    input wire [   `CNR_MF_W-1:0] mf_q,

    input wire                     rpl_valid,
    input wire [   `CNR_CAR_W-1:0] rpl_carrier,
    input wire                     rpl_launch,
    input wire                     rpl_abort,
    input wire [  `CNR_QIDX_W-1:0] rpl_qidx,
    input wire [   `CNR_MOD_W-1:0] rpl_mod,
    input wire [   `CNR_SEG_W-1:0] rpl_segments,
    input wire [   `CNR_PAY_W-1:0] rpl_payload,
    input wire [  `CNR_PLEN_W-1:0] rpl_pilot_len,
    input wire [`CNR_PSPACE_W-1:0] rpl_pilot_space,
    input wire [  `CNR_FRAC_W-1:0] rpl_frac,
    input wire [ `CNR_PHASE_W-1:0] rpl_freq,
    input wire [  `CNR_GAIN_W-1:0] rpl_gain,

    output wire                       rp_valid,
    output wire [     `CNR_CAR_W-1:0] rp_carrier,
    output wire                       rp_sample_valid,
    output wire                       rp_gap,
    output wire [`CNR_FRAME_LO_W-1:0] rp_frame_lo,
    output wire [  `CNR_SAMPLE_W-1:0] rp_i,
    output wire [  `CNR_SAMPLE_W-1:0] rp_q,
    output wire                       rp_launch,
    output wire                       rp_abort,
    output wire [    `CNR_QIDX_W-1:0] rp_qidx,
    output wire [     `CNR_MOD_W-1:0] rp_mod,
    output wire [     `CNR_SEG_W-1:0] rp_segments,
    output wire [     `CNR_PAY_W-1:0] rp_payload,
    output wire [    `CNR_PLEN_W-1:0] rp_pilot_len,
    output wire [  `CNR_PSPACE_W-1:0] rp_pilot_space,
    output wire [    `CNR_FRAC_W-1:0] rp_frac,
    output wire [   `CNR_PHASE_W-1:0] rp_freq
);

  localparam integer CAR_IDX_W = $clog2(NUM_CARRIERS);
  localparam integer BANK_CAR_W = CAR_IDX_W - 1;
  localparam integer PTR_W = $clog2(REPLAY_DEPTH);
  localparam integer BANK_DEPTH = (NUM_CARRIERS / 2) * REPLAY_DEPTH;
  localparam integer ADDR_W = BANK_CAR_W + PTR_W;
  localparam integer MF_W = `CNR_MF_W;
  localparam integer LO_W = `CNR_FRAME_LO_W;
  localparam integer WORD_W = 1 + LO_W + 2 * MF_W;
  localparam integer TAG_STAGE = `CNR_BC_LATENCY;
  localparam integer HOLD = TAG_STAGE - 1;
  localparam integer DEROT_LATENCY = 10;
  localparam integer TAG_W = 2 + `CNR_QIDX_W + `CNR_MOD_W + `CNR_SEG_W + `CNR_PAY_W +
  `CNR_PLEN_W
  + `CNR_PSPACE_W + `CNR_FRAC_W + `CNR_PHASE_W;
  localparam integer SIDE_W = 2 + LO_W + TAG_W;
  localparam integer CTX_READ_STAGE = 0;
  localparam integer CTX_WRITE_STAGE = 1;
  localparam integer REPLAY_LAST = REPLAY_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = REPLAY_LAST[PTR_W-1:0];

  generate
    if ((1 << PTR_W) != REPLAY_DEPTH || PTR_W > `CNR_SNUM_W || PTR_W < 1) begin : g_bad_depth
      cnr_elab_error_replay_depth u_error ();
    end
    if (NUM_CARRIERS % 2 != 0 || NUM_CARRIERS < 4) begin : g_bad_carriers
      cnr_elab_error_replay_carriers u_error ();
    end
    if (TAG_STAGE < 2) begin : g_bad_tag_stage
      cnr_elab_error_replay_tag_stage u_error ();
    end
    if (CTX_WRITE_STAGE - CTX_READ_STAGE > `CNR_LOOP_SPAN) begin : g_bad_span
      cnr_elab_error_replay_loop_span u_error ();
    end
  endgenerate

  integer                     k;

  // stage 1, ring access
  reg                         s1_valid_reg;
  reg     [   `CNR_CAR_W-1:0] s1_carrier_reg;
  reg                         s1_write_reg;
  reg     [       ADDR_W-1:0] s1_addr_reg;
  reg     [       WORD_W-1:0] s1_word_reg;
  reg                         s1_last_reg;
  wire                        read_en;
  wire    [       ADDR_W-1:0] read_addr;
  wire    [       WORD_W-1:0] bank_rdata      [              0:1];
  wire                        bank_en         [              0:1];
  wire                        bank_we         [              0:1];
  wire    [       ADDR_W-1:0] bank_addr       [              0:1];
  wire                        filled;
  wire                        filled_next;
  wire    [       WORD_W-1:0] ring_word;
  wire                        unused_inputs;

  // stage 2 to the tag stage
  reg     [         HOLD-1:0] hold_valid_reg;
  reg     [   `CNR_CAR_W-1:0] hold_carrier_reg[         0:HOLD-1];
  reg     [         HOLD-1:0] hold_replay_reg;
  reg     [       WORD_W-1:0] hold_word_reg   [         0:HOLD-1];

  // tag stage
  wire                        tag_valid;
  wire    [   `CNR_CAR_W-1:0] tag_carrier;
  wire                        tag_replay;
  wire    [       WORD_W-1:0] tag_word;
  wire                        tag_launch;
  wire                        tag_abort;
  wire    [        TAG_W-1:0] tag_fields;

  // derotator and side fields
  reg     [       SIDE_W-1:0] side_reg        [0:DEROT_LATENCY-1];
  reg     [   `CNR_CAR_W-1:0] side_carrier_reg[0:DEROT_LATENCY-1];
  reg     [DEROT_LATENCY-1:0] side_valid_reg;
  wire    [       SIDE_W-1:0] side_out;
  wire                        side_launch;
  wire                        side_abort;
  wire    [`CNR_SAMPLE_W-1:0] derot_i;
  wire    [`CNR_SAMPLE_W-1:0] derot_q;

  // ring address is the carrier's valid-sample count modulo the depth
  assign read_en = mf_valid && mf_sample_valid;
  assign read_addr = {mf_carrier[CAR_IDX_W-1:1], mf_sample_num[PTR_W-1:0]};
  // rpl_carrier only feeds the bound checker
  assign unused_inputs = ^{mf_frame[`CNR_FRAME_W-1:LO_W], mf_sample_num[`CNR_SNUM_W-1:PTR_W], rpl_carrier};

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_write_reg <= 1'b0;
    end else begin
      s1_valid_reg <= mf_valid;
      s1_write_reg <= read_en;
    end
  end

  always @(posedge clk) begin
    s1_carrier_reg <= mf_carrier;
    s1_addr_reg    <= read_addr;
    s1_word_reg    <= {mf_gap, mf_frame[LO_W-1:0], mf_q, mf_i};
    s1_last_reg    <= (mf_sample_num[PTR_W-1:0] == LAST_PTR);
  end

  // the bank written this cycle is read again only by the next record of the
  // same parity, so reads and writes never meet on one bank
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_read;
      wire bank_write;

      assign bank_read = read_en && (mf_carrier[0] == b[0]);
      assign bank_write = s1_write_reg && (s1_carrier_reg[0] == b[0]);
      assign bank_en[b] = bank_read || bank_write;
      assign bank_we[b] = bank_write;
      assign bank_addr[b] = bank_write ? s1_addr_reg : read_addr;

      cnr_ram_sp #(
          .WIDTH (WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ring (
          .clk  (clk),
          .en   (bank_en[b]),
          .we   (bank_we[b]),
          .addr (bank_addr[b]),
          .wdata(s1_word_reg),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // fill flag, set once the carrier has written all its entries
  cnr_context_ram #(
      .WIDTH       (1),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_fill_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (read_en),
      .rd_carrier(mf_carrier[CAR_IDX_W-1:0]),
      .rd_data   (filled),
      .wr_en     (s1_write_reg),
      .wr_carrier(s1_carrier_reg[CAR_IDX_W-1:0]),
      .wr_data   (filled_next)
  );

  assign filled_next = filled || s1_last_reg;
  assign ring_word   = bank_rdata[s1_carrier_reg[0]];

  // hold the replayed sample until the launch tag arrives
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= {HOLD{1'b0}};
    end else begin
      hold_valid_reg[0] <= s1_valid_reg;
      for (k = 1; k < HOLD; k = k + 1) begin
        hold_valid_reg[k] <= hold_valid_reg[k-1];
      end
    end
  end

  always @(posedge clk) begin
    hold_carrier_reg[0] <= s1_carrier_reg;
    hold_replay_reg[0]  <= s1_write_reg && filled;
    hold_word_reg[0]    <= (s1_write_reg && filled) ? ring_word : {WORD_W{1'b0}};
    for (k = 1; k < HOLD; k = k + 1) begin
      hold_carrier_reg[k] <= hold_carrier_reg[k-1];
      hold_replay_reg[k]  <= hold_replay_reg[k-1];
      hold_word_reg[k]    <= hold_word_reg[k-1];
    end
  end

  assign tag_valid = hold_valid_reg[HOLD-1];
  assign tag_carrier = hold_carrier_reg[HOLD-1];
  assign tag_replay = hold_replay_reg[HOLD-1];
  assign tag_word = hold_word_reg[HOLD-1];
  assign tag_launch = rpl_valid && rpl_launch;
  assign tag_abort = rpl_valid && rpl_abort;
  assign tag_fields = {
    tag_launch,
    tag_abort,
    rpl_qidx,
    rpl_mod,
    rpl_segments,
    rpl_payload,
    rpl_pilot_len,
    rpl_pilot_space,
    rpl_frac,
    rpl_freq
  };

  cnr_derotator #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .LATENCY     (DEROT_LATENCY)
  ) u_derotator (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (tag_valid),
      .in_carrier     (tag_carrier[CAR_IDX_W-1:0]),
      .in_sample_valid(tag_replay),
      .in_launch      (tag_launch),
      .in_freq        (rpl_freq),
      .in_gain        (rpl_gain),
      .in_i           (tag_word[MF_W-1:0]),
      .in_q           (tag_word[2*MF_W-1:MF_W]),
      .out_i          (derot_i),
      .out_q          (derot_q)
  );

  // in-band fields ride alongside the derotator
  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= {DEROT_LATENCY{1'b0}};
    end else begin
      side_valid_reg <= {side_valid_reg[DEROT_LATENCY-2:0], tag_valid};
    end
  end

  always @(posedge clk) begin
    side_carrier_reg[0] <= tag_carrier;
    side_reg[0] <= {tag_replay, tag_word[WORD_W-1], tag_word[WORD_W-2:2*MF_W], tag_fields};
    for (k = 1; k < DEROT_LATENCY; k = k + 1) begin
      side_carrier_reg[k] <= side_carrier_reg[k-1];
      side_reg[k]         <= side_reg[k-1];
    end
  end

  assign side_out = side_reg[DEROT_LATENCY-1];

  assign rp_valid = side_valid_reg[DEROT_LATENCY-1];
  assign rp_carrier = side_carrier_reg[DEROT_LATENCY-1];
  assign rp_sample_valid = rp_valid && side_out[SIDE_W-1];
  assign rp_gap = rp_sample_valid && side_out[SIDE_W-2];
  assign rp_frame_lo = side_out[TAG_W+LO_W-1:TAG_W];
  assign rp_i = rp_sample_valid ? derot_i : {`CNR_SAMPLE_W{1'b0}};
  assign rp_q = rp_sample_valid ? derot_q : {`CNR_SAMPLE_W{1'b0}};
  assign rp_launch = rp_valid && side_launch;
  assign rp_abort = rp_valid && side_abort;
  assign {
    side_launch,
    side_abort,
    rp_qidx,
    rp_mod,
    rp_segments,
    rp_payload,
    rp_pilot_len,
    rp_pilot_space,
    rp_frac,
    rp_freq
  } = side_out[TAG_W-1:0];

endmodule
