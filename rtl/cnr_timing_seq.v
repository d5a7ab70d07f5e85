`include "cnr_defs.vh"

module cnr_timing_seq #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = 5,
    parameter integer WORD_BITS = 2,
    parameter integer MU_W = 15,
    parameter integer KPRE_W = 9,
    parameter integer SYMS_W = `CNR_TIMEOUT_W
) (
    input wire clk,
    input wire rst_n,

    // visit, stage 0
    input wire             in_valid,
    input wire [CAR_W-1:0] in_carrier,

    // context write, stage 4
    input wire             wr_en,
    input wire [CAR_W-1:0] wr_carrier,

    // burst fields of the visit, stage 1
    output wire [WORD_BITS-1:0] s1_word_index,

    // carrier state and strobes of the visit, stage 3
    input wire                        in_lock,
    input wire [                 1:0] nco_count,
    input wire                        nco_first_sym,
    input wire [            MU_W-1:0] nco_mu0,
    input wire [            MU_W-1:0] nco_mu1,
    input wire [                31:0] pre_word,
    input wire [`CNR_PILOT_PAT_W-1:0] pilot_pattern,
    input wire [  `CNR_TIMEOUT_W-1:0] timeout,

    // launch and flush of the visit
    input wire                     launch,
    input wire                     abort,
    input wire [  `CNR_QIDX_W-1:0] launch_qidx,
    input wire [   `CNR_MOD_W-1:0] launch_mod,
    input wire [   `CNR_SEG_W-1:0] launch_segments,
    input wire [   `CNR_PAY_W-1:0] launch_payload,
    input wire [  `CNR_PLEN_W-1:0] launch_pilot_len,
    input wire [`CNR_PSPACE_W-1:0] launch_pilot_space,

    // labels of the visit
    output reg                    has_strobe,
    output reg                    sym_here,
    output reg                    sym_sel,
    output reg  [       MU_W-1:0] mu_sym,
    output reg                    pre_sym,
    output reg                    pre_first,
    output reg                    block_end,
    output reg                    pre_bit,
    output reg  [            1:0] emit_count,
    output reg                    emit_sym,
    output reg  [`CNR_KIND_W-1:0] kind,
    output reg                    known,
    output reg                    pre_end,
    output reg                    last_sym,
    output reg                    end_now,
    output reg  [ `CNR_OUT_W-1:0] outcome,
    output reg  [ `CNR_RSN_W-1:0] reason,
    output reg  [ `CNR_BST_W-1:0] state,
    output reg                    gardner_en,
    output wire [`CNR_QIDX_W-1:0] burst_qidx,
    output wire [ `CNR_MOD_W-1:0] burst_mod,
    output wire [ `CNR_PAY_W-1:0] burst_payload,
    output wire [ `CNR_SEG_W-1:0] burst_segments
);

  localparam integer LEAD_W = 2;

  // context fields
  localparam integer SEQ_QIDX = 0;
  localparam integer SEQ_MOD = SEQ_QIDX + `CNR_QIDX_W;
  localparam integer SEQ_PILOT_SPACE = SEQ_MOD + `CNR_MOD_W;
  localparam integer SEQ_PILOT_LEN = SEQ_PILOT_SPACE + `CNR_PSPACE_W;
  localparam integer SEQ_PAYLOAD = SEQ_PILOT_LEN + `CNR_PLEN_W;
  localparam integer SEQ_SEGMENTS = SEQ_PAYLOAD + `CNR_PAY_W;
  localparam integer SEQ_SYM_COUNT = SEQ_SEGMENTS + `CNR_SEG_W;
  localparam integer SEQ_BLOCK_LEFT = SEQ_SYM_COUNT + SYMS_W;
  localparam integer SEQ_DATA_LEFT = SEQ_BLOCK_LEFT + `CNR_PSPACE_W;
  localparam integer SEQ_PILOT_INDEX = SEQ_DATA_LEFT + `CNR_PAY_W;
  localparam integer SEQ_IN_PILOT = SEQ_PILOT_INDEX + `CNR_PLEN_W;
  localparam integer SEQ_KPRE = SEQ_IN_PILOT + 1;
  localparam integer SEQ_LEAD = SEQ_KPRE + KPRE_W;
  localparam integer SEQ_ACTIVE = SEQ_LEAD + LEAD_W;
  localparam integer SEQ_W = SEQ_ACTIVE + 1;

  wire [SEQ_W-1:0] seq_rd;
  reg  [SEQ_W-1:0] seq_next;
  reg  [SEQ_W-1:0] seq_wr_reg;

  cnr_context_ram #(
      .WIDTH       (SEQ_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W)
  ) u_seq_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier),
      .rd_data   (seq_rd),
      .wr_en     (wr_en),
      .wr_carrier(wr_carrier),
      .wr_data   (seq_wr_reg)
  );

  // the preamble word of the next symbol is read at stage 1
  assign s1_word_index = seq_rd[SEQ_KPRE+5+:WORD_BITS];

  reg [SEQ_W-1:0] s2_seq_reg;
  reg [SEQ_W-1:0] s3_seq_reg;

  always @(posedge clk) begin
    s2_seq_reg <= seq_rd;
    s3_seq_reg <= s2_seq_reg;
  end

  wire s3_active;
  wire [LEAD_W-1:0] s3_lead;
  wire [KPRE_W-1:0] s3_kpre;
  wire s3_in_pilot;
  wire [`CNR_PLEN_W-1:0] s3_pilot_index;
  wire [`CNR_PAY_W-1:0] s3_data_left;
  wire [`CNR_PSPACE_W-1:0] s3_block_left;
  wire [SYMS_W-1:0] s3_sym_count;
  wire [`CNR_SEG_W-1:0] s3_segments;
  wire [`CNR_PAY_W-1:0] s3_payload;
  wire [`CNR_PLEN_W-1:0] s3_pilot_len;
  wire [`CNR_PSPACE_W-1:0] s3_pilot_space;
  wire [`CNR_MOD_W-1:0] s3_mod;
  wire [`CNR_QIDX_W-1:0] s3_qidx;

  assign s3_active = s3_seq_reg[SEQ_ACTIVE];
  assign s3_lead = s3_seq_reg[SEQ_LEAD+:LEAD_W];
  assign s3_kpre = s3_seq_reg[SEQ_KPRE+:KPRE_W];
  assign s3_in_pilot = s3_seq_reg[SEQ_IN_PILOT];
  assign s3_pilot_index = s3_seq_reg[SEQ_PILOT_INDEX+:`CNR_PLEN_W];
  assign s3_data_left = s3_seq_reg[SEQ_DATA_LEFT+:`CNR_PAY_W];
  assign s3_block_left = s3_seq_reg[SEQ_BLOCK_LEFT+:`CNR_PSPACE_W];
  assign s3_sym_count = s3_seq_reg[SEQ_SYM_COUNT+:SYMS_W];
  assign s3_segments = s3_seq_reg[SEQ_SEGMENTS+:`CNR_SEG_W];
  assign s3_payload = s3_seq_reg[SEQ_PAYLOAD+:`CNR_PAY_W];
  assign s3_pilot_len = s3_seq_reg[SEQ_PILOT_LEN+:`CNR_PLEN_W];
  assign s3_pilot_space = s3_seq_reg[SEQ_PILOT_SPACE+:`CNR_PSPACE_W];
  assign s3_mod = s3_seq_reg[SEQ_MOD+:`CNR_MOD_W];
  assign s3_qidx = s3_seq_reg[SEQ_QIDX+:`CNR_QIDX_W];

  wire [KPRE_W-1:0] pre_length;

  assign pre_length = {s3_segments, 3'b000};

  reg lead_in;
  reg burst_sym;
  reg in_pre;
  reg pilot_sym;
  reg data_sym;
  reg pilot_bit;
  reg timed_out;
  reg end_overlap;
  reg reached_payload;

  reg next_active;
  reg [LEAD_W-1:0] next_lead;
  reg [KPRE_W-1:0] next_kpre;
  reg next_in_pilot;
  reg [`CNR_PLEN_W-1:0] next_pilot_index;
  reg [`CNR_PAY_W-1:0] next_data_left;
  reg [`CNR_PSPACE_W-1:0] next_block_left;
  reg [SYMS_W-1:0] next_sym_count;

  always @(*) begin
    has_strobe = s3_active && (nco_count != 2'd0);
    sym_here = s3_active && ((nco_count != 2'd0 && nco_first_sym) || (nco_count == 2'd2 && !nco_first_sym));
    sym_sel = !nco_first_sym;
    mu_sym = sym_sel ? nco_mu1 : nco_mu0;
    lead_in = s3_lead != 2'd0;
    burst_sym = sym_here && !lead_in;
    in_pre = s3_kpre != pre_length;
    pre_sym = burst_sym && in_pre;
    pilot_sym = burst_sym && !in_pre && s3_in_pilot;
    data_sym = burst_sym && !in_pre && !s3_in_pilot;
    pre_bit = pre_word[s3_kpre[4:0]];
    pilot_bit = pilot_pattern[s3_pilot_index[1:0]];
    timed_out = burst_sym && !in_lock && (s3_sym_count >= timeout);
    last_sym = data_sym && (s3_data_left == {{(`CNR_PAY_W - 1) {1'b0}}, 1'b1}) && !timed_out && !abort;
    reached_payload = !in_pre;
    end_overlap = launch && s3_active && !abort && !timed_out && !last_sym;
    end_now = !abort && (timed_out || last_sym || end_overlap);
    gardner_en = burst_sym && (s3_sym_count != {SYMS_W{1'b0}}) && !timed_out && !abort;
    pre_first = pre_sym && (s3_kpre == {KPRE_W{1'b0}});
    block_end = pre_sym && (s3_kpre[3:0] == 4'hF);

    // interpolants leave only for a running burst, never past its last symbol
    if (!s3_active || abort || timed_out) begin
      emit_count = 2'd0;
    end else if (last_sym) begin
      emit_count = sym_sel ? 2'd2 : 2'd1;
    end else begin
      emit_count = nco_count;
    end
    emit_sym = burst_sym && emit_count != 2'd0;

    kind = `CNR_KIND_DATA;
    known = 1'b0;
    if (pre_sym) begin
      kind  = `CNR_KIND_PREAMBLE;
      known = pre_bit;
    end else if (pilot_sym) begin
      kind  = `CNR_KIND_PILOT;
      known = pilot_bit;
    end
    pre_end = pre_sym && emit_sym && (s3_kpre == pre_length - 1'b1);

    outcome = `CNR_OUT_FOUND;
    reason  = `CNR_RSN_NONE;
    if (timed_out) begin
      outcome = `CNR_OUT_MISSED;
      reason  = `CNR_RSN_TIMING;
    end else if (end_overlap && !reached_payload) begin
      outcome = `CNR_OUT_MISSED;
      reason  = `CNR_RSN_OVERLAP;
    end

    // a launch record that ends a running burst carries that burst's state, so the
    // units downstream judge its last symbols on its own lock
    if (s3_active && !(launch && abort)) begin
      state = in_lock ? `CNR_BST_TRAINING : `CNR_BST_TIMING;
    end else if (launch) begin
      state = `CNR_BST_TIMING;
    end else begin
      state = `CNR_BST_IDLE;
    end
  end

  // symbol counts
  always @(*) begin
    next_active = s3_active && !abort && !end_now;
    next_lead = s3_lead;
    next_kpre = s3_kpre;
    next_in_pilot = s3_in_pilot;
    next_pilot_index = s3_pilot_index;
    next_data_left = s3_data_left;
    next_block_left = s3_block_left;
    next_sym_count = s3_sym_count;

    if (sym_here && lead_in) begin
      next_lead = s3_lead - 1'b1;
    end
    if (burst_sym && s3_sym_count != {SYMS_W{1'b1}}) begin
      next_sym_count = s3_sym_count + 1'b1;
    end
    if (pre_sym) begin
      next_kpre = s3_kpre + 1'b1;
    end
    if (pilot_sym) begin
      if (s3_pilot_index == s3_pilot_len - 1'b1) begin
        next_in_pilot = 1'b0;
      end else begin
        next_pilot_index = s3_pilot_index + 1'b1;
      end
    end
    if (data_sym) begin
      next_data_left = s3_data_left - 1'b1;
      if (s3_pilot_len != {`CNR_PLEN_W{1'b0}}) begin
        if (s3_block_left == {{(`CNR_PSPACE_W - 1) {1'b0}}, 1'b1}) begin
          next_block_left = s3_pilot_space;
          if (!last_sym) begin
            next_in_pilot = 1'b1;
            next_pilot_index = {`CNR_PLEN_W{1'b0}};
          end
        end else begin
          next_block_left = s3_block_left - 1'b1;
        end
      end
    end

    // a launch replaces whatever the carrier held
    if (launch) begin
      next_active = 1'b1;
      next_lead = 2'd3;
      next_kpre = {KPRE_W{1'b0}};
      next_in_pilot = 1'b0;
      next_pilot_index = {`CNR_PLEN_W{1'b0}};
      next_data_left = launch_payload;
      next_block_left = launch_pilot_space;
      next_sym_count = {SYMS_W{1'b0}};
    end
  end


  // context after the visit, written at stage 4
  always @(*) begin
    seq_next = {SEQ_W{1'b0}};
    seq_next[SEQ_ACTIVE] = next_active;
    seq_next[SEQ_LEAD+:LEAD_W] = next_lead;
    seq_next[SEQ_KPRE+:KPRE_W] = next_kpre;
    seq_next[SEQ_IN_PILOT] = next_in_pilot;
    seq_next[SEQ_PILOT_INDEX+:`CNR_PLEN_W] = next_pilot_index;
    seq_next[SEQ_DATA_LEFT+:`CNR_PAY_W] = next_data_left;
    seq_next[SEQ_BLOCK_LEFT+:`CNR_PSPACE_W] = next_block_left;
    seq_next[SEQ_SYM_COUNT+:SYMS_W] = next_sym_count;
    if (launch) begin
      seq_next[SEQ_SEGMENTS+:`CNR_SEG_W] = launch_segments;
      seq_next[SEQ_PAYLOAD+:`CNR_PAY_W] = launch_payload;
      seq_next[SEQ_PILOT_LEN+:`CNR_PLEN_W] = launch_pilot_len;
      seq_next[SEQ_PILOT_SPACE+:`CNR_PSPACE_W] = launch_pilot_space;
      seq_next[SEQ_MOD+:`CNR_MOD_W] = launch_mod;
      seq_next[SEQ_QIDX+:`CNR_QIDX_W] = launch_qidx;
    end else begin
      seq_next[SEQ_SEGMENTS+:`CNR_SEG_W] = s3_segments;
      seq_next[SEQ_PAYLOAD+:`CNR_PAY_W] = s3_payload;
      seq_next[SEQ_PILOT_LEN+:`CNR_PLEN_W] = s3_pilot_len;
      seq_next[SEQ_PILOT_SPACE+:`CNR_PSPACE_W] = s3_pilot_space;
      seq_next[SEQ_MOD+:`CNR_MOD_W] = s3_mod;
      seq_next[SEQ_QIDX+:`CNR_QIDX_W] = s3_qidx;
    end
  end

  always @(posedge clk) begin
    seq_wr_reg <= seq_next;
  end

  assign burst_qidx = s3_qidx;
  assign burst_mod = s3_mod;
  assign burst_payload = s3_payload;
  assign burst_segments = s3_segments;

endmodule
