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
    // reset of burst control and the output unit, which may follow rst_n by a cycle
    input logic unit_rst_n,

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
    input logic [`CNR_DESC_W-1:0] m_axis_desc_tdata,

    // release from burst control to the output unit
    input logic                    rel_valid,
    input logic                    rel_ready,
    input logic [  `CNR_OUT_W-1:0] rel_outcome,
    input logic [  `CNR_TAG_W-1:0] rel_tag,
    input logic [             7:0] rel_carrier,
    input logic [`CNR_COUNT_W-1:0] rel_count,
    input logic [`CNR_COUNT_W-1:0] rel_erasures,

    // burst control's queue pointers and the output unit's descriptor stages
    input logic [NUM_CARRIERS*($clog2(QUEUE_DEPTH)+1)-1:0] intake_ptr_flat,
    input logic [                   $clog2(QUEUE_DEPTH):0] report_ptr     [NUM_CARRIERS],
    input logic [                                     1:0] range_queued,
    input logic [           8+`CNR_FRAME_W+`CNR_TAG_W-1:0] range_entry    [           2],
    input logic                                            range_head,
    input logic                                            desc_s1_valid,
    input logic [                         `CNR_DESC_W-1:0] desc_s1,
    input logic                                            desc_s2_valid,
    input logic [                         `CNR_DESC_W-1:0] desc_s2,
    input logic [                                     2:0] desc_queued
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

  // windows released by burst control, and the one descriptor inside the output unit
  logic [SBITS:0] window_rel[NUM_CARRIERS];
  logic [RBITS:0] range_rel;
  logic held_valid;
  logic [`CNR_OUT_W-1:0] held_outcome;
  logic [`CNR_TAG_W-1:0] held_tag;
  logic [7:0] held_carrier;
  logic [COUNT_W-1:0] held_count;
  logic [COUNT_W-1:0] held_erasures;

  // descriptors keep command order, so a window is due no earlier than every window commanded before it
  logic [LO_W-1:0] latest_end[NUM_CARRIERS];

  // soft streams closed by tlast and not yet claimed by a descriptor, and the open one. Every window
  // closes exactly one stream, so stream k of a carrier belongs to its window k.
  logic [COUNT_W-1:0] stream_beats[NUM_CARRIERS][SLOTS];
  logic [COUNT_W-1:0] stream_erasures[NUM_CARRIERS][SLOTS];
  logic stream_abort[NUM_CARRIERS][SLOTS];
  logic stream_marker[NUM_CARRIERS][SLOTS];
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
  wire soft_marker = m_axis_soft_tuser[`CNR_SOFT_NO_DATA];
  wire [`CNR_TAG_W-1:0] soft_tag = m_axis_soft_tuser[`CNR_SOFT_TAG];
  wire [COUNT_W-1:0] beats_next = open_beats[soft_c] + COUNT_W'(!soft_abort && !soft_marker);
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
  wire desc_claims = desc_fire && desc_in_range;

  wire [SBITS-1:0] oldest = window_rd[desc_c][SBITS-1:0];
  wire [SBITS-1:0] claimed = stream_rd[desc_c][SBITS-1:0];
  wire [SBITS:0] desc_windows = window_wr[desc_c] - window_rd[desc_c];
  wire [SBITS:0] desc_streams = stream_wr[desc_c] - stream_rd[desc_c];
  wire [SBITS:0] cmd_windows = window_wr[cmd_c] - window_rd[cmd_c];

  // release fields
  wire rel_fire = rel_valid && rel_ready;
  wire rel_in_range = rel_carrier < 8'(NUM_CARRIERS);
  wire [CIDX_W-1:0] rel_c = rel_carrier[CIDX_W-1:0];
  wire rel_found = rel_outcome == `CNR_OUT_FOUND;
  wire [SBITS-1:0] rel_slot = window_rel[rel_c][SBITS-1:0];
  wire [SBITS-1:0] rel_stream = stream_rd[rel_c][SBITS-1:0];
  wire held_in_range = held_carrier < 8'(NUM_CARRIERS);
  wire [CIDX_W-1:0] held_c = held_carrier[CIDX_W-1:0];
  wire held_found = held_outcome == `CNR_OUT_FOUND;
  wire [SBITS-1:0] held_slot = window_rd[held_c][SBITS-1:0];
  wire [SBITS-1:0] held_stream = stream_rd[held_c][SBITS-1:0];
  wire [RBITS:0] range_count = range_wr - range_rd;

  // the windows are cleared with the units that hold them. No port takes a transfer between the edges of
  // the two resets, so no accepted command is lost or counted twice
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      range_wr   <= '0;
      range_rd   <= '0;
      range_rel  <= '0;
      held_valid <= 1'b0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        window_wr[c] <= '0;
        window_rd[c] <= '0;
        window_rel[c] <= '0;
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
        stream_marker[soft_c][stream_wr[soft_c][SBITS-1:0]] <= soft_marker;
        stream_wr[soft_c] <= stream_wr[soft_c] + 1'b1;
      end

      if (rel_fire && rel_in_range) window_rel[rel_c] <= window_rel[rel_c] + 1'b1;
      if (rel_fire && !rel_in_range) range_rel <= range_rel + 1'b1;
      if (rel_fire) begin
        held_valid <= 1'b1;
        held_outcome <= rel_outcome;
        held_tag <= rel_tag;
        held_carrier <= rel_carrier;
        held_count <= rel_count;
        held_erasures <= rel_erasures;
      end else if (desc_fire) begin
        held_valid <= 1'b0;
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
       stream_erasures[desc_c][claimed] == desc_erasures && !(desc_found && stream_abort[desc_c][claimed]) &&
       stream_marker[desc_c][claimed] == (desc_count == '0));
  wire [SBITS:0] soft_windows = window_wr[soft_c] - window_rd[soft_c];
  wire [SBITS:0] soft_streams = stream_wr[soft_c] - stream_rd[soft_c];
  wire p_soft_window = !soft_fire ||
      (soft_streams < soft_windows && soft_tag == window_tag[soft_c][stream_wr[soft_c][SBITS-1:0]]);
  wire p_marker_beat = !(soft_fire && soft_marker) ||
      (m_axis_soft_tlast && !soft_erasure && !soft_abort && m_axis_soft_tdata == '0 &&
       open_beats[soft_c] == '0);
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

  // a release names the oldest window not yet released and carries what its descriptor will
  wire p_rel_window = !rel_fire ||
      (rel_in_range ? window_wr[rel_c] != window_rel[rel_c] : range_wr != range_rel);
  wire p_rel_order = !rel_fire ||
      (rel_tag == (rel_in_range ? window_tag[rel_c][rel_slot] : range_tag[range_rel[RBITS-1:0]]));
  wire p_rel_length = !(rel_fire && rel_in_range && rel_found) ||
      (rel_count == COUNT_W'(window_length[rel_c][rel_slot]));
  wire p_rel_stream = !(rel_fire && rel_in_range) ||
      (stream_wr[rel_c] != stream_rd[rel_c] && stream_beats[rel_c][rel_stream] == rel_count &&
       stream_erasures[rel_c][rel_stream] == rel_erasures &&
       !(rel_found && stream_abort[rel_c][rel_stream]));
  wire p_rel_quiet = !(rel_fire && rel_count == '0) || (!rel_found && rel_erasures == '0);

  // the output unit takes a release only while it holds no descriptor, and sends it as released
  localparam integer FIELDS_W = `CNR_OUT_W + `CNR_TAG_W + 8 + 2 * COUNT_W;

  // verilator lint_off UNUSEDSIGNAL
  function automatic [FIELDS_W-1:0] fields(input logic [`CNR_DESC_W-1:0] word);
    fields = {
      word[`CNR_DESC_OUTCOME],
      word[`CNR_DESC_TAG],
      word[`CNR_DESC_CARRIER],
      word[`CNR_DESC_COUNT],
      word[`CNR_DESC_ERASURES]
    };
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  wire [FIELDS_W-1:0] held_fields = {
    held_outcome, held_tag, held_carrier, held_count, held_erasures
  };
  wire p_rel_single = !(rel_fire && held_valid);

  // windows not yet released are burst control's queue entries and its release register, a released
  // window is the descriptor held in the output unit's stages
  localparam integer PTR_W = $clog2(QUEUE_DEPTH) + 1;
  logic windows_placed;

  wire rel_range = rel_valid && !rel_in_range;
  wire held_range = held_valid && !held_in_range;
  wire [`CNR_TAG_W-1:0] rel_expected =
      rel_in_range ? window_tag[rel_c][rel_slot] : range_tag[range_rel[RBITS-1:0]];

  always_comb begin
    windows_placed = ((range_rel - range_rd) == (RBITS + 1)'(held_range)) &&
        ((range_wr - range_rel) == (RBITS + 1)'(range_queued) + (RBITS + 1)'(rel_range)) &&
        !(rel_valid && rel_tag != rel_expected);
    for (int i = 0; i < 2; i++) begin
      logic [`CNR_TAG_W-1:0] entry_tag;
      logic [RBITS-1:0] entry_slot;
      entry_tag  = range_entry[range_head^1'(i)][`CNR_TAG_W-1:0];
      entry_slot = range_rel[RBITS-1:0] + RBITS'(rel_range) + RBITS'(i);
      if (2'(i) < range_queued && entry_tag != range_tag[entry_slot]) windows_placed = 1'b0;
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic [PTR_W-1:0] used;
      logic rel_here;
      logic held_here;
      used = intake_ptr_flat[c*PTR_W+:PTR_W] - report_ptr[c];
      rel_here = rel_valid && rel_in_range && rel_c == CIDX_W'(c);
      held_here = held_valid && held_in_range && held_c == CIDX_W'(c);
      if ((window_wr[c] - window_rel[c]) != (SBITS + 1)'(used) + (SBITS + 1)'(rel_here) ||
          (window_rel[c] - window_rd[c]) != (SBITS + 1)'(held_here)) begin
        windows_placed = 1'b0;
      end
    end
  end

  wire p_windows_placed = windows_placed;
  wire [FIELDS_W-1:0] s1_fields = fields(desc_s1);
  wire [FIELDS_W-1:0] s2_fields = fields(desc_s2);
  wire [FIELDS_W-1:0] port_fields = fields(m_axis_desc_tdata);
  wire [2:0] desc_inside = {2'd0, desc_s1_valid} + {2'd0, desc_s2_valid} + desc_queued;
  wire p_desc_stages = (desc_inside == {2'd0, held_valid}) &&
      (!desc_s1_valid || s1_fields == held_fields) && (!desc_s2_valid || s2_fields == held_fields) &&
      (desc_queued == '0 || port_fields == held_fields);
  wire p_desc_held = !desc_fire || (held_valid && port_fields == held_fields);
  wire p_held_fits = !held_valid ||
      ((held_tag == (held_in_range ? window_tag[held_c][held_slot] : range_tag[range_rd[RBITS-1:0]])) &&
       !(held_in_range && held_found && held_count != COUNT_W'(window_length[held_c][held_slot])) &&
       !(held_in_range &&
         !(stream_wr[held_c] != stream_rd[held_c] && stream_beats[held_c][held_stream] == held_count &&
           stream_erasures[held_c][held_stream] == held_erasures &&
           !(held_found && stream_abort[held_c][held_stream]))) &&
       !(held_count == '0 && (held_found || held_erasures != '0)));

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
      f_soft_window : assert (p_soft_window);
      f_marker_beat : assert (p_marker_beat);
      f_soft_carrier : assert (p_soft_carrier);
    end
`ifdef CNR_INVARIANTS
    if (unit_rst_n) begin
      f_rel_window : assert (p_rel_window);
      f_rel_order : assert (p_rel_order);
      f_rel_length : assert (p_rel_length);
      f_rel_stream : assert (p_rel_stream);
      f_rel_quiet : assert (p_rel_quiet);
      f_rel_single : assert (p_rel_single);
      f_desc_held : assert (p_desc_held);
      f_windows_placed : assert (p_windows_placed);
      f_desc_stages : assert (p_desc_stages);
      f_held_fits : assert (p_held_fits);
    end
`endif
    if (rst_n && unit_rst_n) begin
      f_window_bound : assert (p_window_bound);
    end
  end
`else
  // rules at the ports follow rst_n, the release and the invariants on unit state follow the units' reset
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

  // every beat carries the tag of the window on the stream, and a marker is that window's only beat
  a_soft_window :
  assert property (p_soft_window);
  a_marker_beat :
  assert property (p_marker_beat);
  a_soft_carrier :
  assert property (p_soft_carrier);

  // releases in command order, one descriptor at a time in the output unit
  a_rel_window :
  assert property (disable iff (!unit_rst_n) p_rel_window);
  a_rel_order :
  assert property (disable iff (!unit_rst_n) p_rel_order);
  a_rel_length :
  assert property (disable iff (!unit_rst_n) p_rel_length);
  a_rel_stream :
  assert property (disable iff (!unit_rst_n) p_rel_stream);
  a_rel_quiet :
  assert property (disable iff (!unit_rst_n) p_rel_quiet);
  a_rel_single :
  assert property (disable iff (!unit_rst_n) p_rel_single);
  a_desc_held :
  assert property (disable iff (!unit_rst_n) p_desc_held);

  // invariants that tie the checker's windows to burst control and the output unit
  a_windows_placed :
  assert property (disable iff (!unit_rst_n) p_windows_placed);
  a_desc_stages :
  assert property (disable iff (!unit_rst_n) p_desc_stages);
  a_held_fits :
  assert property (disable iff (!unit_rst_n) p_held_fits);

  // descriptor within the bound after the window ends, which no descriptor can meet while a reset holds
  // the ports quiet
  a_window_bound :
  assert property (disable iff (!rst_n || !unit_rst_n) p_window_bound);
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
    .unit_rst_n        (burst_ctrl_rst_n_reg),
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
    .m_axis_desc_tdata (m_axis_desc_tdata),
    .rel_valid         (rel_valid),
    .rel_ready         (rel_ready),
    .rel_outcome       (rel_outcome),
    .rel_tag           (rel_tag),
    .rel_carrier       (rel_carrier),
    .rel_count         (rel_count),
    .rel_erasures      (rel_erasures),
    .intake_ptr_flat   (u_burst_ctrl.intake_ptr_flat),
    .report_ptr        (u_burst_ctrl.u_queue.report_ptr_reg),
    .range_queued      (u_burst_ctrl.u_intake.rng_count),
    .range_entry       (u_burst_ctrl.u_intake.u_range_fifo.mem),
    .range_head        (u_burst_ctrl.u_intake.u_range_fifo.rd_ptr_reg),
    .desc_s1_valid     (u_output.u_desc.s1_valid_reg),
    .desc_s1           (u_output.u_desc.s1_desc_reg),
    .desc_s2_valid     (u_output.u_desc.s2_valid_reg),
    .desc_s2           (u_output.u_desc.s2_desc_reg),
    .desc_queued       (u_output.u_desc.fifo_count)
);
`endif
