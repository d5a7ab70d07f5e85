`include "cnr_defs.vh"

// a bench whose sinks are always ready and whose datapath answers within a known time sets the window bound,
// zero leaves it unchecked
`ifndef CNR_WINDOW_BOUND
`define CNR_WINDOW_BOUND 0
`endif

module cnr_window_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer QUEUE_DEPTH = 16,
    parameter integer BOUND = `CNR_WINDOW_BOUND
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // whole words are taken, the checker reads the fields it needs and the low half of the time base
    input logic                  s_axis_cmd_tvalid,
    input logic                  s_axis_cmd_tready,
    input logic [`CNR_CMD_W-1:0] s_axis_cmd_tdata,

    input logic [`CNR_FRAME_W-1:0] frame_index,
    input logic [`CNR_FRAME_W-1:0] counter_offset,

    input logic                        m_axis_soft_tvalid,
    input logic                        m_axis_soft_tready,
    input logic [`CNR_SOFT_DATA_W-1:0] m_axis_soft_tdata,
    input logic [`CNR_SOFT_USER_W-1:0] m_axis_soft_tuser,
    input logic                        m_axis_soft_tlast,

    input logic                   m_axis_desc_tvalid,
    input logic                   m_axis_desc_tready,
    input logic [`CNR_DESC_W-1:0] m_axis_desc_tdata
    // verilator lint_on UNUSEDSIGNAL
);

  localparam integer CIDX_W = $clog2(NUM_CARRIERS);
  localparam integer LO_W = `CNR_FRAME_LO_W;
  localparam integer COUNT_W = `CNR_COUNT_W;

  // a descriptor can wait in the output unit after its queue entry is free, so a carrier has at most
  // QUEUE_DEPTH + 5 windows without a descriptor
  localparam integer SLOTS = 1 << $clog2(QUEUE_DEPTH + 5);
  localparam integer SBITS = $clog2(SLOTS);
  localparam integer RANGE_SLOTS = 8;
  localparam integer RBITS = 3;
  localparam integer TIME_W = (BOUND > 0) ? $clog2(BOUND + 1) : 1;
  localparam logic [TIME_W-1:0] TIME_LIMIT = TIME_W'(BOUND);

  // accepted windows without a descriptor, per carrier in command order
  logic [`CNR_TAG_W-1:0] window_tag[NUM_CARRIERS][SLOTS];
  logic [`CNR_PAY_W-1:0] window_length[NUM_CARRIERS][SLOTS];
  logic [LO_W-1:0] window_end[NUM_CARRIERS][SLOTS];
  logic [TIME_W-1:0] window_time[NUM_CARRIERS][SLOTS];
  logic [SBITS:0] window_wr[NUM_CARRIERS];
  logic [SBITS:0] window_rd[NUM_CARRIERS];

  // commands with a carrier out of range
  logic [`CNR_TAG_W-1:0] range_tag[RANGE_SLOTS];
  logic [LO_W-1:0] range_end[RANGE_SLOTS];
  logic [TIME_W-1:0] range_time[RANGE_SLOTS];
  logic [RBITS:0] range_wr;
  logic [RBITS:0] range_rd;

  // descriptors keep command order, so a window is due no earlier than every window commanded before it
  logic [LO_W-1:0] latest_end[NUM_CARRIERS];

  // soft streams closed by tlast and not yet claimed by a descriptor, and the open one
  logic [COUNT_W-1:0] stream_beats[NUM_CARRIERS][SLOTS];
  logic [COUNT_W-1:0] stream_erasures[NUM_CARRIERS][SLOTS];
  logic stream_abort[NUM_CARRIERS][SLOTS];
  logic [SBITS:0] stream_wr[NUM_CARRIERS];
  logic [SBITS:0] stream_rd[NUM_CARRIERS];
  logic [COUNT_W-1:0] open_beats[NUM_CARRIERS];
  logic [COUNT_W-1:0] open_erasures[NUM_CARRIERS];

  // command fields
  wire cmd_fire = s_axis_cmd_tvalid && s_axis_cmd_tready;
  wire [7:0] cmd_carrier = s_axis_cmd_tdata[`CNR_CMD_CARRIER];
  wire cmd_in_range = cmd_carrier < 8'(NUM_CARRIERS);
  wire [CIDX_W-1:0] cmd_c = cmd_carrier[CIDX_W-1:0];
  wire [7:0] cmd_window = s_axis_cmd_tdata[`CNR_CMD_WINDOW];
  // verilator lint_off UNUSEDSIGNAL
  wire [`CNR_FRAME_W-1:0] cmd_end = s_axis_cmd_tdata[`CNR_CMD_START] - counter_offset +
      `CNR_FRAME_W'({cmd_window, 1'b0});
  // verilator lint_on UNUSEDSIGNAL
  wire [LO_W-1:0] cmd_after = cmd_end[LO_W-1:0] - latest_end[cmd_c];
  wire [LO_W-1:0] cmd_due = cmd_after[LO_W-1] ? latest_end[cmd_c] : cmd_end[LO_W-1:0];

  // soft beat fields
  wire soft_fire = m_axis_soft_tvalid && m_axis_soft_tready;
  wire [`CNR_CAR_W-1:0] soft_carrier = m_axis_soft_tuser[`CNR_CAR_W-1:0];
  wire [CIDX_W-1:0] soft_c = soft_carrier[CIDX_W-1:0];
  wire soft_erasure = m_axis_soft_tuser[`CNR_SOFT_ERASURE];
  wire soft_abort = m_axis_soft_tuser[`CNR_SOFT_ABORT];
  wire [COUNT_W-1:0] beats_next = open_beats[soft_c] + COUNT_W'(!soft_abort);
  wire [COUNT_W-1:0] erasures_next = open_erasures[soft_c] + COUNT_W'(soft_erasure);
  wire soft_close = soft_fire && m_axis_soft_tlast;

  // descriptor fields
  wire desc_fire = m_axis_desc_tvalid && m_axis_desc_tready;
  wire [`CNR_OUT_W-1:0] desc_outcome = m_axis_desc_tdata[`CNR_DESC_OUTCOME];
  wire [7:0] desc_carrier = m_axis_desc_tdata[`CNR_DESC_CARRIER];
  wire [`CNR_TAG_W-1:0] desc_tag = m_axis_desc_tdata[`CNR_DESC_TAG];
  wire [COUNT_W-1:0] desc_count = m_axis_desc_tdata[`CNR_DESC_COUNT];
  wire [COUNT_W-1:0] desc_erasures = m_axis_desc_tdata[`CNR_DESC_ERASURES];
  wire desc_in_range = desc_carrier < 8'(NUM_CARRIERS);
  wire [CIDX_W-1:0] desc_c = desc_carrier[CIDX_W-1:0];
  wire desc_found = desc_outcome == `CNR_OUT_FOUND;
  wire desc_claims = desc_fire && desc_in_range && (desc_count != '0);

  wire [SBITS-1:0] oldest = window_rd[desc_c][SBITS-1:0];
  wire [SBITS-1:0] claimed = stream_rd[desc_c][SBITS-1:0];
  wire [SBITS:0] desc_windows = window_wr[desc_c] - window_rd[desc_c];
  wire [SBITS:0] desc_streams = stream_wr[desc_c] - stream_rd[desc_c];
  wire [SBITS:0] cmd_windows = window_wr[cmd_c] - window_rd[cmd_c];
  wire [RBITS:0] range_count = range_wr - range_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      range_wr <= '0;
      range_rd <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        window_wr[c] <= '0;
        window_rd[c] <= '0;
        stream_wr[c] <= '0;
        stream_rd[c] <= '0;
        open_beats[c] <= '0;
        open_erasures[c] <= '0;
        latest_end[c] <= frame_index[LO_W-1:0];
      end
    end else begin
      if (cmd_fire && cmd_in_range) begin
        window_tag[cmd_c][window_wr[cmd_c][SBITS-1:0]] <= s_axis_cmd_tdata[`CNR_CMD_TAG];
        window_length[cmd_c][window_wr[cmd_c][SBITS-1:0]] <= s_axis_cmd_tdata[`CNR_CMD_PAYLOAD];
        window_end[cmd_c][window_wr[cmd_c][SBITS-1:0]] <= cmd_due;
        latest_end[cmd_c] <= cmd_due;
        window_wr[cmd_c] <= window_wr[cmd_c] + 1'b1;
      end
      if (cmd_fire && !cmd_in_range) begin
        range_tag[range_wr[RBITS-1:0]] <= s_axis_cmd_tdata[`CNR_CMD_TAG];
        range_end[range_wr[RBITS-1:0]] <= cmd_end[LO_W-1:0];
        range_wr <= range_wr + 1'b1;
      end

      if (soft_fire) begin
        open_beats[soft_c] <= soft_close ? '0 : beats_next;
        open_erasures[soft_c] <= soft_close ? '0 : erasures_next;
      end
      if (soft_close) begin
        stream_beats[soft_c][stream_wr[soft_c][SBITS-1:0]] <= beats_next;
        stream_erasures[soft_c][stream_wr[soft_c][SBITS-1:0]] <= erasures_next;
        stream_abort[soft_c][stream_wr[soft_c][SBITS-1:0]] <= soft_abort;
        stream_wr[soft_c] <= stream_wr[soft_c] + 1'b1;
      end

      if (desc_fire && desc_in_range) window_rd[desc_c] <= window_rd[desc_c] + 1'b1;
      if (desc_fire && !desc_in_range) range_rd <= range_rd + 1'b1;
      if (desc_claims) stream_rd[desc_c] <= stream_rd[desc_c] + 1'b1;
    end
  end

  // time since each window ends at frame S + 2W of the internal frame index
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        logic [LO_W-1:0] past;
        past = frame_index[LO_W-1:0] - window_end[c][s];
        if (cmd_fire && cmd_in_range && cmd_c == CIDX_W'(c) && window_wr[c][SBITS-1:0] == SBITS'(s)) begin
          window_time[c][s] <= '0;
        end else if (!past[LO_W-1] && window_time[c][s] != TIME_LIMIT) begin
          window_time[c][s] <= window_time[c][s] + 1'b1;
        end
      end
    end
    for (int s = 0; s < RANGE_SLOTS; s++) begin
      logic [LO_W-1:0] past;
      past = frame_index[LO_W-1:0] - range_end[s];
      if (cmd_fire && !cmd_in_range && range_wr[RBITS-1:0] == RBITS'(s)) begin
        range_time[s] <= '0;
      end else if (!past[LO_W-1] && range_time[s] != TIME_LIMIT) begin
        range_time[s] <= range_time[s] + 1'b1;
      end
    end
  end

  logic late;

  always_comb begin
    late = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if ({1'b0, SBITS'(s - window_rd[c])} < window_wr[c] - window_rd[c] &&
            window_time[c][s] == TIME_LIMIT) begin
          late = 1'b1;
        end
      end
    end
    for (int s = 0; s < RANGE_SLOTS; s++) begin
      if ({1'b0, RBITS'(s - range_rd)} < range_count && range_time[s] == TIME_LIMIT) late = 1'b1;
    end
  end

  // property expressions, proved as immediate assertions and simulated as concurrent ones
  wire p_window_room = !(cmd_fire && (cmd_in_range ? cmd_windows == (SBITS + 1)'(SLOTS) :
                                       range_count == (RBITS + 1)'(RANGE_SLOTS)));
  wire p_desc_window = !desc_fire || (desc_in_range ? desc_windows != '0 : range_count != '0);
  wire p_desc_order = !desc_fire ||
      (desc_tag == (desc_in_range ? window_tag[desc_c][oldest] : range_tag[range_rd[RBITS-1:0]]));
  wire p_desc_length = !(desc_fire && desc_in_range && desc_found) ||
      (desc_count == COUNT_W'(window_length[desc_c][oldest]));
  wire p_desc_stream = !desc_claims ||
      (desc_streams != '0 && stream_beats[desc_c][claimed] == desc_count &&
       stream_erasures[desc_c][claimed] == desc_erasures && !(desc_found && stream_abort[desc_c][claimed]));
  wire p_desc_quiet = !(desc_fire && desc_count == '0) || (!desc_found && desc_erasures == '0);
  wire p_abort_beat = !(soft_fire && soft_abort) ||
      (m_axis_soft_tlast && !soft_erasure && m_axis_soft_tdata == '0);
  wire p_soft_carrier = !m_axis_soft_tvalid || ({1'b0, soft_carrier} < (`CNR_CAR_W + 1)'(NUM_CARRIERS));
  wire p_window_bound = (BOUND == 0) || !late;

  logic streams_owned;
  always_comb begin
    streams_owned = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if ((stream_wr[c] - stream_rd[c]) > (window_wr[c] - window_rd[c])) streams_owned = 1'b0;
    end
  end
  wire  p_stream_owner = streams_owned;

  // a stream still open belongs to a window as well, and no count passes the checker's capacity
  logic streams_open_owned;
  always_comb begin
    streams_open_owned = (range_count <= (RBITS + 1)'(RANGE_SLOTS));
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if ((window_wr[c] - window_rd[c]) > (SBITS + 1)'(SLOTS) ||
          (open_beats[c] != '0 && (stream_wr[c] - stream_rd[c]) >= (window_wr[c] - window_rd[c]))) begin
        streams_open_owned = 1'b0;
      end
    end
  end
  wire p_stream_open = streams_open_owned;

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      f_window_room : assert (p_window_room);
      f_desc_window : assert (p_desc_window);
      f_desc_order : assert (p_desc_order);
      f_desc_length : assert (p_desc_length);
      f_desc_stream : assert (p_desc_stream);
      f_desc_quiet : assert (p_desc_quiet);
      f_stream_owner : assert (p_stream_owner);
`ifdef CNR_INVARIANTS
      f_stream_open : assert (p_stream_open);
`endif
      f_abort_beat : assert (p_abort_beat);
      f_soft_carrier : assert (p_soft_carrier);
      f_window_bound : assert (p_window_bound);
    end
  end
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one descriptor per window, in command order
  a_window_room :
  assert property (p_window_room);
  a_desc_window :
  assert property (p_desc_window);
  a_desc_order :
  assert property (p_desc_order);

  // a found window delivers its length and one tlast before its descriptor
  a_desc_length :
  assert property (p_desc_length);
  a_desc_stream :
  assert property (p_desc_stream);
  a_desc_quiet :
  assert property (p_desc_quiet);
  a_stream_owner :
  assert property (p_stream_owner);
  a_stream_open :
  assert property (p_stream_open);
  a_abort_beat :
  assert property (p_abort_beat);
  a_soft_carrier :
  assert property (p_soft_carrier);

  // descriptor within the bound after the window ends
  a_window_bound :
  assert property (p_window_bound);
`endif

endmodule

// the proof harness instantiates the checker on its own streams
`ifndef FORMAL
bind cnr_rx cnr_window_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .QUEUE_DEPTH (QUEUE_DEPTH)
) u_window_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_cmd_tvalid (s_axis_cmd_tvalid),
    .s_axis_cmd_tready (s_axis_cmd_tready),
    .s_axis_cmd_tdata  (s_axis_cmd_tdata),
    .frame_index       (frame_index),
    .counter_offset    (counter_offset),
    .m_axis_soft_tvalid(m_axis_soft_tvalid),
    .m_axis_soft_tready(m_axis_soft_tready),
    .m_axis_soft_tdata (m_axis_soft_tdata),
    .m_axis_soft_tuser (m_axis_soft_tuser),
    .m_axis_soft_tlast (m_axis_soft_tlast),
    .m_axis_desc_tvalid(m_axis_desc_tvalid),
    .m_axis_desc_tready(m_axis_desc_tready),
    .m_axis_desc_tdata (m_axis_desc_tdata)
);
`endif
