module context_ram_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       rd_en,
    input wire [1:0] rd_carrier,
    input wire       wr_en,
    input wire [1:0] wr_carrier,
    input wire [7:0] wr_data
);

  localparam integer NUM_CARRIERS = 4;
  localparam integer WIDTH = 8;

  wire [WIDTH-1:0] rd_data;

  cnr_context_ram #(
      .WIDTH       (WIDTH),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (rd_en),
      .rd_carrier(rd_carrier),
      .rd_data   (rd_data),
      .wr_en     (wr_en),
      .wr_carrier(wr_carrier),
      .wr_data   (wr_data)
  );

  // the proof starts in reset, later resets are free
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // last write per carrier, the value a read must return
  reg     [WIDTH-1:0] shadow   [0:NUM_CARRIERS-1];
  reg     [WIDTH-1:0] expected;
  reg                 pending;
  integer             c;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        shadow[c] <= {WIDTH{1'b0}};
      end
      pending  <= 1'b0;
      expected <= {WIDTH{1'b0}};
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

  always @(posedge clk) begin
    if (started && rst_n && pending) begin
      assert (rd_data == expected);
    end
  end

  // reads of a written carrier and of a write in the read cycle are reachable
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (pending && rd_data == 8'hA5 && expected == 8'hA5);
      cover (rd_en && wr_en && rd_carrier == wr_carrier && wr_data == 8'h3C);
    end
  end

endmodule
