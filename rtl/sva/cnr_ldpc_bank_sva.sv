`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

// Bounds are counted in cycles in which both sinks are ready. Their defaults only catch a hang, and the bank
// proof sets them from its engine delay.
`ifndef CNR_LDPC_STATUS_BOUND
`define CNR_LDPC_STATUS_BOUND 65535
`endif
`ifndef CNR_LDPC_DISPATCH_BOUND
`define CNR_LDPC_DISPATCH_BOUND 65535
`endif
`ifndef CNR_LDPC_RETURN_BOUND
`define CNR_LDPC_RETURN_BOUND 65535
`endif

// The checker follows every carrier's stream as the interface rules close commands and orphan bursts, and
// counts the closures that still owe status beats.
module cnr_ldpc_bank_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer NUM_ENGINES = 2,
    parameter integer CMD_DEPTH = 16,
    parameter integer SLOT_W = 6,
    parameter integer STATUS_BOUND = 65535,
    parameter integer DISPATCH_BOUND = 65535,
    parameter integer RETURN_BOUND = 65535
) (
    input logic clk,
    input logic rst_n,

    input logic                             soft_valid,
    input logic                             soft_ready,
    input logic [`CNR_LDPC_SOFT_USER_W-1:0] soft_user,
    input logic                             soft_last,

    input logic                       cmd_valid,
    input logic                       cmd_ready,
    input logic [`CNR_LDPC_CMD_W-1:0] cmd_data,

    input logic                          status_valid,
    input logic                          status_ready,
    input logic [`CNR_LDPC_STATUS_W-1:0] status_data,
    input logic                          data_ready,

    input logic                            cw_valid,
    input logic [`CNR_LDPC_ENT_SLOT_W-1:0] cw_slot,
    input logic [      2*NUM_CARRIERS-1:0] slot_release,
    input logic [         NUM_ENGINES-1:0] run_valid,
    input logic [         NUM_ENGINES-1:0] run_ready,
    input logic [                     2:0] run_count,
    input logic [            4*SLOT_W-1:0] run_slots
);

  localparam integer CAR_W = $clog2(NUM_CARRIERS);
  localparam integer SLOTS = 2 * NUM_CARRIERS;
  localparam integer MODEL_DEPTH = 2 * CMD_DEPTH;
  localparam integer MODEL_W = $clog2(MODEL_DEPTH);
  localparam integer OWED_W = 8;
  localparam integer TIME_W = 16;

  wire fair = status_ready && data_ready;

  // open bursts and queued commands per carrier
  logic [`CNR_LDPC_TAG_W-1:0] queue_tag[NUM_CARRIERS][MODEL_DEPTH];
  logic [MODEL_W:0] queue_head[NUM_CARRIERS];
  logic [MODEL_W:0] queue_tail[NUM_CARRIERS];
  logic open[NUM_CARRIERS];
  logic open_head[NUM_CARRIERS];
  logic [`CNR_LDPC_TAG_W-1:0] open_tag[NUM_CARRIERS];

  // closures and the status beats that answered them
  logic [OWED_W-1:0] closed[NUM_CARRIERS];
  logic [OWED_W-1:0] answered[NUM_CARRIERS];
  logic [OWED_W-1:0] orphans[NUM_CARRIERS];
  logic [OWED_W-1:0] orphans_answered[NUM_CARRIERS];
  logic [OWED_W-1:0] rejected;
  logic [OWED_W-1:0] rejected_answered;
  logic [TIME_W-1:0] waited[NUM_CARRIERS];
  logic [TIME_W-1:0] rejected_waited;
  logic [NUM_CARRIERS-1:0] owes;
  logic [NUM_CARRIERS-1:0] closed_behind;
  logic status_progress;
  logic stream_room;

  wire [CAR_W-1:0] beat_car = soft_user[CAR_W-1:0];
  wire beat_in_range = 32'(soft_user[`CNR_LDPC_SOFT_CARRIER]) < NUM_CARRIERS;
  wire beat_take = soft_valid && soft_ready && beat_in_range;
  wire [`CNR_LDPC_TAG_W-1:0] beat_tag = soft_user[`CNR_LDPC_SOFT_TAG];

  wire [CAR_W-1:0] cmd_car = cmd_data[CAR_W-1:0];
  wire cmd_in_range = 32'(cmd_data[`CNR_LDPC_CMD_CARRIER]) < NUM_CARRIERS;
  wire cmd_take = cmd_valid && cmd_ready;

  wire st_take = status_valid && status_ready;
  wire [`CNR_LDPC_OUTCOME_W-1:0] st_outcome = status_data[`CNR_LDPC_ST_OUTCOME];
  wire st_in_range = 32'(status_data[`CNR_LDPC_ST_CARRIER]) < NUM_CARRIERS;
  wire [CAR_W-1:0] st_car = status_data[CAR_W-1:0];
  wire st_orphan = st_in_range && st_outcome == `CNR_LDPC_ORPHAN;
  wire st_command_end = st_in_range && st_outcome != `CNR_LDPC_ORPHAN && status_data[`CNR_LDPC_ST_LAST];

  // one beat closes at most the open burst and then its own
  logic [1:0] beat_pops;
  logic [1:0] beat_commands;
  logic [1:0] beat_orphans;
  logic beat_open;
  logic beat_open_head;

  always_comb begin
    logic [MODEL_W:0] head;
    logic fresh;
    beat_pops = 2'd0;
    beat_commands = 2'd0;
    beat_orphans = 2'd0;
    beat_open = open[beat_car];
    beat_open_head = open_head[beat_car];
    head = queue_head[beat_car];
    fresh = !open[beat_car];

    // a tag change closes the open burst first
    if (open[beat_car] && beat_tag != open_tag[beat_car]) begin
      if (open_head[beat_car]) begin
        beat_commands = beat_commands + 2'd1;
        head = head + 1'b1;
      end else begin
        beat_orphans = beat_orphans + 2'd1;
      end
      beat_open = 1'b0;
      fresh = 1'b1;
    end

    if (fresh) begin
      beat_open_head = head != queue_tail[beat_car] && queue_tag[beat_car][head[MODEL_W-1:0]] == beat_tag;
    end
    if (soft_last) begin
      if (beat_open_head) begin
        beat_commands = beat_commands + 2'd1;
        head = head + 1'b1;
      end else begin
        beat_orphans = beat_orphans + 2'd1;
      end
      beat_open = 1'b0;
    end else begin
      beat_open = 1'b1;
    end
    beat_pops = beat_commands;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rejected <= '0;
      rejected_answered <= '0;
      rejected_waited <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        queue_head[c] <= '0;
        queue_tail[c] <= '0;
        open[c] <= 1'b0;
        open_head[c] <= 1'b0;
        closed[c] <= '0;
        answered[c] <= '0;
        orphans[c] <= '0;
        orphans_answered[c] <= '0;
        waited[c] <= '0;
      end
    end else begin
      if (cmd_take && cmd_in_range) begin
        queue_tag[cmd_car][queue_tail[cmd_car][MODEL_W-1:0]] <= cmd_data[`CNR_LDPC_CMD_TAG];
        queue_tail[cmd_car] <= queue_tail[cmd_car] + 1'b1;
      end
      if (cmd_take && !cmd_in_range) begin
        rejected <= rejected + 1'b1;
      end

      if (beat_take) begin
        queue_head[beat_car] <= queue_head[beat_car] + (MODEL_W + 1)'(beat_pops);
        open[beat_car] <= beat_open;
        open_head[beat_car] <= beat_open_head;
        open_tag[beat_car] <= beat_tag;
        closed[beat_car] <= closed[beat_car] + OWED_W'(beat_commands);
        orphans[beat_car] <= orphans[beat_car] + OWED_W'(beat_orphans);
      end

      if (st_take && st_command_end) begin
        answered[st_car] <= answered[st_car] + 1'b1;
      end
      if (st_take && st_orphan) begin
        orphans_answered[st_car] <= orphans_answered[st_car] + 1'b1;
      end
      if (st_take && !st_in_range) begin
        rejected_answered <= rejected_answered + 1'b1;
      end

      // cycles since the carrier's last status beat while it owes one
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if ((st_take && st_in_range && 32'(st_car) == c) || !owes[c]) begin
          waited[c] <= '0;
        end else if (fair && waited[c] != '1) begin
          waited[c] <= waited[c] + 1'b1;
        end
      end
      if ((st_take && !st_in_range) || rejected == rejected_answered) begin
        rejected_waited <= '0;
      end else if (fair && rejected_waited != '1) begin
        rejected_waited <= rejected_waited + 1'b1;
      end
    end
  end

  always_comb begin
    status_progress = rejected_waited < TIME_W'(STATUS_BOUND);
    stream_room = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      owes[c] = (closed[c] != answered[c] && !closed_behind[c]) || orphans[c] != orphans_answered[c];
      if (waited[c] >= TIME_W'(STATUS_BOUND)) begin
        status_progress = 1'b0;
      end
      if (queue_tail[c] - queue_head[c] > (MODEL_W + 1)'(MODEL_DEPTH)) begin
        stream_room = 1'b0;
      end
    end
  end

  // a command can answer before its tlast when bits past its last codeword were dropped
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      closed_behind[c] = closed[c] - answered[c] >= OWED_W'(1 << (OWED_W - 1));
    end
  end

  // (2) an orphan burst or an out-of-range command answers once, after it closed
  wire p_orphan_owed = !(st_take && st_orphan && orphans[st_car] == orphans_answered[st_car]);
  wire p_rejected_owed = !(st_take && !st_in_range && rejected == rejected_answered);

  // (2) a closed command, orphan burst or out-of-range command gets its next status beat within the bound
  wire p_status_progress = status_progress;
  wire p_stream_room = stream_room;

  // slots from handoff to dispatch and to their return
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] held;
  logic [TIME_W-1:0] wait_age[SLOTS];
  logic [TIME_W-1:0] held_age[SLOTS];
  logic [SLOTS-1:0] dispatched;
  logic dispatch_in_time;
  logic return_in_time;

  always_comb begin
    dispatched = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (run_valid[e] && run_ready[e]) begin
        for (int g = 0; g < 4; g++) begin
          if (g < run_count) begin
            dispatched[run_slots[g*SLOT_W+:SLOT_W]] = 1'b1;
          end
        end
      end
    end
    dispatch_in_time = 1'b1;
    return_in_time = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (wait_age[s] >= TIME_W'(DISPATCH_BOUND)) begin
        dispatch_in_time = 1'b0;
      end
      if (held_age[s] >= TIME_W'(RETURN_BOUND)) begin
        return_in_time = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      held <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        wait_age[s] <= '0;
        held_age[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (cw_valid && 32'(cw_slot[SLOT_W-1:0]) == s) begin
          waiting[s] <= 1'b1;
          held[s] <= 1'b1;
        end else begin
          if (dispatched[s]) begin
            waiting[s] <= 1'b0;
          end
          if (slot_release[s]) begin
            held[s] <= 1'b0;
          end
        end
        if (!waiting[s] || dispatched[s]) begin
          wait_age[s] <= '0;
        end else if (fair && wait_age[s] != '1) begin
          wait_age[s] <= wait_age[s] + 1'b1;
        end
        if (!held[s] || slot_release[s]) begin
          held_age[s] <= '0;
        end else if (fair && held_age[s] != '1) begin
          held_age[s] <= held_age[s] + 1'b1;
        end
      end
    end
  end

  // (4) a slot handed to the scheduler is dispatched to an engine within the bound
  wire p_dispatch_bound = dispatch_in_time;

  // (1) a dispatched slot is a waiting one, and every slot returns within the bound
  wire p_dispatch_waiting = (dispatched & ~waiting) == '0;
  wire p_return_bound = return_in_time;

// the stream model and the slot properties are proved in tasks of their own
`ifdef FORMAL
`ifdef CNR_LDPC_PROVE_STREAM
  always_comb begin
    if (rst_n) begin
      f_orphan_owed : assert (p_orphan_owed);
      f_rejected_owed : assert (p_rejected_owed);
      f_status_progress : assert (p_status_progress);
      f_stream_room : assert (p_stream_room);
    end
  end
`endif
  always_comb begin
    if (rst_n) begin
      f_dispatch_bound : assert (p_dispatch_bound);
      f_dispatch_waiting : assert (p_dispatch_waiting);
      f_return_bound : assert (p_return_bound);
    end
  end
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_orphan_owed :
  assert property (p_orphan_owed)
  else $error("orphan status beat without an orphan burst");
  a_rejected_owed :
  assert property (p_rejected_owed)
  else $error("out-of-range status beat without its command");
  a_status_progress :
  assert property (p_status_progress)
  else $error("closed command without status beats within the bound");
  a_stream_room :
  assert property (p_stream_room)
  else $error("checker stream model overflow");
  a_dispatch_bound :
  assert property (p_dispatch_bound)
  else $error("ready codeword not dispatched within the bound");
  a_dispatch_waiting :
  assert property (p_dispatch_waiting)
  else $error("slot dispatched that does not wait");
  a_return_bound :
  assert property (p_return_bound)
  else $error("slot not returned within the bound");
`endif

endmodule

bind cnr_ldpc cnr_ldpc_bank_sva #(
    .NUM_CARRIERS  (NUM_CARRIERS),
    .NUM_ENGINES   (NUM_ENGINES),
    .CMD_DEPTH     (CMD_DEPTH),
    .SLOT_W        (SLOT_W),
    .STATUS_BOUND  (`CNR_LDPC_STATUS_BOUND),
    .DISPATCH_BOUND(`CNR_LDPC_DISPATCH_BOUND),
    .RETURN_BOUND  (`CNR_LDPC_RETURN_BOUND)
) u_bank_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .soft_valid  (s_axis_soft_tvalid),
    .soft_ready  (s_axis_soft_tready),
    .soft_user   (s_axis_soft_tuser),
    .soft_last   (s_axis_soft_tlast),
    .cmd_valid   (s_axis_cmd_tvalid),
    .cmd_ready   (s_axis_cmd_tready),
    .cmd_data    (s_axis_cmd_tdata),
    .status_valid(m_axis_status_tvalid),
    .status_ready(m_axis_status_tready),
    .status_data (m_axis_status_tdata),
    .data_ready  (m_axis_data_tready),
    .cw_valid    (cw_valid),
    .cw_slot     (cw_entry[`CNR_LDPC_ENT_SLOT]),
    .slot_release(slot_release),
    .run_valid   (run_valid),
    .run_ready   (run_ready),
    .run_count   (run_count),
    .run_slots   (run_slots)
);
