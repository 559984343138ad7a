// Phase-locked loop assertions

module cvt_ffc_checker (
    input logic        clk,
    input logic        rst,
    input logic        enable,
    input logic        s_valid,
    input logic        m_valid,
    input logic [15:0] m_i,
    input logic [15:0] m_q,
    input logic [31:0] step_reg,
    input logic [31:0] integral_reg,
    input logic [ 3:0] loop_reg,
    input logic        hold,
    input logic        s_transfer,
    input logic        transfer_request,
    input logic [31:0] transfer_amount
);

  wire active = !rst && enable;

  // Reset or disable clears the loop and the output
  assert property (@(posedge clk) !active |=> (step_reg == '0) && (integral_reg == '0) && !m_valid)
  else $error("cvt_ffc: loop not cleared by reset");

  assert property (@(posedge clk) disable iff (!active) s_valid |=> !s_valid [* 14])
  else $error("cvt_ffc: samples closer than 15 cycles");

  assert property (@(posedge clk) disable iff (!active) s_valid |-> ##4 m_valid)
  else $error("cvt_ffc: sample not passed on after four cycles");

  assert property (@(posedge clk) disable iff (!active) m_valid |-> $past(s_valid, 4))
  else $error("cvt_ffc: output without an input");

  assert property (@(posedge clk) disable iff (!active) m_valid |-> !$isunknown({m_i, m_q}))
  else $error("cvt_ffc: unknown output sample");

  // The phase step of a sample is ready before the next sample can arrive
  assert property (@(posedge clk) disable iff (!active) loop_reg[2] |-> !s_valid)
  else $error("cvt_ffc: loop update meets the next sample");

  assert property (@(posedge clk) disable iff (!active) !$isunknown({step_reg, integral_reg}))
  else $error("cvt_ffc: unknown loop state");

  // The integrator stays at zero while the coarse loop acquires
  assert property (@(posedge clk) disable iff (!active) hold |=> (integral_reg == '0))
  else $error("cvt_ffc: integrator moved while held");

  // The amount offered to the coarse word stays put until the word takes it,
  // and a sample carries a transfer only after one was offered
  assert property (@(posedge clk) disable iff (!active) transfer_request && $past(transfer_request) |->
                   $stable(transfer_amount))
  else $error("cvt_ffc: transfer amount changed while offered");

  assert property (@(posedge clk) disable iff (!active) s_valid && s_transfer |-> $past(transfer_request, 4))
  else $error("cvt_ffc: transfer arrived without a request");

  assert property (@(posedge clk) disable iff (!active) s_valid && s_transfer |=> !transfer_request)
  else $error("cvt_ffc: request still offered after the transfer");

endmodule

bind cvt_ffc cvt_ffc_checker u_cvt_ffc_checker (
    .clk         (clk),
    .rst         (rst),
    .enable      (enable),
    .s_valid     (s_valid),
    .m_valid     (m_valid),
    .m_i         (m_i),
    .m_q         (m_q),
    .step_reg    (step_reg),
    .integral_reg(integral_reg),
    .loop_reg    (loop_reg),
    .hold        (hold),
    .s_transfer  (s_transfer),
    .transfer_request(transfer_request),
    .transfer_amount(transfer_amount)
);
