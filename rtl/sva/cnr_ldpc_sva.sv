`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

// Slots are tracked from the entry that hands them to the scheduler to the load that returns them.
// Commands are kept per carrier in the checker, and every status beat is matched with the oldest command
// of its carrier that still owes beats.
module cnr_ldpc_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CMD_DEPTH = 16,
    parameter integer SLOT_W = 6,
    parameter integer RETURN_BOUND = 1 << 20
) (
    input logic clk,
    input logic rst_n,

    input logic                            pool_wr_en,
    input logic [              SLOT_W-1:0] pool_wr_slot,
    input logic                            cw_valid,
    input logic [`CNR_LDPC_ENT_SLOT_W-1:0] cw_slot,
    input logic [      2*NUM_CARRIERS-1:0] slot_release,

    input logic                       cmd_valid,
    input logic                       cmd_ready,
    input logic [`CNR_LDPC_CMD_W-1:0] cmd_data,

    input logic                          status_valid,
    input logic                          status_ready,
    input logic [`CNR_LDPC_STATUS_W-1:0] status_data,
    input logic                          data_valid,
    input logic                          data_ready,
    input logic [  `CNR_LDPC_DATA_W-1:0] data_data,
    input logic                          data_last,

    input logic soft_ready,
    input logic axil_awready,
    input logic axil_wready,
    input logic axil_arready,
    input logic axil_bvalid,
    input logic axil_rvalid
);

  localparam integer SLOTS = 2 * NUM_CARRIERS;
  localparam integer QUEUE_DEPTH = 2 * NUM_CARRIERS + 32;
  localparam integer RECORD_DEPTH = 8;

  // A carrier's commands that still owe status sit in its command queue, in ready queue entries (a slot or a
  // closure each, counting those in the intake's pipeline) or in dispatch records. A record holds a closure
  // or a run, and a run has at most the carrier's two pool slots.
  localparam integer PENDING_BOUND = CMD_DEPTH + QUEUE_DEPTH + 2 * RECORD_DEPTH;
  localparam integer MODEL_W = $clog2(PENDING_BOUND);
  localparam integer MODEL_DEPTH = 1 << MODEL_W;
  localparam integer AGE_W = $clog2(RETURN_BOUND + 1);

  // slots handed over and not yet loaded
  logic [SLOTS-1:0] held;
  logic [AGE_W-1:0] age[SLOTS];
  logic [SLOT_W-1:0] handoff_slot;
  logic unused_slot_bits;
  logic slots_return;

  assign handoff_slot = cw_slot[SLOT_W-1:0];
  assign unused_slot_bits = ^cw_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        age[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_release[s]) begin
          held[s] <= 1'b0;
          age[s]  <= '0;
        end else if (held[s] && age[s] != AGE_W'(RETURN_BOUND)) begin
          age[s] <= age[s] + 1'b1;
        end
      end
      if (cw_valid) begin
        held[handoff_slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    slots_return = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (age[s] == AGE_W'(RETURN_BOUND)) begin
        slots_return = 1'b0;
      end
    end
  end

  wire p_slot_write_free = !(pool_wr_en && held[pool_wr_slot]);
  wire p_handoff_free = !(cw_valid && held[handoff_slot]);
  wire p_release_held = (slot_release & ~held) == '0;
  wire p_slots_return = slots_return;

  // commands per carrier, oldest first
  logic [`CNR_LDPC_TAG_W-1:0] model_tag[NUM_CARRIERS][MODEL_DEPTH];
  logic [`CNR_LDPC_COUNT_W-1:0] model_count[NUM_CARRIERS][MODEL_DEPTH];
  logic model_bad[NUM_CARRIERS][MODEL_DEPTH];
  logic [MODEL_W:0] model_head[NUM_CARRIERS];
  logic [MODEL_W:0] model_tail[NUM_CARRIERS];
  logic [`CNR_LDPC_COUNT_W-1:0] model_index[NUM_CARRIERS];

  wire [`CNR_LDPC_CARRIER_FIELD_W-1:0] cmd_carrier = cmd_data[`CNR_LDPC_CMD_CARRIER];
  wire cmd_in_range = 32'(cmd_carrier) < NUM_CARRIERS;
  wire cmd_bad = (cmd_data[`CNR_LDPC_CMD_MOD] == 2'd3) || (cmd_data[`CNR_LDPC_CMD_CODE] & 4'h3) == 4'h3 ||
      (cmd_data[`CNR_LDPC_CMD_COUNT] == '0) || ((cmd_data & `CNR_LDPC_CMD_RSVD_MASK) != '0);
  wire cmd_take = cmd_valid && cmd_ready;

  wire [`CNR_LDPC_CARRIER_FIELD_W-1:0] st_carrier = status_data[`CNR_LDPC_ST_CARRIER];
  wire [`CNR_LDPC_OUTCOME_W-1:0] st_outcome = status_data[`CNR_LDPC_ST_OUTCOME];
  wire [`CNR_LDPC_COUNT_W-1:0] st_index = status_data[`CNR_LDPC_ST_INDEX];
  wire st_last = status_data[`CNR_LDPC_ST_LAST];
  wire st_take = status_valid && status_ready;
  wire st_in_range = 32'(st_carrier) < NUM_CARRIERS;
  wire st_commanded = st_in_range && st_outcome != `CNR_LDPC_ORPHAN;
  wire [$clog2(NUM_CARRIERS)-1:0] st_car = st_carrier[$clog2(NUM_CARRIERS)-1:0];
  wire [$clog2(NUM_CARRIERS)-1:0] cmd_car = cmd_carrier[$clog2(NUM_CARRIERS)-1:0];

  logic status_matches;
  logic model_room;
  logic [MODEL_W-1:0] head_slot;

  always_comb begin
    head_slot = model_head[st_car][MODEL_W-1:0];
    status_matches = 1'b1;
    if (st_commanded) begin
      if (model_head[st_car] == model_tail[st_car]) begin
        status_matches = 1'b0;
      end else if (status_data[`CNR_LDPC_ST_TAG] != model_tag[st_car][head_slot] ||
                   st_index != model_index[st_car]) begin
        status_matches = 1'b0;
      end else if (model_bad[st_car][head_slot]) begin
        status_matches = st_outcome == `CNR_LDPC_REJECTED && st_last;
      end else begin
        status_matches = st_outcome != `CNR_LDPC_REJECTED &&
            st_last == (st_index == model_count[st_car][head_slot] - 1'b1);
      end
    end else begin
      status_matches = st_index == '0 && st_last &&
          (st_in_range ? st_outcome == `CNR_LDPC_ORPHAN : st_outcome == `CNR_LDPC_REJECTED);
    end

    model_room = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (model_tail[c] - model_head[c] > (MODEL_W + 1)'(PENDING_BOUND)) begin
        model_room = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        model_head[c]  <= '0;
        model_tail[c]  <= '0;
        model_index[c] <= '0;
      end
    end else begin
      if (cmd_take && cmd_in_range) begin
        model_tag[cmd_car][model_tail[cmd_car][MODEL_W-1:0]] <= cmd_data[`CNR_LDPC_CMD_TAG];
        model_count[cmd_car][model_tail[cmd_car][MODEL_W-1:0]] <= cmd_data[`CNR_LDPC_CMD_COUNT];
        model_bad[cmd_car][model_tail[cmd_car][MODEL_W-1:0]] <= cmd_bad;
        model_tail[cmd_car] <= model_tail[cmd_car] + 1'b1;
      end
      if (st_take && st_commanded && model_head[st_car] != model_tail[st_car]) begin
        if (st_last) begin
          model_head[st_car]  <= model_head[st_car] + 1'b1;
          model_index[st_car] <= '0;
        end else begin
          model_index[st_car] <= model_index[st_car] + 1'b1;
        end
      end
    end
  end

  // every command yields its count of status beats, in command and codeword order per carrier
  wire p_status_order = !st_take || status_matches;
  wire p_model_room = model_room;

  // data packets follow their status beats
  logic [7:0] packets_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packets_owed <= '0;
    end else begin
      packets_owed <= packets_owed +
          8'(st_take && (st_outcome == `CNR_LDPC_DECODED || st_outcome == `CNR_LDPC_FAILED)) -
          8'(data_valid && data_ready && data_last);
    end
  end

  wire p_data_after_status = !(data_valid && data_ready) || packets_owed != '0;

  // quiet while in reset
  wire p_reset_quiet = rst_n || !(soft_ready || cmd_ready || status_valid || data_valid || axil_awready ||
      axil_wready || axil_arready || axil_bvalid || axil_rvalid);

`ifdef FORMAL
`ifdef CNR_INVARIANTS
  always_comb begin
    if (rst_n) begin
      f_slot_write_free : assert (p_slot_write_free);
      f_handoff_free : assert (p_handoff_free);
      f_release_held : assert (p_release_held);
      f_slots_return : assert (p_slots_return);
      f_status_order : assert (p_status_order);
      f_model_room : assert (p_model_room);
      f_data_after_status : assert (p_data_after_status);
    end
  end
`endif
`else
  default clocking @(posedge clk);
  endclocking

  a_reset_quiet :
  assert property (p_reset_quiet)
  else $error("a ready or valid is high in reset");

  // a slot is never written while it waits or is loaded, and every slot returns
  a_slot_write_free :
  assert property (disable iff (!rst_n) p_slot_write_free)
  else $error("pool write to a slot that waits or is loaded");
  a_handoff_free :
  assert property (disable iff (!rst_n) p_handoff_free)
  else $error("slot handed over twice");
  a_release_held :
  assert property (disable iff (!rst_n) p_release_held)
  else $error("slot released that was not handed over");
  a_slots_return :
  assert property (disable iff (!rst_n) p_slots_return)
  else $error("slot not returned within the bound");

  // status beats per command and per carrier
  a_status_order :
  assert property (disable iff (!rst_n) p_status_order)
  else $error("status beat out of command order or count");
  a_model_room :
  assert property (disable iff (!rst_n) p_model_room)
  else $error("more commands awaiting status than the bank can hold");
  a_data_after_status :
  assert property (disable iff (!rst_n) p_data_after_status)
  else $error("data beat without its status beat");

  // streams hold their beats until taken
  a_status_stable :
  assert property (disable iff (!rst_n) status_valid && !status_ready |=> status_valid && $stable(status_data))
  else $error("status beat changed before it was taken");
  a_data_stable :
  assert property (disable iff (!rst_n) data_valid && !data_ready |=> data_valid && $stable(
      data_data
  ) && $stable(
      data_last
  ))
  else $error("data beat changed before it was taken");
`endif

endmodule

bind cnr_ldpc cnr_ldpc_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .CMD_DEPTH   (CMD_DEPTH),
    .SLOT_W      (SLOT_W)
) u_ldpc_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .pool_wr_en  (pool_wr_en),
    .pool_wr_slot(pool_wr_slot),
    .cw_valid    (cw_valid),
    .cw_slot     (cw_entry[`CNR_LDPC_ENT_SLOT]),
    .slot_release(slot_release),
    .cmd_valid   (s_axis_cmd_tvalid),
    .cmd_ready   (s_axis_cmd_tready),
    .cmd_data    (s_axis_cmd_tdata),
    .status_valid(m_axis_status_tvalid),
    .status_ready(m_axis_status_tready),
    .status_data (m_axis_status_tdata),
    .data_valid  (m_axis_data_tvalid),
    .data_ready  (m_axis_data_tready),
    .data_data   (m_axis_data_tdata),
    .data_last   (m_axis_data_tlast),
    .soft_ready  (s_axis_soft_tready),
    .axil_awready(s_axil_awready),
    .axil_wready (s_axil_wready),
    .axil_arready(s_axil_arready),
    .axil_bvalid (s_axil_bvalid),
    .axil_rvalid (s_axil_rvalid)
);
