`include "cnr_defs.vh"

module cnr_output_arb #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CIDX_W = 5,
    parameter integer POS_W = 19,
    parameter integer RING_W = 6,
    parameter integer END_W = 5
) (
    input wire clk,
    input wire rst_n,

    // write-side pointers
    input  wire [     NUM_CARRIERS*POS_W-1:0] wpos,
    input  wire [NUM_CARRIERS*(RING_W+1)-1:0] ring_wr_ptr,
    input  wire [ NUM_CARRIERS*(END_W+1)-1:0] end_wr_ptr,
    output wire [NUM_CARRIERS*(RING_W+1)-1:0] ring_rd_ptr,

    // ring and end list writes
    input wire                              ring_wr_en,
    input wire [                CIDX_W-1:0] ring_wr_carrier,
    input wire [                RING_W-1:0] ring_wr_slot,
    input wire [POS_W+`CNR_SOFT_DATA_W-1:0] ring_wr_data,
    input wire                              end_wr_en,
    input wire [                CIDX_W-1:0] end_wr_carrier,
    input wire [                 END_W-1:0] end_wr_slot,
    input wire [   POS_W+1+`CNR_QIDX_W-1:0] end_wr_data,

    // command tags and windows that close without data
    input wire                             tag_wr_en,
    input wire [               CIDX_W-1:0] tag_wr_carrier,
    input wire [                END_W-1:0] tag_wr_qidx,
    input wire [           `CNR_TAG_W-1:0] tag_wr_data,
    input wire [(NUM_CARRIERS<<END_W)-1:0] mark_set,
    input wire                             mark_wr_en,
    input wire [               CIDX_W-1:0] mark_wr_carrier,
    input wire [                END_W-1:0] mark_wr_qidx,

    // soft symbols
    output wire                        m_axis_soft_tvalid,
    input  wire                        m_axis_soft_tready,
    output wire [`CNR_SOFT_DATA_W-1:0] m_axis_soft_tdata,
    output wire [`CNR_SOFT_USER_W-1:0] m_axis_soft_tuser,
    output wire                        m_axis_soft_tlast,

    // accepted tlast beats
    output wire                   done_valid,
    input  wire                   done_ready,
    output wire [ `CNR_CAR_W-1:0] done_carrier,
    output wire [`CNR_QIDX_W-1:0] done_qidx
);

  localparam integer DEPTH = 1 << END_W;
  localparam integer RING_ENTRIES = NUM_CARRIERS << RING_W;
  localparam integer END_ENTRIES = NUM_CARRIERS << END_W;
  // A position is kept to the bits that tell apart the beats of one burst. The ring head is compared only
  // while it lies before the next burst end, so it is never more than a burst ahead of the read position.
  localparam integer LOW_W = $clog2(`CNR_PAY_MAX);
  localparam integer RING_DATA_W = LOW_W + `CNR_SOFT_DATA_W;
  localparam integer END_DATA_W = LOW_W + RING_W + 1 + 1 + `CNR_QIDX_W;
  localparam integer END_TAG = 1 + `CNR_QIDX_W;
  localparam integer END_POS = END_TAG + RING_W + 1;
  localparam integer BEAT_W = `CNR_SOFT_DATA_W + `CNR_SOFT_USER_W + 1 + `CNR_QIDX_W;
  localparam integer DONE_W = `CNR_CAR_W + `CNR_QIDX_W;
  localparam integer OUT_DEPTH = 4;
  localparam integer DONE_DEPTH = 8;
  localparam [NUM_CARRIERS-1:0] LOWEST = 1;

  integer                               c;

  // read-side pointers
  reg     [     NUM_CARRIERS*POS_W-1:0] hpos_reg;
  reg     [NUM_CARRIERS*(RING_W+1)-1:0] rd_ptr_reg;
  reg     [ NUM_CARRIERS*(END_W+1)-1:0] end_rd_reg;

  // window on the stream and windows owed a marker, per carrier
  reg     [     NUM_CARRIERS*END_W-1:0] window_reg;
  reg     [     NUM_CARRIERS*DEPTH-1:0] mark_reg;
  reg     [     NUM_CARRIERS*DEPTH-1:0] mark_next;
  reg     [           NUM_CARRIERS-1:0] mark_due;
  reg     [           NUM_CARRIERS-1:0] mark_due_reg;

  // grant stage
  reg     [           NUM_CARRIERS-1:0] has_beat;
  reg     [           NUM_CARRIERS-1:0] has_beat_reg;
  reg     [           NUM_CARRIERS-1:0] beat_hot_reg;
  reg     [           NUM_CARRIERS-1:0] done_hot_reg;
  reg     [           NUM_CARRIERS-1:0] upper_reg;
  reg     [           NUM_CARRIERS-1:0] upper_next;
  wire    [           NUM_CARRIERS-1:0] eligible;
  wire    [           NUM_CARRIERS-1:0] eligible_upper;
  wire    [           NUM_CARRIERS-1:0] pick_upper;
  wire    [           NUM_CARRIERS-1:0] pick_any;
  wire                                  found_upper;
  wire                                  found_any;
  wire    [           NUM_CARRIERS-1:0] grant_hot;
  reg     [             `CNR_CAR_W-1:0] grant_carrier;
  reg     [                   RING_W:0] grant_ring_rd;
  reg     [                    END_W:0] grant_end_rd;
  reg     [                  POS_W-1:0] grant_pos;
  reg     [                   RING_W:0] grant_ring_wr;
  reg     [                    END_W:0] grant_end_wr;
  reg     [                  END_W-1:0] grant_window;
  wire                                  grant_mark;
  wire                                  grant;
  wire    [                 CIDX_W-1:0] grant_index;
  wire                                  room;

  // beat stage
  reg                                   beat_valid_reg;
  reg     [             `CNR_CAR_W-1:0] beat_carrier_reg;
  wire    [                 CIDX_W-1:0] beat_index;
  reg     [                  POS_W-1:0] beat_pos_reg;
  reg                                   beat_ring_ne_reg;
  reg                                   beat_end_ne_reg;
  reg     [                   RING_W:0] beat_ring_rd_reg;
  reg                                   beat_mark_reg;
  reg     [                  END_W-1:0] beat_window_reg;
  wire    [             `CNR_TAG_W-1:0] beat_tag;
  wire    [            `CNR_QIDX_W-1:0] beat_qidx;
  wire    [            RING_DATA_W-1:0] ring_rd_data;
  wire    [             END_DATA_W-1:0] end_rd_data;
  wire                                  ring_first;
  wire                                  beat_real;
  wire                                  beat_last;
  wire                                  beat_abort;
  wire    [                 BEAT_W-1:0] beat_word;

  // output queue
  wire                                  out_ready;
  wire                                  out_valid;
  wire    [                 BEAT_W-1:0] out_word;
  wire    [                        2:0] out_count;
  wire                                  done_push;
  wire                                  done_in_ready;
  wire    [                        3:0] done_count;
  wire    [            `CNR_QIDX_W-1:0] out_qidx;

  // stored words
  wire    [            RING_DATA_W-1:0] ring_store;
  wire    [             END_DATA_W-1:0] end_store;
  wire    [                   RING_W:0] end_ring_tag;
  wire                                  unused_pos;

  // carriers with a beat, from flops to keep the compare off the grant path. The flag lags the pointers by a
  // cycle, so a carrier also sits out the cycle after its beat stage.
  always @(*) begin
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
      has_beat[c] = (hpos_reg[c*POS_W+:POS_W] != wpos[c*POS_W+:POS_W]);
      mark_due[c] = mark_reg[{c[CIDX_W-1:0], window_reg[c*END_W+:END_W]}];
    end
  end

  // round robin from the carrier after the last grant, kept one-hot up to the pointer reads because the
  // grant decides the read address of the macros in the same cycle
  assign eligible = (has_beat_reg | mark_due_reg) & ~beat_hot_reg & ~done_hot_reg;
  assign eligible_upper = eligible & upper_reg;
  assign pick_upper = eligible_upper & (~eligible_upper + LOWEST);
  assign pick_any = eligible & (~eligible + LOWEST);
  assign found_upper = |eligible_upper;
  assign found_any = |eligible;
  assign grant_hot = found_upper ? pick_upper : pick_any;

  // granted carrier and its pointers
  always @(*) begin
    grant_carrier = {`CNR_CAR_W{1'b0}};
    grant_ring_rd = {(RING_W + 1) {1'b0}};
    grant_end_rd  = {(END_W + 1) {1'b0}};
    grant_pos     = {POS_W{1'b0}};
    grant_ring_wr = {(RING_W + 1) {1'b0}};
    grant_end_wr  = {(END_W + 1) {1'b0}};
    grant_window  = {END_W{1'b0}};
    upper_next    = {NUM_CARRIERS{1'b0}};
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
      if (grant_hot[c]) begin
        grant_carrier = grant_carrier | c[`CNR_CAR_W-1:0];
        grant_ring_rd = grant_ring_rd | rd_ptr_reg[c*(RING_W+1)+:RING_W+1];
        grant_end_rd  = grant_end_rd | end_rd_reg[c*(END_W+1)+:END_W+1];
        grant_pos     = grant_pos | hpos_reg[c*POS_W+:POS_W];
        grant_ring_wr = grant_ring_wr | ring_wr_ptr[c*(RING_W+1)+:RING_W+1];
        grant_end_wr  = grant_end_wr | end_wr_ptr[c*(END_W+1)+:END_W+1];
        grant_window  = grant_window | window_reg[c*END_W+:END_W];
      end
      if (c > 0) begin
        upper_next[c] = upper_next[c-1] | grant_hot[c-1];
      end
    end
  end

  // space for the beat in flight and its possible tlast report
  assign room = ({1'b0, out_count} + {3'd0, beat_valid_reg} < OUT_DEPTH[3:0]) &&
      ({1'b0, done_count} + {2'd0, out_count} + {4'd0, beat_valid_reg} < DONE_DEPTH[4:0]);
  assign grant = found_any && room && out_ready && done_in_ready;
  assign grant_mark = |(grant_hot & mark_due_reg);
  assign grant_index = grant_carrier[CIDX_W-1:0];
  assign beat_index = beat_carrier_reg[CIDX_W-1:0];

  // an end record keeps the ring write pointer after the symbols of its burst, a symbol of the same record
  // included
  assign end_ring_tag = ring_wr_ptr[end_wr_carrier*(RING_W+1)+:RING_W+1] + {{RING_W{1'b0}}, ring_wr_en};
  assign ring_store = {ring_wr_data[`CNR_SOFT_DATA_W+:LOW_W], ring_wr_data[`CNR_SOFT_DATA_W-1:0]};
  assign end_store = {end_wr_data[1+`CNR_QIDX_W+:LOW_W], end_ring_tag, end_wr_data[`CNR_QIDX_W:0]};
  assign unused_pos = ^{
    ring_wr_data[RING_DATA_W+:POS_W-LOW_W], end_wr_data[1+`CNR_QIDX_W+LOW_W+:POS_W-LOW_W]
  };

  cnr_ram_1r1w #(
      .WIDTH (RING_DATA_W),
      .DEPTH (RING_ENTRIES),
      .ADDR_W(CIDX_W + RING_W),
      .LANES (2)
  ) u_ring (
      .clk    (clk),
      .rd_en  (grant),
      .rd_addr({grant_index, grant_ring_rd[RING_W-1:0]}),
      .rd_data(ring_rd_data),
      .wr_en  (ring_wr_en),
      .wr_addr({ring_wr_carrier, ring_wr_slot}),
      .wr_data(ring_store)
  );

  cnr_ram_1r1w #(
      .WIDTH (END_DATA_W),
      .DEPTH (END_ENTRIES),
      .ADDR_W(CIDX_W + END_W),
      .LANES (2)
  ) u_ends (
      .clk    (clk),
      .rd_en  (grant),
      .rd_addr({grant_index, grant_end_rd[END_W-1:0]}),
      .rd_data(end_rd_data),
      .wr_en  (end_wr_en),
      .wr_addr({end_wr_carrier, end_wr_slot}),
      .wr_data(end_store)
  );

  // tag of every queue entry, written when the command is taken
  cnr_ram_1r1w #(
      .WIDTH (`CNR_TAG_W),
      .DEPTH (NUM_CARRIERS << END_W),
      .ADDR_W(CIDX_W + END_W),
      .LANES (4)
  ) u_tags (
      .clk    (clk),
      .rd_en  (grant),
      .rd_addr({grant_index, grant_window}),
      .rd_data(beat_tag),
      .wr_en  (tag_wr_en),
      .wr_addr({tag_wr_carrier, tag_wr_qidx}),
      .wr_data(tag_wr_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_hot_reg   <= {NUM_CARRIERS{1'b0}};
      done_hot_reg   <= {NUM_CARRIERS{1'b0}};
      has_beat_reg   <= {NUM_CARRIERS{1'b0}};
      mark_due_reg   <= {NUM_CARRIERS{1'b0}};
      upper_reg      <= {{(NUM_CARRIERS - 1) {1'b1}}, 1'b0};
    end else begin
      beat_valid_reg <= grant;
      beat_hot_reg   <= grant ? grant_hot : {NUM_CARRIERS{1'b0}};
      done_hot_reg   <= beat_hot_reg;
      has_beat_reg   <= has_beat;
      mark_due_reg   <= mark_due;
      if (grant) begin
        upper_reg <= upper_next;
      end
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      beat_carrier_reg <= grant_carrier;
      beat_pos_reg <= grant_pos;
      beat_ring_ne_reg <= (grant_ring_wr != grant_ring_rd);
      beat_end_ne_reg <= (grant_end_wr != grant_end_rd);
      beat_ring_rd_reg <= grant_ring_rd;
      beat_mark_reg <= grant_mark;
      beat_window_reg <= grant_window;
    end
  end

  // beat: a marker for a window without data, else the stored symbol at its position, else an erasure.
  // A marker takes no position, so the symbols of later windows wait behind it.
  assign ring_first = !beat_end_ne_reg || (end_rd_data[END_TAG+:RING_W+1] != beat_ring_rd_reg);
  assign beat_real = !beat_mark_reg && beat_ring_ne_reg && ring_first &&
      (ring_rd_data[RING_DATA_W-1:`CNR_SOFT_DATA_W] == beat_pos_reg[LOW_W-1:0]);
  assign beat_last = beat_mark_reg ||
      (beat_end_ne_reg && (end_rd_data[END_DATA_W-1:END_POS] == beat_pos_reg[LOW_W-1:0]));
  assign beat_abort = !beat_mark_reg && beat_last && end_rd_data[`CNR_QIDX_W];
  assign beat_qidx = beat_mark_reg ? {{(`CNR_QIDX_W - END_W) {1'b0}}, beat_window_reg} :
      end_rd_data[`CNR_QIDX_W-1:0];
  assign beat_word = {
    beat_real ? ring_rd_data[`CNR_SOFT_DATA_W-1:0] : {`CNR_SOFT_DATA_W{1'b0}},
    beat_tag,
    beat_mark_reg,
    beat_abort,
    !beat_real && !beat_abort && !beat_mark_reg,
    beat_carrier_reg,
    beat_last,
    beat_qidx
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      hpos_reg   <= {(NUM_CARRIERS * POS_W) {1'b0}};
      rd_ptr_reg <= {(NUM_CARRIERS * (RING_W + 1)) {1'b0}};
      end_rd_reg <= {(NUM_CARRIERS * (END_W + 1)) {1'b0}};
    end else if (beat_valid_reg && !beat_mark_reg) begin
      hpos_reg[beat_index*POS_W+:POS_W] <= beat_pos_reg + 1'b1;
      if (beat_real) begin
        rd_ptr_reg[beat_index*(RING_W+1)+:RING_W+1] <=
            rd_ptr_reg[beat_index*(RING_W+1)+:RING_W+1] + 1'b1;
      end
      if (beat_last) begin
        end_rd_reg[beat_index*(END_W+1)+:END_W+1] <=
            end_rd_reg[beat_index*(END_W+1)+:END_W+1] + 1'b1;
      end
    end
  end

  // the stream moves to the next window at every tlast, markers included
  always @(*) begin
    mark_next = mark_reg | mark_set;
    if (mark_wr_en) begin
      mark_next[{mark_wr_carrier, mark_wr_qidx}] = 1'b1;
    end
    if (beat_valid_reg && beat_mark_reg) begin
      mark_next[{beat_index, beat_window_reg}] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg <= {(NUM_CARRIERS * END_W) {1'b0}};
      mark_reg   <= {(NUM_CARRIERS * DEPTH) {1'b0}};
    end else begin
      mark_reg <= mark_next;
      if (beat_valid_reg && beat_last) begin
        window_reg[beat_index*END_W+:END_W] <= beat_window_reg + 1'b1;
      end
    end
  end

  cnr_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_valid_reg),
      .s_ready(out_ready),
      .s_data (beat_word),
      .m_valid(out_valid),
      .m_ready(m_axis_soft_tready),
      .m_data (out_word),
      .count  (out_count)
  );

  assign m_axis_soft_tvalid = rst_n && out_valid;
  assign m_axis_soft_tdata = out_word[BEAT_W-1-:`CNR_SOFT_DATA_W];
  assign m_axis_soft_tuser = out_word[`CNR_QIDX_W+1+:`CNR_SOFT_USER_W];
  assign m_axis_soft_tlast = out_word[`CNR_QIDX_W];
  assign out_qidx = out_word[`CNR_QIDX_W-1:0];

  // tlast reports once the beat is taken
  assign done_push = m_axis_soft_tvalid && m_axis_soft_tready && m_axis_soft_tlast;

  cnr_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(done_push),
      .s_ready(done_in_ready),
      .s_data ({m_axis_soft_tuser[`CNR_CAR_W-1:0], out_qidx}),
      .m_valid(done_valid),
      .m_ready(done_ready),
      .m_data ({done_carrier, done_qidx}),
      .count  (done_count)
  );

  assign ring_rd_ptr = rd_ptr_reg;

endmodule
