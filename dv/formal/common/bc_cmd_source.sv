`include "cnr_defs.vh"

// commands for the burst control harnesses: tvalid and tdata held until tready, W = 1 or 2 (65 for a bad
// field), N = 1 to 4, QPSK, no pilots, and a tag that counts commands per carrier (one count for the range
// queue), so every command that can be outstanding at once has its own tag

module bc_cmd_source #(
    parameter int NUM_CARRIERS = 4,
    parameter int SEQ_W = 2,
    parameter bit ONE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                    valid_in,
    input logic [             1:0] carrier_in,
    input logic                    range_in,
    input logic                    bad_in,
    input logic                    wide_in,
    input logic [             1:0] length_in,
    input logic [`CNR_FRAME_W-1:0] start_in,

    output logic                  tvalid,
    input  logic                  tready,
    output logic [`CNR_CMD_W-1:0] tdata
);

  logic held_valid;
  logic [`CNR_CMD_W-1:0] held_data;
  logic [SEQ_W-1:0] seq[NUM_CARRIERS+1];
  logic [`CNR_CMD_W-1:0] new_data;
  wire [2:0] seq_index = ONE ? 3'd0 : range_in ? 3'(NUM_CARRIERS) : {1'b0, carrier_in};

  always_comb begin
    new_data = '0;
    new_data[`CNR_CMD_CARRIER] = ONE ? 8'd0 : {5'd0, range_in, carrier_in};
    new_data[`CNR_CMD_START] = start_in;
    new_data[`CNR_CMD_WINDOW] = bad_in ? 8'd65 : (wide_in ? 8'd2 : 8'd1);
    new_data[`CNR_CMD_SEGMENTS] = 8'd4;
    new_data[`CNR_CMD_MOD] = `CNR_MOD_QPSK;
    new_data[`CNR_CMD_PAYLOAD] = 13'(length_in) + 13'd1;
    new_data[`CNR_CMD_TAG] = 16'(seq[seq_index]);
  end

  assign tvalid = held_valid || valid_in;
  assign tdata  = held_valid ? held_data : new_data;

  wire [7:0] carrier = tdata[`CNR_CMD_CARRIER];
  wire [2:0] carrier_seq = carrier[2] ? 3'(NUM_CARRIERS) : carrier[2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      for (int i = 0; i <= NUM_CARRIERS; i++) seq[i] <= '0;
    end else begin
      held_valid <= tvalid && !tready;
      if (tvalid && tready) seq[carrier_seq] <= seq[carrier_seq] + 1'b1;
    end
    held_data <= tdata;
  end

endmodule
