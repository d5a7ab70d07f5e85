`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc_sched #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer NUM_ENGINES = 2,
    parameter integer CAR_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    parameter integer SLOT_W = $clog2(2 * NUM_CARRIERS),
    parameter integer QUEUE_DEPTH = 2 * NUM_CARRIERS + 32,
    parameter integer ROOM_RESERVE = 24
) (
    input wire clk,
    input wire rst_n,

    // entries from the intake
    input  wire                       cw_valid,
    input  wire [`CNR_LDPC_ENT_W-1:0] cw_entry,
    input  wire                       closure_valid,
    input  wire [`CNR_LDPC_ENT_W-1:0] closure_entry,
    output wire                       queue_room,

    input wire [`CNR_LDPC_ITER_W-1:0] max_iter,

    // runs to the engines
    output wire [     NUM_ENGINES-1:0] run_valid,
    input  wire [     NUM_ENGINES-1:0] run_ready,
    output wire [`CNR_LDPC_CODE_W-1:0] run_code,
    output wire [                 2:0] run_count,
    output wire [`CNR_LDPC_ITER_W-1:0] run_max_iter,
    output wire [        4*SLOT_W-1:0] run_slots,

    // runs and closures to the output, in dispatch order
    output wire                       dispatch_valid,
    input  wire                       dispatch_ready,
    output wire [`CNR_LDPC_DSP_W-1:0] dispatch_record,

    output wire idle
);

  localparam integer Q = QUEUE_DEPTH;
  localparam integer AHEAD_W = $clog2(Q + 1);
  localparam integer USED_W = $clog2(Q + 1);
  localparam integer ENGINE_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam [8:0] CARRIER_LIMIT = NUM_CARRIERS[8:0];
  localparam integer ROOM = Q - ROOM_RESERVE;
  localparam [USED_W:0] ROOM_LIMIT = ROOM[USED_W:0];
  localparam [1:0] SEL_IDLE = 2'd0;
  localparam [1:0] SEL_GATHER = 2'd1;
  localparam [1:0] SEL_DISPATCH = 2'd2;
  localparam [1:0] SEL_MATCH = 2'd3;

  integer i;
  integer c;
  integer g;

  // ready queue, oldest at index 0
  reg [`CNR_LDPC_ENT_W-1:0] entry_reg[0:Q-1];
  reg [Q-1:0] valid_reg;
  reg [AHEAD_W-1:0] ahead_reg[0:Q-1];
  reg [USED_W-1:0] used_reg;
  reg [AHEAD_W-1:0] pending_reg[0:NUM_CARRIERS-1];
  reg room_reg;

  // run selection
  reg [1:0] state_reg;
  reg [Q-1:0] picked_reg;
  reg [Q-1:0] code_match_reg;
  reg [`CNR_LDPC_ENT_W-1:0] run_entry_reg[0:3];
  reg [2:0] run_count_reg;
  reg [2:0] run_limit_reg;
  reg [`CNR_LDPC_CODE_W-1:0] run_code_reg;
  reg [`CNR_LDPC_NUMBER_W-1:0] number_reg;

  reg [Q-1:0] candidate;
  reg [Q-1:0] closure_candidate;
  reg [Q-1:0] cw_candidate;
  reg [Q-1:0] match;
  reg [Q-1:0] hole;
  reg [Q-1:0] remove;
  reg [Q-1:0] shift;
  reg [Q-1:0] behind;
  reg closure_found;
  reg [Q-1:0] closure_onehot;
  reg cw_found;
  reg [Q-1:0] cw_onehot;
  reg match_found;
  reg [Q-1:0] match_onehot;
  reg hole_found;
  reg [Q-1:0] hole_below;
  reg [Q-1:0] pick_onehot;
  reg start_run;
  reg take_closure;
  reg run_accept;
  reg [NUM_ENGINES-1:0] engine_pick;
  reg [ENGINE_W-1:0] engine_index;
  reg engine_ready;
  reg collapse;
  reg [2:0] lift_limit;
  reg [`CNR_LDPC_CODE_W-1:0] oldest_code;
  wire unused_bits;
  reg [`CNR_LDPC_ENT_W-1:0] pick_entry;
  reg [`CNR_LDPC_ENT_W-1:0] closure_entry_sel;
  reg [`CNR_LDPC_ENT_SLOT_W-1:0] slot_field;

  reg [NUM_CARRIERS-1:0] carrier_removed;
  reg [NUM_CARRIERS-1:0] carrier_removed_reg;
  reg [NUM_CARRIERS-1:0] carrier_cw_in;
  reg [NUM_CARRIERS-1:0] carrier_closure_in;
  reg [AHEAD_W-1:0] pending_after[0:NUM_CARRIERS-1];
  reg [`CNR_LDPC_ENT_W-1:0] entry_next[0:Q-1];
  reg [Q-1:0] valid_next;
  reg [AHEAD_W-1:0] ahead_next[0:Q-1];
  reg [AHEAD_W-1:0] ahead_kept[0:Q-1];
  reg [USED_W-1:0] used_after;
  reg [USED_W-1:0] insert_at;
  reg [AHEAD_W-1:0] cw_ahead;
  reg [AHEAD_W-1:0] closure_ahead;
  reg [`CNR_LDPC_DSP_RECS] run_records;
  reg [4*SLOT_W-1:0] slots;
  reg [`CNR_LDPC_DSP_W-1:0] record;

  wire cw_ordered;
  wire closure_ordered;
  wire [CAR_W-1:0] cw_carrier;
  wire [CAR_W-1:0] closure_carrier;

  // ones at and below each position, a parallel prefix of log2 Q levels
  function [Q-1:0] prefix_or;
    input [Q-1:0] bits;
    integer step;
    begin
      prefix_or = bits;
      for (step = 1; step < Q; step = step * 2) begin
        prefix_or = prefix_or | (prefix_or << step);
      end
    end
  endfunction

  // the lowest one of a vector, as a one-hot vector
  function [Q-1:0] first_one;
    input [Q-1:0] bits;
    begin
      first_one = bits & ~(prefix_or(bits) << 1);
    end
  endfunction

  function is_ordered;
    input [`CNR_LDPC_CARRIER_FIELD_W-1:0] carrier;
    begin
      is_ordered = {1'b0, carrier} < CARRIER_LIMIT;
    end
  endfunction

  // entries at the selected positions, a codeword picked for the run is kept in its own register
  always @(*) begin
    pick_onehot = (state_reg == SEL_IDLE) ? cw_onehot : match_onehot;
    pick_entry = {`CNR_LDPC_ENT_W{1'b0}};
    closure_entry_sel = {`CNR_LDPC_ENT_W{1'b0}};
    for (i = 0; i < Q; i = i + 1) begin
      pick_entry = pick_entry | ({`CNR_LDPC_ENT_W{pick_onehot[i]}} & entry_reg[i]);
      closure_entry_sel = closure_entry_sel | ({`CNR_LDPC_ENT_W{closure_onehot[i]}} & entry_reg[i]);
    end
  end

  // candidates: every older entry of the carrier has left
  always @(*) begin
    for (i = 0; i < Q; i = i + 1) begin
      candidate[i] = valid_reg[i] && (ahead_reg[i] == {AHEAD_W{1'b0}});
      closure_candidate[i] = candidate[i] && entry_reg[i][`CNR_LDPC_ENT_CLOSURE];
      cw_candidate[i] = candidate[i] && !entry_reg[i][`CNR_LDPC_ENT_CLOSURE];
      match[i] = cw_candidate[i] && !picked_reg[i] && code_match_reg[i];
      hole[i] = !valid_reg[i] && (i < used_reg);
    end
    closure_onehot = first_one(closure_candidate);
    cw_onehot = first_one(cw_candidate);
    match_onehot = first_one(match);
    closure_found = (closure_candidate != {Q{1'b0}});
    cw_found = (cw_candidate != {Q{1'b0}});
    match_found = (match != {Q{1'b0}});
    hole_found = (hole != {Q{1'b0}});
    hole_below = prefix_or(hole);

    engine_pick = {NUM_ENGINES{1'b0}};
    engine_index = {ENGINE_W{1'b0}};
    engine_ready = 1'b0;
    for (g = NUM_ENGINES - 1; g >= 0; g = g - 1) begin
      if (run_ready[g]) begin
        engine_index = g[ENGINE_W-1:0];
        engine_ready = 1'b1;
      end
    end
    if (engine_ready) begin
      engine_pick[engine_index] = 1'b1;
    end

    oldest_code = pick_entry[`CNR_LDPC_REC_CODE];
    case (oldest_code[`CNR_LDPC_CODE_LIFT])
      `CNR_LDPC_LIFT_24: lift_limit = 3'd4;
      `CNR_LDPC_LIFT_48: lift_limit = 3'd2;
      default: lift_limit = 3'd1;
    endcase

    // a closure leaves as soon as it is its carrier's oldest entry, a run waits for an engine
    start_run = (state_reg == SEL_IDLE) && cw_found && engine_ready;
    run_accept = (state_reg == SEL_DISPATCH) && dispatch_ready && engine_ready;
    take_closure = (state_reg != SEL_DISPATCH) && closure_found && dispatch_ready;
    collapse = hole_found && (state_reg == SEL_IDLE) && !start_run;
  end

  // removals, taken at the old positions before the collapse
  // The older-entry counts of a removed entry's carrier drop one cycle later, to keep the oldest-closure
  // search off the count update. A count that is one too high for a cycle only delays a dispatch.
  always @(*) begin
    remove = {Q{1'b0}};
    carrier_removed = {NUM_CARRIERS{1'b0}};
    if (run_accept) begin
      remove = picked_reg;
      for (g = 0; g < 4; g = g + 1) begin
        if (g < run_count_reg) begin
          carrier_removed[run_entry_reg[g][CAR_W-1:0]] = 1'b1;
        end
      end
    end
    if (take_closure) begin
      remove = remove | closure_onehot;
      if (is_ordered(closure_entry_sel[`CNR_LDPC_REC_CARRIER])) begin
        carrier_removed[closure_entry_sel[CAR_W-1:0]] = 1'b1;
      end
    end

    for (i = 0; i < Q; i = i + 1) begin
      ahead_kept[i] = ahead_reg[i];
      if (valid_reg[i] && is_ordered(
              entry_reg[i][`CNR_LDPC_REC_CARRIER]
          ) && carrier_removed_reg[entry_reg[i][CAR_W-1:0]] && ahead_reg[i] != {AHEAD_W{1'b0}}) begin
        ahead_kept[i] = ahead_reg[i] - 1'b1;
      end
    end

    for (i = 0; i < Q; i = i + 1) begin
      behind[i] = collapse && hole_below[i];
    end
    shift = behind;
  end

  // insertion behind the last used position, the slot first
  assign cw_ordered = is_ordered(cw_entry[`CNR_LDPC_REC_CARRIER]);
  assign closure_ordered = is_ordered(closure_entry[`CNR_LDPC_REC_CARRIER]);
  assign cw_carrier = cw_entry[CAR_W-1:0];
  assign closure_carrier = closure_entry[CAR_W-1:0];

  always @(*) begin
    carrier_cw_in = {NUM_CARRIERS{1'b0}};
    carrier_closure_in = {NUM_CARRIERS{1'b0}};
    if (cw_valid && cw_ordered) begin
      carrier_cw_in[cw_carrier] = 1'b1;
    end
    if (closure_valid && closure_ordered) begin
      carrier_closure_in[closure_carrier] = 1'b1;
    end
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
      pending_after[c] = pending_reg[c] - {{(AHEAD_W - 1) {1'b0}}, carrier_removed_reg[c]};
    end
    cw_ahead = pending_after[cw_carrier];
    closure_ahead = pending_after[closure_carrier] +
        {{(AHEAD_W - 1) {1'b0}}, cw_valid && cw_ordered && cw_carrier == closure_carrier};
    if (!closure_ordered) begin
      closure_ahead = {AHEAD_W{1'b0}};
    end
    if (!cw_ordered) begin
      cw_ahead = {AHEAD_W{1'b0}};
    end

    used_after = used_reg - {{(USED_W - 1) {1'b0}}, collapse};
    insert_at  = used_after;

    for (i = 0; i < Q; i = i + 1) begin
      entry_next[i] = entry_reg[i];
      valid_next[i] = valid_reg[i] && !remove[i];
      ahead_next[i] = ahead_kept[i];
    end
    for (i = 0; i < Q - 1; i = i + 1) begin
      if (shift[i]) begin
        entry_next[i] = entry_reg[i+1];
        valid_next[i] = valid_reg[i+1] && !remove[i+1];
        ahead_next[i] = ahead_kept[i+1];
      end
    end
    if (shift[Q-1]) begin
      valid_next[Q-1] = 1'b0;
    end
    for (i = 0; i < Q; i = i + 1) begin
      if (cw_valid && insert_at == i[USED_W-1:0]) begin
        entry_next[i] = cw_entry;
        valid_next[i] = 1'b1;
        ahead_next[i] = cw_ahead;
      end
      if (closure_valid && insert_at + {{(USED_W - 1) {1'b0}}, cw_valid} == i[USED_W-1:0]) begin
        entry_next[i] = closure_entry;
        valid_next[i] = 1'b1;
        ahead_next[i] = closure_ahead;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < Q; i = i + 1) begin
      entry_reg[i] <= entry_next[i];
      ahead_reg[i] <= ahead_next[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Q{1'b0}};
      carrier_removed_reg <= {NUM_CARRIERS{1'b0}};
      used_reg <= {USED_W{1'b0}};
      room_reg <= 1'b0;
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        pending_reg[c] <= {AHEAD_W{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      carrier_removed_reg <= carrier_removed;
      used_reg <= used_after + {{(USED_W - 1) {1'b0}}, cw_valid} + {{(USED_W - 1) {1'b0}}, closure_valid};
      room_reg <= ({1'b0, used_reg} <= ROOM_LIMIT);
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        pending_reg[c] <= pending_after[c] + {{(AHEAD_W - 1) {1'b0}}, carrier_cw_in[c]} +
            {{(AHEAD_W - 1) {1'b0}}, carrier_closure_in[c]};
      end
    end
  end

  // entries of the run's code, compared one cycle ahead of the gather, which waits that cycle in SEL_MATCH;
  // an entry that enters meanwhile is not yet valid here and is only left out of this run
  always @(posedge clk) begin
    for (i = 0; i < Q; i = i + 1) begin
      code_match_reg[i] <= valid_reg[i] && (entry_reg[i][`CNR_LDPC_REC_CODE] == run_code_reg);
    end
  end

  // run selection, the oldest ready codeword and then more of its code, one a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= SEL_IDLE;
      picked_reg <= {Q{1'b0}};
      run_count_reg <= 3'd0;
      run_limit_reg <= 3'd1;
      run_code_reg <= {`CNR_LDPC_CODE_W{1'b0}};
      number_reg <= {`CNR_LDPC_NUMBER_W{1'b0}};
      for (g = 0; g < 4; g = g + 1) begin
        run_entry_reg[g] <= {`CNR_LDPC_ENT_W{1'b0}};
      end
    end else begin
      if (take_closure || run_accept) begin
        number_reg <= number_reg + 1'b1;
      end
      case (state_reg)
        SEL_IDLE: begin
          if (start_run) begin
            state_reg <= (lift_limit == 3'd1) ? SEL_DISPATCH : SEL_MATCH;
            picked_reg <= cw_onehot;
            run_entry_reg[0] <= pick_entry;
            run_count_reg <= 3'd1;
            run_limit_reg <= lift_limit;
            run_code_reg <= pick_entry[`CNR_LDPC_REC_CODE];
          end
        end
        SEL_MATCH: state_reg <= SEL_GATHER;
        SEL_GATHER: begin
          if (match_found) begin
            picked_reg <= picked_reg | match_onehot;
            run_entry_reg[run_count_reg[1:0]] <= pick_entry;
            run_count_reg <= run_count_reg + 1'b1;
          end
          if (!match_found || run_count_reg + 1'b1 == run_limit_reg) begin
            state_reg <= SEL_DISPATCH;
          end
        end
        default: begin
          if (run_accept) begin
            state_reg  <= SEL_IDLE;
            picked_reg <= {Q{1'b0}};
          end
        end
      endcase
    end
  end

  // run and dispatch records
  always @(*) begin
    run_records = {4 * `CNR_LDPC_REC_W{1'b0}};
    slot_field = {`CNR_LDPC_ENT_SLOT_W{1'b0}};
    slots = {4 * SLOT_W{1'b0}};
    for (g = 0; g < 4; g = g + 1) begin
      if (g < run_count_reg) begin
        run_records[g*`CNR_LDPC_REC_W+:`CNR_LDPC_REC_W] = run_entry_reg[g][`CNR_LDPC_ENT_REC];
        slot_field = run_entry_reg[g][`CNR_LDPC_ENT_SLOT];
        slots[g*SLOT_W+:SLOT_W] = slot_field[SLOT_W-1:0];
      end
    end

    record = {`CNR_LDPC_DSP_W{1'b0}};
    record[`CNR_LDPC_DSP_NUMBER] = number_reg;
    if (run_accept) begin
      record[`CNR_LDPC_DSP_RECS] = run_records;
      record[`CNR_LDPC_DSP_ENGINE] = {{(2 - ENGINE_W) {1'b0}}, engine_index};
      record[`CNR_LDPC_DSP_RUN_COUNT] = run_count_reg;
    end else begin
      record[`CNR_LDPC_DSP_RECS] = {{(3 * `CNR_LDPC_REC_W) {1'b0}}, closure_entry_sel[`CNR_LDPC_ENT_REC]};
      record[`CNR_LDPC_DSP_CLOSURE] = 1'b1;
      record[`CNR_LDPC_DSP_OUTCOME] = closure_entry_sel[`CNR_LDPC_ENT_OUTCOME];
      record[`CNR_LDPC_DSP_COUNT] = closure_entry_sel[`CNR_LDPC_ENT_COUNT];
    end
  end

  assign run_valid = (state_reg == SEL_DISPATCH && dispatch_ready) ? engine_pick : {NUM_ENGINES{1'b0}};
  assign run_code = run_code_reg;
  assign run_count = run_count_reg;
  assign run_max_iter = max_iter;
  assign run_slots = slots;

  assign dispatch_valid = take_closure || run_accept;
  assign dispatch_record = record;
  assign queue_room = room_reg;
  assign unused_bits = ^{oldest_code, slot_field, pick_entry, closure_entry_sel};
  assign idle = (valid_reg == {Q{1'b0}}) && (state_reg == SEL_IDLE);

endmodule
