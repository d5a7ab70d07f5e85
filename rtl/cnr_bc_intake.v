`include "cnr_defs.vh"

module cnr_bc_intake #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128,
    parameter integer CIDX_W = 5,
    parameter integer QBITS = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                  s_axis_cmd_tvalid,
    output wire                  s_axis_cmd_tready,
    input  wire [`CNR_CMD_W-1:0] s_axis_cmd_tdata,

    input  wire [`CNR_FRAME_W-1:0] frame_index,
    input  wire [`CNR_FRAME_W-1:0] counter_offset,
    input  wire [NUM_CARRIERS-1:0] cfg_enable,
    input  wire [            15:0] cfg_min_lead,
    input  wire [NUM_CARRIERS-1:0] queue_full,
    output wire                    stat_cmd,

    // allocation at the handshake
    output wire [NUM_CARRIERS*(QBITS+1)-1:0] intake_ptr_flat,
    output wire                              taken_valid,
    output wire [                CIDX_W-1:0] taken_carrier,
    output wire [                 QBITS-1:0] taken_qidx,
    output wire [            `CNR_TAG_W-1:0] taken_tag,

    // verdict
    output wire                    vrd_valid,
    output wire [      CIDX_W-1:0] vrd_carrier,
    output wire [         QBITS:0] vrd_ptr,
    output wire                    vrd_ok,
    output wire [  `CNR_RSN_W-1:0] vrd_reason,
    output wire [`CNR_FRAME_W-1:0] vrd_start_int,
    output wire [`CNR_FRAME_W-1:0] vrd_start_cmd,
    output wire [  `CNR_TAG_W-1:0] vrd_tag,
    output wire [  `CNR_WIN_W-1:0] vrd_window,
    output wire [  `CNR_SEG_W-1:0] vrd_segments,

    // launch fields once the pilot block count is known
    output wire                     ln_valid,
    output wire [       CIDX_W-1:0] ln_carrier,
    output wire [        QBITS-1:0] ln_qidx,
    output wire [   `CNR_MOD_W-1:0] ln_mod,
    output wire [   `CNR_SEG_W-1:0] ln_segments,
    output wire [   `CNR_PAY_W-1:0] ln_payload,
    output wire [  `CNR_PLEN_W-1:0] ln_pilot_len,
    output wire [`CNR_PSPACE_W-1:0] ln_pilot_space,
    output wire [             15:0] ln_span,

    // carrier index out of range
    output wire                    rng_valid,
    input  wire                    rng_ready,
    output wire [             7:0] rng_carrier,
    output wire [`CNR_FRAME_W-1:0] rng_start,
    output wire [  `CNR_TAG_W-1:0] rng_tag
);

  localparam integer PTR_W = QBITS + 1;
  localparam integer HALF_W = `CNR_FRAME_W / 2;
  localparam integer DIV_STEPS = 8;
  localparam integer RNG_W = 8 + `CNR_FRAME_W + `CNR_TAG_W;
  localparam [7:0] CARRIER_LIMIT = NUM_CARRIERS[7:0];
  localparam integer SEG_MAX = MAX_PREAMBLE / 8;
  localparam [7:0] SEG_LIMIT = SEG_MAX[7:0];
  localparam [15:0] SPAN_ADJUST = 16'd1;

  integer c;

  reg stat_cmd_reg;
  reg [PTR_W-1:0] intake_ptr_reg[0:NUM_CARRIERS-1];
  reg [`CNR_FRAME_W-1:0] last_end_reg[0:NUM_CARRIERS-1];

  // handshake
  wire [7:0] cmd_carrier = s_axis_cmd_tdata[`CNR_CMD_CARRIER];
  wire [CIDX_W-1:0] cmd_cidx = cmd_carrier[CIDX_W-1:0];
  wire cmd_in_range = cmd_carrier < CARRIER_LIMIT;
  wire rng_room;
  reg i1_valid_reg;
  reg [CIDX_W-1:0] i1_carrier_reg;
  wire same_carrier = i1_valid_reg && (i1_carrier_reg == cmd_cidx);
  wire queue_room = cmd_in_range && !queue_full[cmd_cidx] && !same_carrier;
  // rst_n gates tready directly, so tready drops in the first reset cycle and is back in the
  // first cycle after it, when the pointers and the range FIFO already hold their reset values
  wire cmd_ready = rst_n && (cmd_in_range ? queue_room : rng_room);
  wire accept = s_axis_cmd_tvalid && cmd_ready;
  wire accept_queue = accept && cmd_in_range;
  wire accept_range = accept && !cmd_in_range;

  assign s_axis_cmd_tready = cmd_ready;
  assign taken_valid = i1_valid_reg;
  assign taken_carrier = i1_carrier_reg;
  assign stat_cmd = stat_cmd_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_CARRIERS; g = g + 1) begin : g_flat
      assign intake_ptr_flat[g*PTR_W+:PTR_W] = intake_ptr_reg[g];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_cmd_reg <= 1'b0;
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        intake_ptr_reg[c] <= {PTR_W{1'b0}};
      end
    end else begin
      stat_cmd_reg <= accept;
      if (accept_queue) begin
        intake_ptr_reg[cmd_cidx] <= intake_ptr_reg[cmd_cidx] + 1'b1;
      end
    end
  end

  // carrier out of range
  wire [RNG_W-1:0] rng_data;
  // verilator lint_off UNUSEDSIGNAL
  // the fill level is not needed, s_ready already says whether there is room
  wire [1:0] rng_count;
  // verilator lint_on UNUSEDSIGNAL

  cnr_fifo #(
      .WIDTH(RNG_W),
      .DEPTH(2)
  ) u_range_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept_range),
      .s_ready(rng_room),
      .s_data ({cmd_carrier, s_axis_cmd_tdata[`CNR_CMD_START], s_axis_cmd_tdata[`CNR_CMD_TAG]}),
      .m_valid(rng_valid),
      .m_ready(rng_ready),
      .m_data (rng_data),
      .count  (rng_count)
  );

  assign rng_carrier = rng_data[RNG_W-1-:8];
  assign rng_start = rng_data[`CNR_TAG_W+:`CNR_FRAME_W];
  assign rng_tag = rng_data[`CNR_TAG_W-1:0];

  // stage 1: field checks and the low half of the conversions
  reg [PTR_W-1:0] i1_ptr_reg;
  reg [`CNR_CMD_W-1:0] i1_cmd_reg;
  reg i1_disabled_reg;
  reg [`CNR_FRAME_W-1:0] i1_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i1_valid_reg <= 1'b0;
    end else begin
      i1_valid_reg <= accept_queue;
    end
  end

  always @(posedge clk) begin
    if (accept_queue) begin
      i1_carrier_reg <= cmd_cidx;
      i1_ptr_reg <= intake_ptr_reg[cmd_cidx];
      i1_cmd_reg <= s_axis_cmd_tdata;
      i1_disabled_reg <= !cfg_enable[cmd_cidx];
      i1_offset_reg <= counter_offset;
    end
  end

  assign taken_qidx = i1_ptr_reg[QBITS-1:0];
  assign taken_tag  = i1_cmd_reg[`CNR_CMD_TAG];

  wire [`CNR_FRAME_W-1:0] i1_start = i1_cmd_reg[`CNR_CMD_START];
  wire [7:0] i1_window = i1_cmd_reg[`CNR_CMD_WINDOW];
  wire [7:0] i1_segments = i1_cmd_reg[`CNR_CMD_SEGMENTS];
  wire [`CNR_MOD_W-1:0] i1_mod = i1_cmd_reg[`CNR_CMD_MOD];
  wire [`CNR_PLEN_W-1:0] i1_pilot_len = i1_cmd_reg[`CNR_CMD_PILOT_LEN];
  wire [`CNR_PAY_W-1:0] i1_payload = i1_cmd_reg[`CNR_CMD_PAYLOAD];
  wire [`CNR_PSPACE_W-1:0] i1_pilot_space = i1_cmd_reg[`CNR_CMD_PILOT_SPACE];

  wire i1_bad_reserved = |(i1_cmd_reg & `CNR_CMD_RSVD_MASK);
  wire i1_bad_window = (i1_window == 8'd0) || (i1_window > `CNR_WIN_MAX);
  wire i1_bad_segments = (i1_segments < `CNR_SEG_MIN) || (i1_segments > SEG_LIMIT);
  wire i1_bad_mod = (i1_mod == 2'd3);
  wire i1_bad_pilot_len = (i1_pilot_len > `CNR_PLEN_MAX);
  wire i1_bad_payload = (i1_payload == {`CNR_PAY_W{1'b0}}) || (i1_payload > `CNR_PAY_MAX);
  wire i1_bad_space = (i1_pilot_len != {`CNR_PLEN_W{1'b0}}) &&
      ((i1_pilot_space < `CNR_PSPACE_MIN) || (i1_pilot_space > `CNR_PSPACE_MAX));
  wire i1_field_bad = i1_bad_reserved || i1_bad_window || i1_bad_segments || i1_bad_mod ||
      i1_bad_pilot_len || i1_bad_payload || i1_bad_space;

  // start on the internal index, low half
  // the offset is taken at the handshake because a counter load can change it in the next cycle
  wire [HALF_W:0] i1_start_low = {1'b0, i1_start[HALF_W-1:0]} - {1'b0, i1_offset_reg[HALF_W-1:0]};

  // stage 2: high half of the start and low half of the lead, on the frame index taken in stage 1
  reg i2_valid_reg;
  reg [CIDX_W-1:0] i2_carrier_reg;
  reg [PTR_W-1:0] i2_ptr_reg;
  reg [`CNR_FRAME_W-1:0] i2_start_reg;
  reg [`CNR_TAG_W-1:0] i2_tag_reg;
  reg [`CNR_WIN_W-1:0] i2_window_reg;
  reg [`CNR_SEG_W-1:0] i2_segments_reg;
  reg i2_field_bad_reg;
  reg i2_disabled_reg;
  reg [HALF_W:0] i2_start_low_reg;
  reg [HALF_W-1:0] i2_offset_high_reg;
  reg [HALF_W-1:0] i2_frame_low_reg;
  reg [HALF_W-1:0] i2_frame_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i2_valid_reg <= 1'b0;
    end else begin
      i2_valid_reg <= i1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (i1_valid_reg) begin
      i2_carrier_reg <= i1_carrier_reg;
      i2_ptr_reg <= i1_ptr_reg;
      i2_start_reg <= i1_start;
      i2_tag_reg <= i1_cmd_reg[`CNR_CMD_TAG];
      i2_window_reg <= i1_window[`CNR_WIN_W-1:0];
      i2_segments_reg <= i1_segments[`CNR_SEG_W-1:0];
      i2_field_bad_reg <= i1_field_bad;
      i2_disabled_reg <= i1_disabled_reg;
      i2_start_low_reg <= i1_start_low;
      i2_offset_high_reg <= i1_offset_reg[`CNR_FRAME_W-1:HALF_W];
      i2_frame_low_reg <= frame_index[HALF_W-1:0];
      i2_frame_high_reg <= frame_index[`CNR_FRAME_W-1:HALF_W];
    end
  end

  wire [HALF_W-1:0] i2_start_high = i2_start_reg[`CNR_FRAME_W-1:HALF_W] - i2_offset_high_reg -
      {{(HALF_W - 1) {1'b0}}, i2_start_low_reg[HALF_W]};
  wire [HALF_W:0] i2_lead_low = {1'b0, i2_start_low_reg[HALF_W-1:0]} - {1'b0, i2_frame_low_reg};

  // stage 3: high half of the lead, low half of the lead check and of the order check
  reg i3_valid_reg;
  reg [CIDX_W-1:0] i3_carrier_reg;
  reg [PTR_W-1:0] i3_ptr_reg;
  reg [`CNR_FRAME_W-1:0] i3_start_reg;
  reg [`CNR_FRAME_W-1:0] i3_start_int_reg;
  reg [HALF_W:0] i3_lead_low_reg;
  reg [HALF_W-1:0] i3_frame_high_reg;
  reg [`CNR_TAG_W-1:0] i3_tag_reg;
  reg [`CNR_WIN_W-1:0] i3_window_reg;
  reg [`CNR_SEG_W-1:0] i3_segments_reg;
  reg i3_field_bad_reg;
  reg i3_disabled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i3_valid_reg <= 1'b0;
    end else begin
      i3_valid_reg <= i2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (i2_valid_reg) begin
      i3_carrier_reg <= i2_carrier_reg;
      i3_ptr_reg <= i2_ptr_reg;
      i3_start_reg <= i2_start_reg;
      i3_start_int_reg <= {i2_start_high, i2_start_low_reg[HALF_W-1:0]};
      i3_lead_low_reg <= i2_lead_low;
      i3_frame_high_reg <= i2_frame_high_reg;
      i3_tag_reg <= i2_tag_reg;
      i3_window_reg <= i2_window_reg;
      i3_segments_reg <= i2_segments_reg;
      i3_field_bad_reg <= i2_field_bad_reg;
      i3_disabled_reg <= i2_disabled_reg;
    end
  end

  wire [HALF_W-1:0] i3_lead_high = i3_start_int_reg[`CNR_FRAME_W-1:HALF_W] - i3_frame_high_reg -
      {{(HALF_W - 1) {1'b0}}, i3_lead_low_reg[HALF_W]};
  wire i3_lead_short = (i3_lead_low_reg[15:0] < cfg_min_lead);
  wire i3_lead_mid_zero = (i3_lead_low_reg[HALF_W-1:16] == {(HALF_W - 16) {1'b0}});
  wire [`CNR_FRAME_W-1:0] i3_last_end = last_end_reg[i3_carrier_reg];
  wire [HALF_W:0] i3_order_low = {1'b0, i3_start_int_reg[HALF_W-1:0]} -
      {1'b0, i3_last_end[HALF_W-1:0]};
  wire [HALF_W:0] i3_end_low = {1'b0, i3_start_int_reg[HALF_W-1:0]} +
      {{(HALF_W - `CNR_WIN_W) {1'b0}}, i3_window_reg, 1'b0};

  // stage 4: verdict
  reg i4_valid_reg;
  reg [CIDX_W-1:0] i4_carrier_reg;
  reg [PTR_W-1:0] i4_ptr_reg;
  reg [`CNR_FRAME_W-1:0] i4_start_reg;
  reg [`CNR_FRAME_W-1:0] i4_start_int_reg;
  reg [`CNR_TAG_W-1:0] i4_tag_reg;
  reg [`CNR_WIN_W-1:0] i4_window_reg;
  reg [`CNR_SEG_W-1:0] i4_segments_reg;
  reg i4_field_bad_reg;
  reg i4_disabled_reg;
  reg [HALF_W-1:0] i4_lead_high_reg;
  reg i4_lead_short_reg;
  reg i4_lead_mid_zero_reg;
  reg i4_order_borrow_reg;
  reg [HALF_W-1:0] i4_last_end_high_reg;
  reg [HALF_W:0] i4_end_low_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i4_valid_reg <= 1'b0;
    end else begin
      i4_valid_reg <= i3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (i3_valid_reg) begin
      i4_carrier_reg <= i3_carrier_reg;
      i4_ptr_reg <= i3_ptr_reg;
      i4_start_reg <= i3_start_reg;
      i4_start_int_reg <= i3_start_int_reg;
      i4_tag_reg <= i3_tag_reg;
      i4_window_reg <= i3_window_reg;
      i4_segments_reg <= i3_segments_reg;
      i4_field_bad_reg <= i3_field_bad_reg;
      i4_disabled_reg <= i3_disabled_reg;
      i4_lead_high_reg <= i3_lead_high;
      i4_lead_short_reg <= i3_lead_short;
      i4_lead_mid_zero_reg <= i3_lead_mid_zero;
      i4_order_borrow_reg <= i3_order_low[HALF_W];
      i4_last_end_high_reg <= i3_last_end[`CNR_FRAME_W-1:HALF_W];
      i4_end_low_reg <= i3_end_low;
    end
  end

  wire [HALF_W:0] i4_order_high = {1'b0, i4_start_int_reg[`CNR_FRAME_W-1:HALF_W]} -
      {1'b0, i4_last_end_high_reg} - {{HALF_W{1'b0}}, i4_order_borrow_reg};
  wire i4_order_bad = i4_order_high[HALF_W];
  wire i4_too_close = i4_lead_high_reg[HALF_W-1] ||
      ((i4_lead_high_reg == {HALF_W{1'b0}}) && i4_lead_mid_zero_reg && i4_lead_short_reg);
  wire [HALF_W-1:0] i4_end_high = i4_start_int_reg[`CNR_FRAME_W-1:HALF_W] +
      {{(HALF_W - 1) {1'b0}}, i4_end_low_reg[HALF_W]};
  reg [`CNR_RSN_W-1:0] i4_reason;

  always @(*) begin
    if (i4_field_bad_reg) begin
      i4_reason = `CNR_RSN_FIELD;
    end else if (i4_disabled_reg) begin
      i4_reason = `CNR_RSN_DISABLED;
    end else if (i4_too_close) begin
      i4_reason = `CNR_RSN_TOO_CLOSE;
    end else if (i4_order_bad) begin
      i4_reason = `CNR_RSN_ORDER;
    end else begin
      i4_reason = `CNR_RSN_NONE;
    end
  end

  wire i4_ok = (i4_reason == `CNR_RSN_NONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        last_end_reg[c] <= {`CNR_FRAME_W{1'b0}};
      end
    end else if (i4_valid_reg && i4_ok) begin
      last_end_reg[i4_carrier_reg] <= {i4_end_high, i4_end_low_reg[HALF_W-1:0]};
    end
  end

  assign vrd_valid = i4_valid_reg;
  assign vrd_carrier = i4_carrier_reg;
  assign vrd_ptr = i4_ptr_reg;
  assign vrd_ok = i4_ok;
  assign vrd_reason = i4_reason;
  assign vrd_start_int = i4_start_int_reg;
  assign vrd_start_cmd = i4_start_reg;
  assign vrd_tag = i4_tag_reg;
  assign vrd_window = i4_window_reg;
  assign vrd_segments = i4_segments_reg;

  // pilot block count floor((N - 1) / spacing), one quotient bit per stage
  function [12:0] div_step;
    input [11:0] remainder;
    input [`CNR_PSPACE_W-1:0] divisor;
    input integer bit_index;
    reg [16:0] shifted;
    begin
      shifted = {8'd0, divisor} << bit_index;
      div_step = ({5'd0, remainder} >= shifted) ? {1'b1, remainder - shifted[11:0]} :
          {1'b0, remainder};
    end
  endfunction

  reg dv_valid_reg[0:DIV_STEPS-1];
  reg [CIDX_W-1:0] dv_carrier_reg[0:DIV_STEPS-1];
  reg [QBITS-1:0] dv_qidx_reg[0:DIV_STEPS-1];
  reg [`CNR_MOD_W-1:0] dv_mod_reg[0:DIV_STEPS-1];
  reg [`CNR_SEG_W-1:0] dv_segments_reg[0:DIV_STEPS-1];
  reg [`CNR_PAY_W-1:0] dv_payload_reg[0:DIV_STEPS-1];
  reg [`CNR_PLEN_W-1:0] dv_pilot_len_reg[0:DIV_STEPS-1];
  reg [`CNR_PSPACE_W-1:0] dv_pilot_space_reg[0:DIV_STEPS-1];
  reg [11:0] dv_remainder_reg[0:DIV_STEPS-1];
  reg [DIV_STEPS-1:0] dv_quotient_reg[0:DIV_STEPS-1];

  wire [11:0] i1_payload_less = i1_payload[11:0] - 1'b1;
  wire [12:0] i1_first_step = div_step(i1_payload_less, i1_pilot_space, DIV_STEPS - 1);
  wire [13*DIV_STEPS-1:0] dv_steps;
  integer s;

  generate
    for (g = 1; g < DIV_STEPS; g = g + 1) begin : g_div
      assign dv_steps[g*13+:13] = div_step(
          dv_remainder_reg[g-1], dv_pilot_space_reg[g-1], DIV_STEPS - 1 - g
      );
    end
  endgenerate

  assign dv_steps[12:0] = i1_first_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < DIV_STEPS; s = s + 1) begin
        dv_valid_reg[s] <= 1'b0;
      end
    end else begin
      dv_valid_reg[0] <= i1_valid_reg;
      for (s = 1; s < DIV_STEPS; s = s + 1) begin
        dv_valid_reg[s] <= dv_valid_reg[s-1];
      end
    end
  end

  always @(posedge clk) begin
    dv_carrier_reg[0] <= i1_carrier_reg;
    dv_qidx_reg[0] <= i1_ptr_reg[QBITS-1:0];
    dv_mod_reg[0] <= i1_mod;
    dv_segments_reg[0] <= i1_segments[`CNR_SEG_W-1:0];
    dv_payload_reg[0] <= i1_payload;
    dv_pilot_len_reg[0] <= i1_pilot_len;
    dv_pilot_space_reg[0] <= i1_pilot_space;
    dv_remainder_reg[0] <= i1_first_step[11:0];
    dv_quotient_reg[0] <= {i1_first_step[12], {(DIV_STEPS - 1) {1'b0}}};
    for (s = 1; s < DIV_STEPS; s = s + 1) begin
      dv_carrier_reg[s] <= dv_carrier_reg[s-1];
      dv_qidx_reg[s] <= dv_qidx_reg[s-1];
      dv_mod_reg[s] <= dv_mod_reg[s-1];
      dv_segments_reg[s] <= dv_segments_reg[s-1];
      dv_payload_reg[s] <= dv_payload_reg[s-1];
      dv_pilot_len_reg[s] <= dv_pilot_len_reg[s-1];
      dv_pilot_space_reg[s] <= dv_pilot_space_reg[s-1];
      dv_remainder_reg[s] <= dv_steps[s*13+:12];
      dv_quotient_reg[s] <= dv_quotient_reg[s-1] |
          ({{(DIV_STEPS - 1) {1'b0}}, dv_steps[s*13+12]} << (DIV_STEPS - 1 - s));
    end
  end

  // footprint end: the visit after the last symbol's newest Farrow point at the nominal period
  localparam integer LAST = DIV_STEPS - 1;
  wire [DIV_STEPS-1:0] dv_blocks = (dv_pilot_len_reg[LAST] == {`CNR_PLEN_W{1'b0}}) ?
      {DIV_STEPS{1'b0}} : dv_quotient_reg[LAST];
  wire [14:0] dv_pilot_four = {5'd0, dv_blocks, 2'd0} & {15{dv_pilot_len_reg[LAST][2]}};
  wire [14:0] dv_pilot_two = {6'd0, dv_blocks, 1'b0} & {15{dv_pilot_len_reg[LAST][1]}};
  wire [14:0] dv_pilot_one = {7'd0, dv_blocks} & {15{dv_pilot_len_reg[LAST][0]}};
  wire [14:0] dv_symbols = {6'd0, dv_segments_reg[LAST], 3'd0} + {2'd0, dv_payload_reg[LAST]} +
      dv_pilot_four + dv_pilot_two + dv_pilot_one;

  assign ln_valid = dv_valid_reg[LAST];
  assign ln_carrier = dv_carrier_reg[LAST];
  assign ln_qidx = dv_qidx_reg[LAST];
  assign ln_mod = dv_mod_reg[LAST];
  assign ln_segments = dv_segments_reg[LAST];
  assign ln_payload = dv_payload_reg[LAST];
  assign ln_pilot_len = dv_pilot_len_reg[LAST];
  assign ln_pilot_space = dv_pilot_space_reg[LAST];
  assign ln_span = {dv_symbols, 1'b0} + SPAN_ADJUST;

endmodule
