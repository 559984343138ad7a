// Every encoder result is a codeword of the full 255-row parity-check matrix
`include "cvt_defs.vh"

module cvt_enc_syndrome_checker (
    input logic                        clk,
    input logic                        rst,
    input logic                        s_valid,
    input logic                        s_ready,
    input logic [  `CVT_INFO_BITS-1:0] s_info,
    input logic [     `CVT_PORT_W-1:0] s_tag,
    input logic                        m_valid,
    input logic [`CVT_PARITY_BITS-1:0] m_parity,
    input logic [     `CVT_PORT_W-1:0] m_tag
);

  `include "cvt_code_tables.vh"

  // Jobs in flight, in order of acceptance
  logic [`CVT_INFO_BITS-1:0] info_queue    [$];
  logic [   `CVT_PORT_W-1:0] tag_queue     [$];
  logic [`CVT_CODE_BITS-1:0] codeword;
  logic                      job_pending;
  logic                      syndrome_zero;
  logic                      tag_match;

  // Syndrome of the oldest job's codeword. The 255 rows are summed only in a cycle
  // with a result, because the assertion reads them only then and the sum on every
  // clock took about half of the top-level simulation time in Verilator.
  always_comb begin
    job_pending = info_queue.size() > 0;
    codeword = {m_parity, job_pending ? info_queue[0] : {`CVT_INFO_BITS{1'b0}}};
    syndrome_zero = 1'b1;
    if (m_valid && job_pending) begin
      for (int row = 0; row < `CVT_CODE_BITS; row++) begin
        logic check_bit;
        check_bit = 1'b0;
        for (int j = 0; j < `CVT_ROW_WEIGHT; j++)
        check_bit ^= codeword[(int'(cvt_code_column(4'(j)))+row)%`CVT_CODE_BITS];
        if (check_bit !== 1'b0) syndrome_zero = 1'b0;
      end
    end
    tag_match = job_pending && (m_tag == tag_queue[0]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      info_queue.delete();
      tag_queue.delete();
    end else begin
      if (m_valid && job_pending) begin
        void'(info_queue.pop_front());
        void'(tag_queue.pop_front());
      end
      if (s_valid && s_ready) begin
        info_queue.push_back(s_info);
        tag_queue.push_back(s_tag);
      end
    end
  end

  a_result_has_job :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> job_pending);
  a_zero_syndrome :
  assert property (@(posedge clk) disable iff (rst) m_valid && job_pending |-> syndrome_zero);
  a_tag :
  assert property (@(posedge clk) disable iff (rst) m_valid && job_pending |-> tag_match);
  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown({s_ready, m_valid}));
  a_input_stable :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid && $stable(
      s_info
  ) && $stable(
      s_tag
  ));
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) m_valid ##1 s_valid && s_ready);

endmodule

bind cvt_enc cvt_enc_syndrome_checker u_syndrome_checker (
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
