// Transmit queue port assertions

module cvt_txq_port_checker (
    input logic         clk,
    input logic         rst,
    input logic         enable,
    input logic         time_set_event,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         enc_request,
    input logic         enc_grant,
    input logic         enc_done,
    input logic         m_frame_valid,
    input logic         m_frame_ready,
    input logic [255:0] m_frame_bits,
    input logic [ 63:0] m_frame_launch,
    input logic [  3:0] ev_refused_count,
    input logic [  1:0] dead,
    input logic [  1:0] code_count,
    input logic [  3:0] busy_count,
    input logic         done_live,
    input logic [  8:0] state_flat,
    input logic [  1:0] parity_ptr,
    input logic         ingest_open,
    input logic         skip
);

  localparam SLOT_CODE = 3'd3;
  localparam SLOTS = 3;

  wire [2:0] parity_state = state_flat[parity_ptr*3+:3];

  // Nothing is taken in reset or while disabled
  assert property (@(posedge clk) rst || !enable |-> !s_axis_tready && !m_frame_valid && !enc_request)
  else $error("cvt_txq_port: handshake open in reset or while disabled");

  // Backpressure only with every slot taken
  assert property (@(posedge clk) disable iff (rst) enable && !s_axis_tready |-> !skip && !ingest_open)
  else $error("cvt_txq_port: tready low with a slot free");

  assert property (@(posedge clk) disable iff (rst) !ingest_open |-> busy_count == SLOTS)
  else $error("cvt_txq_port: ingest closed with %0d slots busy", busy_count);

  // Grants and results
  assert property (@(posedge clk) disable iff (rst) enc_grant |-> enc_request)
  else $error("cvt_txq_port: grant without a request");

  assert property (@(posedge clk) disable iff (rst) done_live |-> parity_state == SLOT_CODE)
  else $error("cvt_txq_port: encoder result without a slot waiting for it");

  // Jobs in flight: at most three, the request register and two in the encoder
  assert property (@(posedge clk) disable iff (rst) 3'(dead) + 3'(code_count) <= 3'd3)
  else $error("cvt_txq_port: %0d dead and %0d live jobs", dead, code_count);

  // A frame on offer holds until taken, a flush or a time set
  assert property (@(posedge clk) disable iff (rst)
      m_frame_valid && !m_frame_ready |=> !enable || time_set_event ||
      (m_frame_valid && $stable(m_frame_bits) && $stable(m_frame_launch)))
  else $error("cvt_txq_port: frame changed before it was taken");

  assert property (@(posedge clk) disable iff (rst) m_frame_valid |-> m_frame_bits[255] == 1'b0)
  else $error("cvt_txq_port: appended bit not zero");

  assert property (@(posedge clk) disable iff (rst) ev_refused_count <= 4'd3)
  else $error("cvt_txq_port: %0d refusals in one cycle", ev_refused_count);

  assert property (@(posedge clk) disable iff (rst)
      !$isunknown({s_axis_tready, m_frame_valid, enc_request, ev_refused_count}))
  else $error("cvt_txq_port: unknown control output");

  assert property (@(posedge clk) disable iff (rst) m_frame_valid |-> !$isunknown(m_frame_launch))
  else $error("cvt_txq_port: unknown launch time on offer");

endmodule

bind cvt_txq_port cvt_txq_port_checker u_cvt_txq_port_checker (
    .clk             (clk),
    .rst             (rst),
    .enable          (enable),
    .time_set_event  (time_set_event),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .enc_request     (enc_request),
    .enc_grant       (enc_grant),
    .enc_done        (enc_done),
    .m_frame_valid   (m_frame_valid),
    .m_frame_ready   (m_frame_ready),
    .m_frame_bits    (m_frame_bits),
    .m_frame_launch  (m_frame_launch),
    .ev_refused_count(ev_refused_count),
    .dead            (dead_reg),
    .code_count      (code_count),
    .busy_count      (busy_count),
    .done_live       (done_live),
    .state_flat      (state_flat),
    .parity_ptr      (parity_ptr_reg),
    .ingest_open     (ingest_open),
    .skip            (skip_reg)
);
