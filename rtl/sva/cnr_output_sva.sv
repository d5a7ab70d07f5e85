`include "cnr_defs.vh"

module cnr_output_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer RING_W = 6,
    parameter integer END_W = 5,
    parameter integer PAY_W = 13,
    parameter integer QIDX_W = 5
) (
    input wire clk,
    input wire rst_n,

    input wire                           sym_valid,
    input wire                           sym_strobe,
    input wire [        `CNR_KIND_W-1:0] sym_kind,
    input wire                           sym_last,
    input wire                           sym_end,
    input wire                           m_axis_soft_tvalid,
    input wire                           m_axis_soft_tready,
    input wire [   `CNR_SOFT_DATA_W-1:0] m_axis_soft_tdata,
    input wire [   `CNR_SOFT_USER_W-1:0] m_axis_soft_tuser,
    input wire                           m_axis_soft_tlast,
    input wire                           m_axis_desc_tvalid,
    input wire                           m_axis_desc_tready,
    input wire [        `CNR_DESC_W-1:0] m_axis_desc_tdata,
    input wire                           rel_ready,
    input wire                           ret_valid,
    input wire                           ret_tlast,
    input wire [         `CNR_OUT_W-1:0] ret_outcome,
    input wire [         `CNR_RSN_W-1:0] ret_reason,
    input wire                           ret_tlock,
    input wire                           ret_clock,
    input wire                           ret_frozen,
    input wire [        `CNR_SLIP_W-1:0] ret_slips,
    input wire [       `CNR_PHASE_W-1:0] ret_fine_freq,
    input wire [    `CNR_FRAME_LO_W-1:0] ret_arrival_lo,
    input wire [`CNR_ARRIVAL_FRAC_W-1:0] ret_arrival_frac,
    input wire [       `CNR_COUNT_W-1:0] ret_count,
    input wire                           ret_overflow,
    input wire [       `CNR_COUNT_W-1:0] ret_erasures,
    input wire                           ret_gap,
    input wire                           ret_trunc,

    input wire                               s1_valid,
    input wire                               s1_launch,
    input wire                               s1_end,
    input wire                               s1_abort,
    input wire [                 QIDX_W-1:0] s1_end_qidx,
    input wire                               ctx_active,
    input wire [                 QIDX_W-1:0] ctx_qidx,
    input wire                               take_data,
    input wire [                  PAY_W-1:0] delivered,
    input wire [                  PAY_W-1:0] ctx_payload,
    input wire                               end_push,
    input wire [             `CNR_CAR_W-1:0] end_carrier,
    input wire [NUM_CARRIERS*(RING_W+1)-1:0] wr_ptr,
    input wire [NUM_CARRIERS*(RING_W+1)-1:0] rd_ptr,
    input wire [ NUM_CARRIERS*(END_W+1)-1:0] end_wr_ptr,
    input wire [ NUM_CARRIERS*(END_W+1)-1:0] end_rd_ptr
);

  // streams hold their beat while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_soft_tvalid && !m_axis_soft_tready |=> m_axis_soft_tvalid &&
      $stable(
      {m_axis_soft_tdata, m_axis_soft_tuser, m_axis_soft_tlast}
  ))
  else $error("soft beat dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_desc_tvalid && !m_axis_desc_tready |=> m_axis_desc_tvalid && $stable(
      m_axis_desc_tdata
  ))
  else $error("descriptor dropped or changed while stalled");

  // nothing offered or taken in reset
  assert property (@(posedge clk) !rst_n |-> !m_axis_soft_tvalid && !m_axis_desc_tvalid && !rel_ready)
  else $error("port active in reset");

  // a tlast report names the burst only
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid && ret_tlast |-> ret_outcome == `CNR_OUT_FOUND && ret_reason == `CNR_RSN_NONE &&
      {ret_tlock, ret_clock, ret_frozen, ret_slips, ret_fine_freq, ret_arrival_lo, ret_arrival_frac, ret_count,
       ret_overflow, ret_erasures, ret_gap, ret_trunc} == '0)
  else $error("tlast report with non-zero status fields");

  // symbol record contract
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && sym_last |-> sym_strobe && sym_kind == `CNR_KIND_DATA && sym_end)
  else $error("last data symbol without its end record");

  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && take_data && delivered == ctx_payload |-> s1_end || s1_abort)
  else $error("burst length reached without an end record");

  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_launch && ctx_active |-> s1_end || s1_abort)
  else $error("launch over an active burst without ending it");

  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_end && ctx_active |-> s1_end_qidx == ctx_qidx)
  else $error("end record names another burst");

  // per-carrier buffer and end list bounds
  genvar c;
  generate
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin : g_carrier
      wire [RING_W:0] ring_used = wr_ptr[c*(RING_W+1)+:RING_W+1] - rd_ptr[c*(RING_W+1)+:RING_W+1];
      wire [ END_W:0] ends_used = end_wr_ptr[c*(END_W+1)+:END_W+1] - end_rd_ptr[c*(END_W+1)+:END_W+1];

      assert property (@(posedge clk) disable iff (!rst_n) ring_used <= (1 << RING_W))
      else $error("soft buffer of carrier %0d overfilled", c);

      assert property (@(posedge clk) disable iff (!rst_n) ends_used <= (1 << END_W))
      else $error("end list of carrier %0d overfilled", c);

      // the end list is as deep as the queue, which holds the entry of every burst with a record here
      assert property (@(posedge clk) disable iff (!rst_n)
          end_push && end_carrier == c |-> ends_used < (1 << END_W))
      else $error("end record of carrier %0d written into a full end list", c);
    end
  endgenerate

endmodule

bind cnr_output cnr_output_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .RING_W      (RING_W),
    .END_W       (END_W),
    .PAY_W       (`CNR_PAY_W),
    .QIDX_W      (`CNR_QIDX_W)
) u_output_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .sym_valid         (sym_valid),
    .sym_strobe        (sym_strobe),
    .sym_kind          (sym_kind),
    .sym_last          (sym_last),
    .sym_end           (sym_end),
    .m_axis_soft_tvalid(m_axis_soft_tvalid),
    .m_axis_soft_tready(m_axis_soft_tready),
    .m_axis_soft_tdata (m_axis_soft_tdata),
    .m_axis_soft_tuser (m_axis_soft_tuser),
    .m_axis_soft_tlast (m_axis_soft_tlast),
    .m_axis_desc_tvalid(m_axis_desc_tvalid),
    .m_axis_desc_tready(m_axis_desc_tready),
    .m_axis_desc_tdata (m_axis_desc_tdata),
    .rel_ready         (rel_ready),
    .ret_valid         (ret_valid),
    .ret_tlast         (ret_tlast),
    .ret_outcome       (ret_outcome),
    .ret_reason        (ret_reason),
    .ret_tlock         (ret_tlock),
    .ret_clock         (ret_clock),
    .ret_frozen        (ret_frozen),
    .ret_slips         (ret_slips),
    .ret_fine_freq     (ret_fine_freq),
    .ret_arrival_lo    (ret_arrival_lo),
    .ret_arrival_frac  (ret_arrival_frac),
    .ret_count         (ret_count),
    .ret_overflow      (ret_overflow),
    .ret_erasures      (ret_erasures),
    .ret_gap           (ret_gap),
    .ret_trunc         (ret_trunc),
    .s1_valid          (s1_valid_reg),
    .s1_launch         (s1_launch_reg),
    .s1_end            (s1_end_reg),
    .s1_abort          (s1_abort_reg),
    .s1_end_qidx       (s1_end_qidx_reg),
    .ctx_active        (ctx_active),
    .ctx_qidx          (ctx_qidx),
    .take_data         (take_data),
    .delivered         (delivered),
    .ctx_payload       (ctx_payload),
    .end_push          (s2_valid_reg && s2_end_push_reg),
    .end_carrier       (s2_carrier_reg),
    .wr_ptr            (wr_ptr_reg),
    .rd_ptr            (rd_ptr),
    .end_wr_ptr        (end_wr_reg),
    .end_rd_ptr        (u_arb.end_rd_reg)
);
