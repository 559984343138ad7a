// Receive front end assertions

module cvt_rxfe_checker (
    input logic                     clk,
    input logic                     rst,
    input logic                     enable,
    input logic                     strobe,
    input logic [   `CVT_CFG_W-1:0] cfg,
    input logic                     m_valid,
    input logic [`CVT_SAMPLE_W-1:0] m_i,
    input logic [`CVT_SAMPLE_W-1:0] m_q,
    input logic [   `CVT_TAG_W-1:0] m_tag,
    input logic                     signal_step
);

  // Nothing leaves while the chain is held in reset
  assert property (@(posedge clk) rst || !enable |-> !m_valid)
  else $error("cvt_rxfe: output while disabled");

  // At most one output per sample window, so the chain never outruns the strobe
  assert property (@(posedge clk) disable iff (rst || !enable) m_valid |=> !m_valid [* 14])
  else $error("cvt_rxfe: outputs closer than 15 cycles");

  // Signal step: low in reset, known, and a single-cycle pulse
  assert property (@(posedge clk) rst || !enable |-> !signal_step)
  else $error("cvt_rxfe: signal step while disabled");

  assert property (@(posedge clk) disable iff (rst || !enable) !$isunknown(signal_step))
  else $error("cvt_rxfe: unknown signal step");

  assert property (@(posedge clk) disable iff (rst || !enable) signal_step |=> !signal_step)
  else $error("cvt_rxfe: signal step longer than one cycle");

  assert property (@(posedge clk) disable iff (rst || !enable) !$isunknown(m_valid))
  else $error("cvt_rxfe: unknown valid");

  assert property (@(posedge clk) disable iff (rst || !enable) m_valid |-> !$isunknown(
      {m_i, m_q, m_tag}
  ))
  else $error("cvt_rxfe: unknown output sample");

  // Consecutive outputs are F samples apart in time while the rate holds
  logic [  `CVT_TAG_W-1:0] last_tag;
  logic                    have_last;
  logic [`CVT_LOG2F_W-1:0] last_log2f;
  always_ff @(posedge clk) begin
    if (rst || !enable) begin
      have_last <= 1'b0;
    end else if (m_valid) begin
      have_last  <= 1'b1;
      last_tag   <= m_tag;
      last_log2f <= cfg[`CVT_CFG_LOG2F];
    end
  end

  assert property (@(posedge clk) disable iff (rst || !enable)
      m_valid && have_last && (cfg[`CVT_CFG_LOG2F] == last_log2f) |->
      m_tag == last_tag + (`CVT_TAG_W'(1) << last_log2f))
  else $error("cvt_rxfe: tag did not advance by F");

endmodule

bind cvt_rxfe cvt_rxfe_checker u_cvt_rxfe_checker (
    .clk        (clk),
    .rst        (rst),
    .enable     (enable),
    .strobe     (strobe),
    .cfg        (cfg),
    .m_valid    (m_valid),
    .m_i        (m_i),
    .m_q        (m_q),
    .m_tag      (m_tag),
    .signal_step(signal_step)
);
