`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc_intake #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CMD_DEPTH = 16,
    parameter integer CAR_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    parameter integer SLOT_W = $clog2(2 * NUM_CARRIERS)
) (
    input wire clk,
    input wire rst_n,

    // soft beats
    input  wire                             s_axis_soft_tvalid,
    output wire                             s_axis_soft_tready,
    input  wire [`CNR_LDPC_SOFT_DATA_W-1:0] s_axis_soft_tdata,
    input  wire [`CNR_LDPC_SOFT_USER_W-1:0] s_axis_soft_tuser,
    input  wire                             s_axis_soft_tlast,

    // decode commands
    input  wire                       s_axis_cmd_tvalid,
    output wire                       s_axis_cmd_tready,
    input  wire [`CNR_LDPC_CMD_W-1:0] s_axis_cmd_tdata,

    // scales
    input wire [`CNR_LDPC_SCALE_W-1:0] scale_bpsk,
    input wire [`CNR_LDPC_SCALE_W-1:0] scale_qpsk,
    input wire [`CNR_LDPC_SCALE_W-1:0] scale_8psk,

    // pool write
    output wire                              pool_wr_en,
    output wire [                SLOT_W-1:0] pool_wr_slot,
    output wire [`CNR_LDPC_WORD_INDEX_W-1:0] pool_wr_word,
    output wire [ `CNR_LDPC_POOL_WORD_W-1:0] pool_wr_data,

    // ready queue
    input  wire                       queue_room,
    output wire                       cw_valid,
    output wire [`CNR_LDPC_ENT_W-1:0] cw_entry,
    output wire                       closure_valid,
    output wire [`CNR_LDPC_ENT_W-1:0] closure_entry,

    // slots loaded by the engines
    input wire [2*NUM_CARRIERS-1:0] slot_release,

    // counter events
    output wire       stat_burst,
    output wire       stat_orphan,
    output wire       stat_skipped,
    output wire       stat_rejected,
    output wire [1:0] stat_dropped_bits,

    output wire idle
);

  localparam integer CMD_ENTRY_W = 28;
  localparam integer WORD_W = `CNR_LDPC_WORD_INDEX_W;
  localparam [6:0] CARRIER_LIMIT = NUM_CARRIERS[6:0];
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_HEAD = 2'd1;
  localparam [1:0] STATE_ORPHAN = 2'd2;

  // burst context
  localparam integer CTX_W = 2 + `CNR_LDPC_TAG_W + `CNR_LDPC_COUNT_W + 2 * WORD_W + `CNR_LDPC_ERASURE_W + 1;

  // beat in the classify stage
  reg beat_valid_reg;
  reg [`CNR_LDPC_SOFT_DATA_W-1:0] beat_data_reg;
  reg [`CNR_LDPC_SOFT_USER_W-1:0] beat_user_reg;
  reg beat_last_reg;

  // slot flags
  reg [NUM_CARRIERS-1:0] filling_reg;
  reg [2*NUM_CARRIERS-1:0] waiting_reg;

  // classify stage outputs, registered into the pack pipeline
  reg op_valid_reg;
  reg op_llrs_reg;
  reg [1:0] op_bits_reg;
  reg op_erasure_reg;
  reg [`CNR_LDPC_SOFT_W-1:0] op_soft_i_reg;
  reg [`CNR_LDPC_SOFT_W-1:0] op_soft_q_reg;
  reg [`CNR_LDPC_MOD_W-1:0] op_modulation_reg;
  reg [`CNR_LDPC_SCALE_W-1:0] op_scale_reg;
  reg [CAR_W-1:0] op_carrier_reg;
  reg [SLOT_W-1:0] op_slot_reg;
  reg [WORD_W-1:0] op_word_reg;
  reg [WORD_W-1:0] op_pos_reg;
  reg op_write_reg;
  reg op_cw_valid_reg;
  reg [`CNR_LDPC_ENT_W-1:0] op_cw_entry_reg;
  reg op_closure_valid_reg;
  reg [`CNR_LDPC_ENT_W-1:0] op_closure_entry_reg;
  reg stat_burst_reg;
  reg stat_orphan_reg;
  reg stat_skipped_reg;
  reg [1:0] stat_dropped_reg;

  wire [5:0] in_carrier_field;
  wire [CAR_W-1:0] in_carrier;
  wire in_data;
  wire in_in_range;
  wire in_next_slot;
  wire in_slot_waits;
  wire accept;
  wire hold;
  wire rd_en;
  wire [CAR_W-1:0] rd_carrier;

  wire [5:0] beat_carrier_field;
  wire [CAR_W-1:0] beat_carrier;
  wire [`CNR_LDPC_TAG_W-1:0] beat_tag;
  wire beat_erasure;
  wire beat_abort;
  wire beat_no_data;
  wire beat_data;
  wire beat_in_range;
  wire beat_end;

  wire head_valid;
  wire [CMD_ENTRY_W-1:0] head_entry;
  wire [`CNR_LDPC_TAG_W-1:0] head_tag;
  wire [`CNR_LDPC_MOD_W-1:0] head_mod;
  wire [`CNR_LDPC_CODE_W-1:0] head_code;
  wire [`CNR_LDPC_COUNT_W-1:0] head_count;
  wire head_bad;
  wire [1:0] head_bits;
  wire [WORD_W-1:0] head_words;

  wire [CTX_W-1:0] ctx;
  wire [1:0] ctx_state;
  wire [`CNR_LDPC_TAG_W-1:0] ctx_tag;
  wire [`CNR_LDPC_COUNT_W-1:0] ctx_index;
  wire [WORD_W-1:0] ctx_word;
  wire [WORD_W-1:0] ctx_pos;
  wire [`CNR_LDPC_ERASURE_W-1:0] ctx_erasures;
  wire ctx_got_bits;

  wire reject_room;
  wire reject_valid;
  wire [`CNR_LDPC_REC_W-1:0] reject_record;
  wire cmd_pending;
  wire pack_busy;
  wire pack_closure_valid;
  wire [`CNR_LDPC_ENT_W-1:0] pack_closure_entry;

  // classify results
  reg next_hold;
  reg next_advance;
  reg next_handoff;
  reg [1:0] next_state;
  reg [`CNR_LDPC_TAG_W-1:0] next_tag;
  reg [`CNR_LDPC_COUNT_W-1:0] next_index;
  reg [WORD_W-1:0] next_word;
  reg [WORD_W-1:0] next_pos;
  reg [`CNR_LDPC_ERASURE_W-1:0] next_erasures;
  reg next_got_bits;
  reg next_llrs;
  reg next_write;
  reg next_cw;
  reg next_cw_trunc;
  reg [`CNR_LDPC_COUNT_W-1:0] next_cw_index;
  reg [`CNR_LDPC_ERASURE_W-1:0] next_cw_erasures;
  reg next_closure;
  reg [`CNR_LDPC_OUTCOME_W-1:0] next_outcome;
  reg [`CNR_LDPC_COUNT_W-1:0] next_closure_index;
  reg [`CNR_LDPC_COUNT_W-1:0] next_closure_count;
  reg [`CNR_LDPC_TAG_W-1:0] next_closure_tag;
  reg next_closure_cmd;
  reg next_burst;
  reg next_orphan;
  reg next_skipped;
  reg [1:0] next_dropped;
  reg close_head;
  reg [`CNR_LDPC_COUNT_W-1:0] first_missing;
  reg slot_waits;
  reg [WORD_W-1:0] fill_word;
  reg [WORD_W-1:0] fill_pos;

  // offered beat
  assign in_carrier_field = s_axis_soft_tuser[`CNR_LDPC_SOFT_CARRIER];
  assign in_carrier = in_carrier_field[CAR_W-1:0];
  assign in_data = !s_axis_soft_tuser[`CNR_LDPC_SOFT_ABORT] && !s_axis_soft_tuser[`CNR_LDPC_SOFT_NO_DATA];
  assign in_in_range = {1'b0, in_carrier_field} < CARRIER_LIMIT;

  // the slot that a data beat fills, after a handoff of the same carrier in the classify stage
  assign in_next_slot = filling_reg[in_carrier] ^ (beat_valid_reg && next_handoff && beat_carrier == in_carrier);
  assign in_slot_waits = in_in_range && in_data && waiting_reg[{in_carrier, in_next_slot}];

  assign s_axis_soft_tready = rst_n && !hold && queue_room && !in_slot_waits;
  assign accept = s_axis_soft_tvalid && s_axis_soft_tready;

  // a held beat reads its contexts again, after the write of its own classify cycle
  assign hold = beat_valid_reg && next_hold;
  assign rd_en = accept || hold;
  assign rd_carrier = hold ? beat_carrier : in_carrier;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else if (!hold) begin
      beat_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      beat_data_reg <= s_axis_soft_tdata;
      beat_user_reg <= s_axis_soft_tuser;
      beat_last_reg <= s_axis_soft_tlast;
    end
  end

  assign beat_carrier_field = beat_user_reg[`CNR_LDPC_SOFT_CARRIER];
  assign beat_carrier = beat_carrier_field[CAR_W-1:0];
  assign beat_tag = beat_user_reg[`CNR_LDPC_SOFT_TAG];
  assign beat_erasure = beat_user_reg[`CNR_LDPC_SOFT_ERASURE];
  assign beat_abort = beat_user_reg[`CNR_LDPC_SOFT_ABORT];
  assign beat_no_data = beat_user_reg[`CNR_LDPC_SOFT_NO_DATA];
  assign beat_data = !beat_abort && !beat_no_data;
  assign beat_in_range = {1'b0, beat_carrier_field} < CARRIER_LIMIT;

  // abort beats and no-data markers end their burst even without tlast
  assign beat_end = beat_last_reg || beat_abort || beat_no_data;

  // command queues
  cnr_ldpc_intake_cmd #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CMD_DEPTH   (CMD_DEPTH),
      .CAR_W       (CAR_W),
      .CMD_ENTRY_W (CMD_ENTRY_W)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_cmd_tvalid(s_axis_cmd_tvalid),
      .s_axis_cmd_tready(s_axis_cmd_tready),
      .s_axis_cmd_tdata (s_axis_cmd_tdata),
      .reject_room      (reject_room),
      .reject_valid     (reject_valid),
      .reject_record    (reject_record),
      .cmd_rejected     (stat_rejected),
      .rd_en            (rd_en),
      .rd_held          (hold),
      .rd_carrier       (rd_carrier),
      .head_valid       (head_valid),
      .head_entry       (head_entry),
      .advance          (beat_valid_reg && next_advance),
      .advance_carrier  (beat_carrier),
      .pending          (cmd_pending)
  );

  assign head_tag = head_entry[15:0];
  assign head_mod = head_entry[17:16];
  assign head_code = head_entry[21:18];
  assign head_count = head_entry[26:22];
  assign head_bad = head_entry[27];

  assign head_bits = (head_mod == `CNR_LDPC_MOD_BPSK) ? 2'd1 : (head_mod == `CNR_LDPC_MOD_QPSK) ? 2'd2 : 2'd3;

  // pool words of a codeword, N / 48 = Z / 2
  assign head_words = (head_code[`CNR_LDPC_CODE_LIFT] == `CNR_LDPC_LIFT_24) ? 6'd12 :
      (head_code[`CNR_LDPC_CODE_LIFT] == `CNR_LDPC_LIFT_48) ? 6'd24 : 6'd48;

  // burst context
  cnr_context_ram #(
      .WIDTH       (CTX_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W)
  ) u_context (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (rd_en),
      .rd_carrier(rd_carrier),
      .rd_data   (ctx),
      .wr_en     (beat_valid_reg && beat_in_range),
      .wr_carrier(beat_carrier),
      .wr_data   ({next_got_bits, next_erasures, next_pos, next_word, next_index, next_tag, next_state})
  );

  assign {ctx_got_bits, ctx_erasures, ctx_pos, ctx_word, ctx_index, ctx_tag, ctx_state} = ctx;

  // classify
  always @(*) begin
    next_hold = 1'b0;
    next_advance = 1'b0;
    next_handoff = 1'b0;
    next_state = ctx_state;
    next_tag = ctx_tag;
    next_index = ctx_index;
    next_word = ctx_word;
    next_pos = ctx_pos;
    next_erasures = ctx_erasures;
    next_got_bits = ctx_got_bits;
    next_llrs = 1'b0;
    next_write = 1'b0;
    next_cw = 1'b0;
    next_cw_trunc = 1'b0;
    next_cw_index = ctx_index;
    next_cw_erasures = ctx_erasures;
    next_closure = 1'b0;
    next_outcome = `CNR_LDPC_NOT_RECEIVED;
    next_closure_index = {`CNR_LDPC_COUNT_W{1'b0}};
    next_closure_count = 5'd1;
    next_closure_tag = ctx_tag;
    next_closure_cmd = 1'b1;
    next_burst = 1'b0;
    next_orphan = 1'b0;
    next_skipped = 1'b0;
    next_dropped = 2'd0;
    close_head = 1'b0;
    first_missing = ctx_index;
    slot_waits = waiting_reg[{beat_carrier, filling_reg[beat_carrier]}];
    fill_word = ctx_word;
    fill_pos = ctx_pos;

    if (!beat_in_range) begin
      next_dropped = {1'b0, beat_data};
    end else if (ctx_state != STATE_IDLE && beat_tag != ctx_tag) begin
      // tag change without tlast, the open burst closes first and the beat is taken in the next cycle
      next_hold = 1'b1;
      if (ctx_state == STATE_ORPHAN) begin
        next_closure = 1'b1;
        next_outcome = `CNR_LDPC_ORPHAN;
        next_closure_cmd = 1'b0;
        next_orphan = 1'b1;
        next_state = STATE_IDLE;
      end else begin
        close_head = 1'b1;
      end
    end else if (ctx_state == STATE_ORPHAN) begin
      next_dropped = {1'b0, beat_data};
      if (beat_end) begin
        next_closure = 1'b1;
        next_outcome = `CNR_LDPC_ORPHAN;
        next_closure_cmd = 1'b0;
        next_orphan = 1'b1;
        next_state = STATE_IDLE;
      end
    end else if (ctx_state == STATE_HEAD || (head_valid && beat_tag == head_tag)) begin
      if (ctx_state == STATE_IDLE) begin
        next_state = STATE_HEAD;
        next_tag = beat_tag;
        next_index = {`CNR_LDPC_COUNT_W{1'b0}};
        next_word = {WORD_W{1'b0}};
        next_pos = {WORD_W{1'b0}};
        next_erasures = {`CNR_LDPC_ERASURE_W{1'b0}};
        next_got_bits = 1'b0;
      end

      if (head_bad) begin
        next_dropped  = beat_data ? ((head_mod == 2'd3) ? 2'd1 : head_bits) : 2'd0;
        next_got_bits = next_got_bits || beat_data;
        if (beat_end) begin
          next_closure = 1'b1;
          next_outcome = `CNR_LDPC_REJECTED;
          next_burst   = next_got_bits;
          next_advance = 1'b1;
          next_state   = STATE_IDLE;
        end
      end else if (beat_abort) begin
        next_closure = (next_index < head_count);
        next_outcome = `CNR_LDPC_ABORTED;
        next_closure_index = next_index;
        next_closure_count = head_count - next_index;
        next_burst = next_got_bits;
        next_advance = 1'b1;
        next_state = STATE_IDLE;
        next_word = {WORD_W{1'b0}};
        next_pos = {WORD_W{1'b0}};
      end else if (beat_no_data && !next_got_bits) begin
        next_closure = 1'b1;
        next_outcome = `CNR_LDPC_NOT_RECEIVED;
        next_closure_index = {`CNR_LDPC_COUNT_W{1'b0}};
        next_closure_count = head_count;
        next_skipped = 1'b1;
        next_advance = 1'b1;
        next_state = STATE_IDLE;
      end else begin
        if (beat_data) begin
          if (next_index >= head_count) begin
            next_dropped = head_bits;
          end else if (slot_waits) begin
            // only after a held beat, whose close handed over the slot that it now needs
            next_hold = 1'b1;
          end else begin
            next_llrs = 1'b1;
            next_got_bits = 1'b1;
            if (beat_erasure) begin
              next_erasures = next_erasures + {{(`CNR_LDPC_ERASURE_W - 2) {1'b0}}, head_bits};
            end
            fill_word = next_word;
            fill_pos  = next_pos;
            next_pos  = next_pos + {{(WORD_W - 2) {1'b0}}, head_bits};
            if (next_pos == `CNR_LDPC_POOL_LLRS) begin
              next_write = 1'b1;
              next_pos   = {WORD_W{1'b0}};
              next_word  = next_word + 1'b1;
              if (next_word == head_words) begin
                next_cw = 1'b1;
                next_cw_index = next_index;
                next_cw_erasures = next_erasures;
                next_handoff = 1'b1;
                next_index = next_index + 1'b1;
                next_word = {WORD_W{1'b0}};
                next_erasures = {`CNR_LDPC_ERASURE_W{1'b0}};
              end
            end
          end
        end
        if (beat_end && !next_hold) begin
          close_head = 1'b1;
        end
      end
    end else begin
      next_dropped = {1'b0, beat_data};
      if (beat_end) begin
        next_closure = 1'b1;
        next_outcome = `CNR_LDPC_ORPHAN;
        next_closure_cmd = 1'b0;
        next_closure_tag = beat_tag;
        next_orphan = 1'b1;
      end else begin
        next_state = STATE_ORPHAN;
        next_tag   = beat_tag;
      end
    end

    // close of the head's burst by its tlast or by a tag change
    if (close_head) begin
      next_advance = 1'b1;
      next_state   = STATE_IDLE;
      if (head_bad) begin
        next_closure = 1'b1;
        next_outcome = `CNR_LDPC_REJECTED;
        next_burst   = next_got_bits;
      end else begin
        next_burst = next_got_bits;
        next_skipped = !next_got_bits;
        first_missing = next_index;
        if (next_index < head_count && (next_word != {WORD_W{1'b0}} || next_pos != {WORD_W{1'b0}})) begin
          next_write = next_write || (next_pos != {WORD_W{1'b0}});
          next_cw = 1'b1;
          next_cw_trunc = 1'b1;
          next_cw_index = next_index;
          next_cw_erasures = next_erasures;
          next_handoff = 1'b1;
          first_missing = next_index + 1'b1;
        end
        next_closure = (first_missing < head_count);
        next_outcome = `CNR_LDPC_NOT_RECEIVED;
        next_closure_index = first_missing;
        next_closure_count = head_count - first_missing;
        next_index = {`CNR_LDPC_COUNT_W{1'b0}};
        next_word = {WORD_W{1'b0}};
        next_pos = {WORD_W{1'b0}};
        next_erasures = {`CNR_LDPC_ERASURE_W{1'b0}};
      end
    end
  end

  // slot flags
  always @(posedge clk) begin
    if (!rst_n) begin
      filling_reg <= {NUM_CARRIERS{1'b0}};
      waiting_reg <= {(2 * NUM_CARRIERS) {1'b0}};
    end else begin
      waiting_reg <= waiting_reg & ~slot_release;
      if (beat_valid_reg && next_handoff) begin
        filling_reg[beat_carrier] <= !filling_reg[beat_carrier];
        waiting_reg[{beat_carrier, filling_reg[beat_carrier]}] <= 1'b1;
      end
    end
  end

  // operation for the pack pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
      op_llrs_reg <= 1'b0;
      op_write_reg <= 1'b0;
      op_cw_valid_reg <= 1'b0;
      op_closure_valid_reg <= 1'b0;
      stat_burst_reg <= 1'b0;
      stat_orphan_reg <= 1'b0;
      stat_skipped_reg <= 1'b0;
      stat_dropped_reg <= 2'd0;
    end else begin
      op_valid_reg <= beat_valid_reg && (next_llrs || next_write || next_cw || next_closure);
      op_llrs_reg <= beat_valid_reg && next_llrs;
      op_write_reg <= beat_valid_reg && next_write;
      op_cw_valid_reg <= beat_valid_reg && next_cw;
      op_closure_valid_reg <= beat_valid_reg && next_closure;
      stat_burst_reg <= beat_valid_reg && next_burst;
      stat_orphan_reg <= beat_valid_reg && next_orphan;
      stat_skipped_reg <= beat_valid_reg && next_skipped;
      stat_dropped_reg <= beat_valid_reg ? next_dropped : 2'd0;
    end
  end

  always @(posedge clk) begin
    op_bits_reg <= head_bits;
    op_erasure_reg <= beat_erasure;
    op_soft_i_reg <= beat_data_reg[`CNR_LDPC_SOFT_I];
    op_soft_q_reg <= beat_data_reg[`CNR_LDPC_SOFT_Q];
    op_modulation_reg <= head_mod;
    op_scale_reg <= (head_mod == `CNR_LDPC_MOD_BPSK) ? scale_bpsk :
        (head_mod == `CNR_LDPC_MOD_QPSK) ? scale_qpsk : scale_8psk;
    op_carrier_reg <= beat_carrier;
    op_slot_reg <= {beat_carrier, filling_reg[beat_carrier]};
    op_word_reg <= fill_word;
    op_pos_reg <= fill_pos;
    op_cw_entry_reg <= {
      {`CNR_LDPC_ENT_SLOT_W - SLOT_W{1'b0}},
      beat_carrier,
      filling_reg[beat_carrier],
      5'd1,
      `CNR_LDPC_DECODED,
      1'b0,
      next_cw_erasures,
      next_cw_trunc,
      head_mod,
      head_code,
      next_cw_index == head_count - 1'b1,
      next_cw_index,
      head_tag,
      {(`CNR_LDPC_CARRIER_FIELD_W - CAR_W) {1'b0}},
      beat_carrier
    };
    op_closure_entry_reg <= {
      {`CNR_LDPC_ENT_SLOT_W{1'b0}},
      next_closure_count,
      next_outcome,
      1'b1,
      {`CNR_LDPC_ERASURE_W{1'b0}},
      1'b0,
      next_closure_cmd ? head_mod : 2'd0,
      next_closure_cmd ? head_code : 4'd0,
      1'b1,
      next_closure_index,
      next_closure_cmd ? head_tag : next_closure_tag,
      {(`CNR_LDPC_CARRIER_FIELD_W - CAR_W) {1'b0}},
      beat_carrier
    };
  end

  cnr_ldpc_intake_pack #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W),
      .SLOT_W      (SLOT_W)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .op_valid        (op_valid_reg),
      .op_llrs         (op_llrs_reg),
      .op_bits         (op_bits_reg),
      .op_erasure      (op_erasure_reg),
      .op_soft_i       (op_soft_i_reg),
      .op_soft_q       (op_soft_q_reg),
      .op_modulation   (op_modulation_reg),
      .op_scale        (op_scale_reg),
      .op_carrier      (op_carrier_reg),
      .op_slot         (op_slot_reg),
      .op_word         (op_word_reg),
      .op_pos          (op_pos_reg),
      .op_write        (op_write_reg),
      .op_cw_valid     (op_cw_valid_reg),
      .op_cw_entry     (op_cw_entry_reg),
      .op_closure_valid(op_closure_valid_reg),
      .op_closure_entry(op_closure_entry_reg),
      .pool_wr_en      (pool_wr_en),
      .pool_wr_slot    (pool_wr_slot),
      .pool_wr_word    (pool_wr_word),
      .pool_wr_data    (pool_wr_data),
      .cw_valid        (cw_valid),
      .cw_entry        (cw_entry),
      .closure_valid   (pack_closure_valid),
      .closure_entry   (pack_closure_entry),
      .busy            (pack_busy)
  );

  // a command for a carrier out of range takes the closure lane when the pipeline leaves it free
  assign reject_room = queue_room && !pack_closure_valid;
  assign closure_valid = pack_closure_valid || reject_valid;
  assign closure_entry = pack_closure_valid ? pack_closure_entry : {
    {`CNR_LDPC_ENT_SLOT_W{1'b0}}, 5'd1, `CNR_LDPC_REJECTED, 1'b1, reject_record
  };

  assign stat_burst = stat_burst_reg;
  assign stat_orphan = stat_orphan_reg;
  assign stat_skipped = stat_skipped_reg;
  assign stat_dropped_bits = stat_dropped_reg;
  assign idle = !beat_valid_reg && !op_valid_reg && !pack_busy && !cmd_pending && (waiting_reg == {(2 * NUM_CARRIERS) {1'b0}});

endmodule
