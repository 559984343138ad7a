// Decoder output assertions for the AXI4-Stream rules, whole packets and no wait on the FIFO

module cvt_dec_out_checker (
    input logic        clk,
    input logic        rst,
    input logic        fin_valid,
    input logic        writing_reg,
    input logic        fifo_ready,
    input logic [31:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,
    input logic [ 1:0] m_axis_tid
);

  logic [3:0] beat_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      beat_reg <= m_axis_tlast ? 4'd0 : beat_reg + 4'd1;
    end
  end

  // Nothing offered in reset
  assert property (@(posedge clk) rst |-> !m_axis_tvalid)
  else $error("cvt_dec_out: tvalid in reset");

  // A transfer offered stays offered and unchanged until taken
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tlast, m_axis_tid}
  ))
  else $error("cvt_dec_out: transfer withdrawn or changed under backpressure");

  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast, m_axis_tid}
  ))
  else $error("cvt_dec_out: unknown transfer");

  // Packets of exactly 12 words
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid |-> (m_axis_tlast == (beat_reg == 4'd11)))
  else $error("cvt_dec_out: tlast on beat %0d", beat_reg);

  // Room is reserved at the finish, so the packet writer never waits
  assert property (@(posedge clk) disable iff (rst) writing_reg |-> fifo_ready)
  else $error("cvt_dec_out: FIFO full while writing a packet");

  assert property (@(posedge clk) disable iff (rst) fin_valid |-> !writing_reg)
  else $error("cvt_dec_out: job finished while a packet is being written");

endmodule

bind cvt_dec_out cvt_dec_out_checker u_cvt_dec_out_checker (
    .clk          (clk),
    .rst          (rst),
    .fin_valid    (fin_valid),
    .writing_reg  (writing_reg),
    .fifo_ready   (fifo_ready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid)
);
