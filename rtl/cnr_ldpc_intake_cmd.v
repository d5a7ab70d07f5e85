`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc_intake_cmd #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CMD_DEPTH = 16,
    parameter integer CAR_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    parameter integer PTR_W = $clog2(CMD_DEPTH),
    parameter integer CMD_ENTRY_W = 28
) (
    input wire clk,
    input wire rst_n,

    // decode commands
    input  wire                       s_axis_cmd_tvalid,
    output wire                       s_axis_cmd_tready,
    input  wire [`CNR_LDPC_CMD_W-1:0] s_axis_cmd_tdata,

    // command of a carrier out of range, rejected at once
    input  wire                       reject_room,
    output wire                       reject_valid,
    output wire [`CNR_LDPC_REC_W-1:0] reject_record,
    output wire                       cmd_rejected,

    // head read for a beat, returned in the next cycle
    input  wire                   rd_en,
    input  wire                   rd_held,
    input  wire [      CAR_W-1:0] rd_carrier,
    output wire                   head_valid,
    output wire [CMD_ENTRY_W-1:0] head_entry,

    // head advance from the classify stage
    input wire             advance,
    input wire [CAR_W-1:0] advance_carrier,

    output wire pending
);

  localparam integer LINE_W = (PTR_W > 1) ? PTR_W - 1 : 1;
  localparam integer BANK_DEPTH = NUM_CARRIERS * CMD_DEPTH / 2;
  localparam integer BANK_ADDR_W = CAR_W + LINE_W;
  localparam [8:0] CARRIER_LIMIT = NUM_CARRIERS[8:0];

  integer c;

  reg [PTR_W:0] head_reg[0:NUM_CARRIERS-1];
  reg [PTR_W:0] tail_reg[0:NUM_CARRIERS-1];
  reg [PTR_W:0] rd_tail_reg;
  reg [PTR_W:0] rd_head_reg;
  reg rd_stale_reg;
  reg rd_odd_reg;
  reg pending_reg;

  wire [`CNR_LDPC_CARRIER_FIELD_W-1:0] cmd_carrier_field;
  wire [CAR_W-1:0] cmd_carrier;
  wire cmd_in_range;
  wire cmd_bad;
  wire [`CNR_LDPC_CODE_W-1:0] cmd_code;
  wire [CMD_ENTRY_W-1:0] cmd_entry;
  wire [PTR_W:0] cmd_tail;
  wire [PTR_W:0] cmd_count;
  wire cmd_accept;
  wire cmd_write;
  wire [PTR_W:0] rd_head;
  wire [LINE_W-1:0] even_line;
  wire [CMD_ENTRY_W-1:0] even_data;
  wire [CMD_ENTRY_W-1:0] odd_data;
  wire [PTR_W:0] avail;
  wire [CMD_ENTRY_W-1:0] entry_at_head;
  wire [CMD_ENTRY_W-1:0] entry_after_head;

  // command check, the lifting being the code id's low bits
  assign cmd_code = s_axis_cmd_tdata[`CNR_LDPC_CMD_CODE];
  assign cmd_carrier_field = s_axis_cmd_tdata[`CNR_LDPC_CMD_CARRIER];
  assign cmd_carrier = cmd_carrier_field[CAR_W-1:0];
  assign cmd_in_range = {1'b0, cmd_carrier_field} < CARRIER_LIMIT;
  assign cmd_bad = (s_axis_cmd_tdata[`CNR_LDPC_CMD_MOD] == 2'd3) ||
      (cmd_code[`CNR_LDPC_CODE_LIFT] == 2'd3) ||
      (s_axis_cmd_tdata[`CNR_LDPC_CMD_COUNT] == {`CNR_LDPC_COUNT_W{1'b0}}) ||
      ((s_axis_cmd_tdata & `CNR_LDPC_CMD_RSVD_MASK) != {`CNR_LDPC_CMD_W{1'b0}});
  assign cmd_entry = {
    cmd_bad,
    s_axis_cmd_tdata[`CNR_LDPC_CMD_COUNT],
    cmd_code,
    s_axis_cmd_tdata[`CNR_LDPC_CMD_MOD],
    s_axis_cmd_tdata[`CNR_LDPC_CMD_TAG]
  };
  assign cmd_tail = tail_reg[cmd_carrier];
  assign cmd_count = cmd_tail - head_reg[cmd_carrier];

  // the queue of the offered command's carrier holds every command
  assign s_axis_cmd_tready = rst_n && (cmd_in_range ? (cmd_count != CMD_DEPTH[PTR_W:0]) : reject_room);
  assign cmd_accept = s_axis_cmd_tvalid && s_axis_cmd_tready;
  assign cmd_write = cmd_accept && cmd_in_range;
  assign cmd_rejected = cmd_accept && (cmd_bad || !cmd_in_range);

  assign reject_valid = cmd_accept && !cmd_in_range;
  assign reject_record = {
    {`CNR_LDPC_ERASURE_W{1'b0}},
    1'b0,
    s_axis_cmd_tdata[`CNR_LDPC_CMD_MOD],
    cmd_code,
    1'b1,
    {`CNR_LDPC_COUNT_W{1'b0}},
    s_axis_cmd_tdata[`CNR_LDPC_CMD_TAG],
    cmd_carrier_field
  };

  // even entries in one bank and odd in the other, so that head and head + 1 read together
  assign rd_head = head_reg[rd_carrier];
  assign even_line = rd_head[PTR_W-1:1] + {{(LINE_W - 1) {1'b0}}, rd_head[0]};

  cnr_ram_1r1w #(
      .WIDTH (CMD_ENTRY_W),
      .DEPTH (BANK_DEPTH),
      .ADDR_W(BANK_ADDR_W)
  ) u_even (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr({rd_carrier, even_line}),
      .rd_data(even_data),
      .wr_en  (cmd_write && !cmd_tail[0]),
      .wr_addr({cmd_carrier, cmd_tail[PTR_W-1:1]}),
      .wr_data(cmd_entry)
  );

  cnr_ram_1r1w #(
      .WIDTH (CMD_ENTRY_W),
      .DEPTH (BANK_DEPTH),
      .ADDR_W(BANK_ADDR_W)
  ) u_odd (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr({rd_carrier, rd_head[PTR_W-1:1]}),
      .rd_data(odd_data),
      .wr_en  (cmd_write && cmd_tail[0]),
      .wr_addr({cmd_carrier, cmd_tail[PTR_W-1:1]}),
      .wr_data(cmd_entry)
  );

  // a head advance of the read cycle moves the head to the second word read
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_stale_reg <= 1'b0;
      rd_odd_reg   <= 1'b0;
      rd_head_reg  <= {(PTR_W + 1) {1'b0}};
    end else if (rd_en) begin
      rd_stale_reg <= advance && (advance_carrier == rd_carrier);
      rd_odd_reg   <= rd_head[0];
      rd_head_reg  <= rd_head;
    end
  end

  // A held beat reads the head again but keeps the tail of its transfer cycle. Commands taken since then
  // are not yet visible to it, and only its own closes move the head in between.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_tail_reg <= {(PTR_W + 1) {1'b0}};
    end else if (rd_en && !rd_held) begin
      rd_tail_reg <= tail_reg[rd_carrier];
    end
  end

  assign entry_at_head = rd_odd_reg ? odd_data : even_data;
  assign entry_after_head = rd_odd_reg ? even_data : odd_data;
  assign avail = rd_tail_reg - rd_head_reg - {{PTR_W{1'b0}}, rd_stale_reg};
  assign head_valid = (avail != {(PTR_W + 1) {1'b0}});
  assign head_entry = rd_stale_reg ? entry_after_head : entry_at_head;

  // queue pointers
  always @(posedge clk) begin
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
      if (!rst_n) begin
        head_reg[c] <= {(PTR_W + 1) {1'b0}};
        tail_reg[c] <= {(PTR_W + 1) {1'b0}};
      end else begin
        if (advance && advance_carrier == c[CAR_W-1:0]) begin
          head_reg[c] <= head_reg[c] + 1'b1;
        end
        if (cmd_write && cmd_carrier == c[CAR_W-1:0]) begin
          tail_reg[c] <= tail_reg[c] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else begin
      pending_reg <= 1'b0;
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        if (head_reg[c] != tail_reg[c]) begin
          pending_reg <= 1'b1;
        end
      end
    end
  end

  assign pending = pending_reg;

endmodule
