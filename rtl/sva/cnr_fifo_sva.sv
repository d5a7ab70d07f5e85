module cnr_fifo_sva #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer PTR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire [  PTR_W:0] count
);

  // reference queue
  logic [WIDTH-1:0] queue[$];
  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (pop && queue.size() > 0) begin
        void'(queue.pop_front());
      end
      if (push) begin
        queue.push_back(s_data);
      end
    end
  end

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == queue.size())
  else $error("fifo count %0d, expected %0d", count, queue.size());

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("fifo count %0d above depth", count);

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (int'(count) < DEPTH))
  else $error("fifo s_ready does not follow the fill level");

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (count != 0))
  else $error("fifo m_valid does not follow the fill level");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_data == queue[0])
  else $error("fifo output out of order");

  // disable iff reads rst_n after the clock edge, so the attempt that starts at the last edge of a
  // one-cycle reset runs on into the emptied fifo. The antecedent takes the sampled rst_n to drop it
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_valid && !m_ready |=> m_valid && $stable(m_data))
  else $error("fifo output changed while stalled");

endmodule

bind cnr_fifo cnr_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_fifo_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
