// Event counter assertions: step range and carry spacing

module cvt_regs_counter_checker #(
    parameter STEP_W = 1
) (
    input logic              clk,
    input logic              rst,
    input logic [STEP_W-1:0] step,
    input logic              carry,
    input logic              high_full
);

  // The upper increment is formed from flags up to two cycles old, so a carry
  // must not follow another within two cycles. Every step below 64 keeps the
  // low byte too far from its next wrap.
  assert property (@(posedge clk) disable iff (rst) 32'(step) < 32'd64)
  else $error("cvt_regs_counter: step of %0d, at least 64", step);

  // Saturated counts carry at every step and keep all ones, so only the
  // carries below the top are spaced
  assert property (@(posedge clk) disable iff (rst) carry && !high_full |=> !carry ##1 !carry)
  else $error("cvt_regs_counter: carry within two cycles of the last");

endmodule

bind cvt_regs_counter cvt_regs_counter_checker #(
    .STEP_W(STEP_W)
) u_cvt_regs_counter_checker (
    .clk      (clk),
    .rst      (rst_sampled),
    .step     (step),
    .carry    (carry),
    .high_full(high_full_reg)
);
