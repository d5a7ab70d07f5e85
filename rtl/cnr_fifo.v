module cnr_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [  PTR_W:0] count
);

  reg  [WIDTH-1:0] mem                                  [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W:0] count_reg;
  wire             push;
  wire             pop;

  assign s_ready = (count_reg != DEPTH[PTR_W:0]);
  assign m_valid = (count_reg != {(PTR_W + 1) {1'b0}});
  assign m_data = mem[rd_ptr_reg];
  assign count = count_reg;
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= s_data;
    end
  end

endmodule
