module cnr_context_ram #(
    parameter integer WIDTH = 32,
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rd_en,
    input  wire [CAR_W-1:0] rd_carrier,
    output wire [WIDTH-1:0] rd_data,
    input  wire             wr_en,
    input  wire [CAR_W-1:0] wr_carrier,
    input  wire [WIDTH-1:0] wr_data
);

  localparam [WIDTH-1:0] CLEAR = 0;

  reg  [NUM_CARRIERS-1:0] written_reg;
  reg  [NUM_CARRIERS-1:0] written_next;
  reg                     bypass_reg;
  reg  [       WIDTH-1:0] bypass_data_reg;
  reg                     fresh_reg;
  wire [       WIDTH-1:0] ram_data;

  cnr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(NUM_CARRIERS),
      .ADDR_W(CAR_W)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_carrier),
      .rd_data(ram_data),
      .wr_en(wr_en),
      .wr_addr(wr_carrier),
      .wr_data(wr_data)
  );

  // entries never written since reset read as zero
  always @(*) begin
    written_next = written_reg;
    if (wr_en) begin
      written_next[wr_carrier] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {NUM_CARRIERS{1'b0}};
      bypass_reg  <= 1'b0;
      fresh_reg   <= 1'b0;
    end else begin
      written_reg <= written_next;
      if (rd_en) begin
        bypass_reg <= wr_en && (wr_carrier == rd_carrier);
        fresh_reg  <= !written_reg[rd_carrier];
      end
    end
  end

  // write in the read cycle is forwarded, the macro would return the old word
  always @(posedge clk) begin
    if (rd_en) begin
      bypass_data_reg <= wr_data;
    end
  end

  assign rd_data = bypass_reg ? bypass_data_reg : (fresh_reg ? CLEAR : ram_data);

endmodule
