module cnr_regs_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire        s_axil_wready,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arready,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        counter_load,
    input wire        realign_req,
    input wire        flush_req,
    input wire        pre_wr_en
);

  // nothing taken or offered in reset
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid)
  else $error("register bus active in reset");

  // responses held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("read response dropped or changed");

  // address and data are taken together, one write at a time
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == s_axil_wready)
  else $error("write channels taken apart");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready)
  else $error("write taken with a response pending");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |-> s_axil_awvalid)
  else $error("ready without a request");

  // requests are single-cycle pulses
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_load || realign_req || flush_req || pre_wr_en |=> !counter_load && !realign_req && !flush_req &&
      !pre_wr_en)
  else $error("request pulse longer than a cycle");

endmodule

bind cnr_regs cnr_regs_sva u_regs_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .counter_load  (counter_load),
    .realign_req   (realign_req),
    .flush_req     (flush_req),
    .pre_wr_en     (pre_wr_en)
);
