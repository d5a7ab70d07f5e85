module cnr_ldpc_pool_sva #(
    parameter integer NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                   wr_en,
    input logic [NUM_ENGINES-1:0] rd_valid,
    input logic [NUM_ENGINES-1:0] rd_ready,
    input logic [NUM_ENGINES-1:0] rd_data_valid
);

  logic [NUM_ENGINES-1:0] granted[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted[0] <= '0;
      granted[1] <= '0;
    end else begin
      granted[0] <= rd_valid & rd_ready;
      granted[1] <= granted[0];
    end
  end

  // one port: a write, or one read, a cycle
  wire p_one_access = (rd_ready & (rd_ready - 1'b1)) == '0 && !(wr_en && rd_ready != '0);

  // the intake is never refused, and every read returns two cycles after its grant
  wire p_read_latency = rd_data_valid == granted[1];

  // a waiting read is granted when no write takes the port
  wire p_read_served = wr_en || rd_valid == '0 || (rd_valid & rd_ready) != '0;

`ifdef FORMAL
`ifdef CNR_INVARIANTS
  always_comb begin
    if (rst_n) begin
      f_one_access : assert (p_one_access);
      f_read_latency : assert (p_read_latency);
      f_read_served : assert (p_read_served);
    end
  end
`endif
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_one_access :
  assert property (p_one_access)
  else $error("two accesses granted in one cycle");
  a_read_latency :
  assert property (p_read_latency)
  else $error("pool read data not two cycles after its grant");
  a_read_served :
  assert property (p_read_served)
  else $error("pool port idle while a read waits");
`endif

endmodule

bind cnr_ldpc_pool cnr_ldpc_pool_sva #(
    .NUM_ENGINES(NUM_ENGINES)
) u_pool_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_en        (wr_en),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_data_valid(rd_data_valid)
);
