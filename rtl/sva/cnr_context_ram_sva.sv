module cnr_context_ram_sva #(
    parameter integer WIDTH = 32,
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = 5
) (
    input wire             clk,
    input wire             rst_n,
    input wire             rd_en,
    input wire [CAR_W-1:0] rd_carrier,
    input wire [WIDTH-1:0] rd_data,
    input wire             wr_en,
    input wire [CAR_W-1:0] wr_carrier,
    input wire [WIDTH-1:0] wr_data
);

  // shadow of the last write per carrier, zero after reset
  logic [WIDTH-1:0] shadow   [NUM_CARRIERS];
  logic [WIDTH-1:0] expected;
  logic             pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        shadow[c] <= '0;
      end
      pending  <= 1'b0;
      expected <= '0;
    end else begin
      if (wr_en) begin
        shadow[wr_carrier] <= wr_data;
      end
      pending <= rd_en;
      if (rd_en) begin
        expected <= (wr_en && wr_carrier == rd_carrier) ? wr_data : shadow[rd_carrier];
      end
    end
  end

  a_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> rd_data == expected)
  else $error("context read does not return the carrier's last write");

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> int'(rd_carrier) < NUM_CARRIERS)
  else $error("context read of carrier %0d out of range", rd_carrier);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> int'(wr_carrier) < NUM_CARRIERS)
  else $error("context write of carrier %0d out of range", wr_carrier);

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown({wr_carrier, wr_data}))
  else $error("context write with unknown carrier or data");

endmodule

bind cnr_context_ram cnr_context_ram_sva #(
    .WIDTH       (WIDTH),
    .NUM_CARRIERS(NUM_CARRIERS),
    .CAR_W       (CAR_W)
) u_context_ram_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rd_en     (rd_en),
    .rd_carrier(rd_carrier),
    .rd_data   (rd_data),
    .wr_en     (wr_en),
    .wr_carrier(wr_carrier),
    .wr_data   (wr_data)
);
