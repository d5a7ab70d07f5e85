// Takes the place of the pool's single-port RAM in the bank harness. Pool words only reach the engines,
// which the harness replaces, so a read returns a free word and a write is dropped.
module cnr_ram_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  wire [WIDTH-1:0] free;

`ifndef FORMAL
  assign free = {WIDTH{1'b0}};
`endif

  always @(posedge clk) begin
    if (en && !we) begin
      rdata <= free;
    end
  end

  wire unused = ^{addr, wdata};

endmodule
