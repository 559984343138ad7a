// Shared encoder assertions

module cvt_enc_checker (
    input logic         clk,
    input logic         rst,
    input logic         s_valid,
    input logic         s_ready,
    input logic [174:0] s_info,
    input logic [  1:0] s_tag,
    input logic         m_valid,
    input logic [ 79:0] m_parity,
    input logic [  1:0] m_tag
);

  // Accept to result: 80 rows plus three pipeline stages
  localparam LATENCY = 83;
  localparam JOB_CYCLES = 80;

  wire accept = s_valid && s_ready;

  // Nothing moves in reset
  assert property (@(posedge clk) rst |-> !s_ready)
  else $error("cvt_enc: s_ready in reset");

  // A request holds until taken
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid && $stable(
      s_info
  ) && $stable(
      s_tag
  ))
  else $error("cvt_enc: request changed before it was taken");

  // Every job returns once, on time, with its tag
  assert property (@(posedge clk) disable iff (rst) accept |-> ##LATENCY m_valid)
  else $error("cvt_enc: result not %0d cycles after the job", LATENCY);

  assert property (@(posedge clk) disable iff (rst) m_valid |-> $past(accept, LATENCY))
  else $error("cvt_enc: result without a job");

  assert property (@(posedge clk) disable iff (rst) accept |-> ##LATENCY m_tag == $past(
      s_tag, LATENCY
  ))
  else $error("cvt_enc: result tag differs from the job");

  // One parity bit per cycle: a new job at most every 80 cycles
  assert property (@(posedge clk) disable iff (rst) accept |=> !accept [* JOB_CYCLES - 1])
  else $error("cvt_enc: job taken while the previous one still issues rows");

  // Result is a pulse
  assert property (@(posedge clk) disable iff (rst) m_valid |=> !m_valid)
  else $error("cvt_enc: result longer than one cycle");

  assert property (@(posedge clk) disable iff (rst) !$isunknown({s_ready, m_valid}))
  else $error("cvt_enc: unknown handshake");

  assert property (@(posedge clk) disable iff (rst) m_valid |-> !$isunknown({m_parity, m_tag}))
  else $error("cvt_enc: unknown result");

endmodule

bind cvt_enc cvt_enc_checker u_cvt_enc_checker (
    .clk     (clk),
    .rst     (rst),
    .s_valid (s_valid),
    .s_ready (s_ready),
    .s_info  (s_info),
    .s_tag   (s_tag),
    .m_valid (m_valid),
    .m_parity(m_parity),
    .m_tag   (m_tag)
);
