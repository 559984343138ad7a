`include "cvt_defs.vh"

// Phase-locked loop driven from a stimulus file; dumps the NCO phase of every sample
module tb_ffc;

  `include "tb_sync_stim.svh"

  wire m_valid;
  wire [SAMPLE_W-1:0] m_i;
  wire [SAMPLE_W-1:0] m_q;
  wire [TAG_W-1:0] m_tag;

  cvt_ffc dut (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .restart(1'b0),
      .hold   (1'b0),
      .coast  (1'b0),
      .cfg    (cfg),
      .s_valid(s_valid),
      .s_i    (s_i),
      .s_q    (s_q),
      .s_tag  (s_tag),
      .s_transfer(1'b0),
      .m_valid(m_valid),
      .m_i    (m_i),
      .m_q    (m_q),
      .m_tag  (m_tag),
      // verilator lint_off PINCONNECTEMPTY
      .transfer_request(),
      .transfer_amount ()
      // verilator lint_on PINCONNECTEMPTY
  );

  `include "tb_tag_order.svh"

  // Phase used for each sample, with its tag
  always @(posedge clk) begin
    if (s_valid && enable) begin
      $fdisplay(dump, "%0d %0d", $signed(s_tag), dut.phase_reg);
    end
  end

  initial begin
    stim_open("tb_ffc", "phase.txt");
    stim_reset();
    while (stim_read()) stim_send();
    stim_drain(100);

    check_tag_count();
    stim_report("");
  end

endmodule
