`include "cvt_defs.vh"

// DC removal for both rails: a first-order estimate with a time constant of
// 2**SHIFT samples is subtracted from every sample.

module cvt_rxfe_dc #(
    parameter SHIFT = 12
) (
    input wire clk,
    input wire rst,

    input wire                            s_valid,
    input wire signed [`CVT_SAMPLE_W-1:0] s_i,
    input wire signed [`CVT_SAMPLE_W-1:0] s_q,
    input wire        [   `CVT_TAG_W-1:0] s_tag,

    output reg                            m_valid,
    output reg signed [`CVT_SAMPLE_W-1:0] m_i,
    output reg signed [`CVT_SAMPLE_W-1:0] m_q,
    output reg        [   `CVT_TAG_W-1:0] m_tag
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam ESTIMATE_W = SAMPLE_W + SHIFT + 1;

  reg signed [ESTIMATE_W-1:0] estimate_i_reg;
  reg signed [ESTIMATE_W-1:0] estimate_q_reg;

  wire signed [SAMPLE_W:0] offset_i = estimate_i_reg[ESTIMATE_W-1:SHIFT];
  wire signed [SAMPLE_W:0] offset_q = estimate_q_reg[ESTIMATE_W-1:SHIFT];
  wire signed [SAMPLE_W+1:0] removed_i = {{2{s_i[SAMPLE_W-1]}}, s_i} - {offset_i[SAMPLE_W], offset_i};
  wire signed [SAMPLE_W+1:0] removed_q = {{2{s_q[SAMPLE_W-1]}}, s_q} - {offset_q[SAMPLE_W], offset_q};

  function automatic [SAMPLE_W-1:0] saturate;
    input signed [SAMPLE_W+1:0] value;
    begin
      if (value > 32767) begin
        saturate = 16'h7fff;
      end else if (value < -32768) begin
        saturate = 16'h8000;
      end else begin
        saturate = value[SAMPLE_W-1:0];
      end
    end
  endfunction

  // The estimate moves by the output over 2**SHIFT, one cycle after the
  // sample, which keeps the subtraction and the accumulation apart.
  reg                       update_reg;
  reg signed [SAMPLE_W+1:0] removed_i_reg;
  reg signed [SAMPLE_W+1:0] removed_q_reg;

  always @(posedge clk) begin
    removed_i_reg <= removed_i;
    removed_q_reg <= removed_q;
  end

  always @(posedge clk) begin
    if (rst) begin
      update_reg <= 1'b0;
      estimate_i_reg <= {ESTIMATE_W{1'b0}};
      estimate_q_reg <= {ESTIMATE_W{1'b0}};
    end else begin
      update_reg <= s_valid;
      if (update_reg) begin
        estimate_i_reg <= estimate_i_reg + {{(ESTIMATE_W - SAMPLE_W - 2) {removed_i_reg[SAMPLE_W+1]}}, removed_i_reg};
        estimate_q_reg <= estimate_q_reg + {{(ESTIMATE_W - SAMPLE_W - 2) {removed_q_reg[SAMPLE_W+1]}}, removed_q_reg};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_valid <= 1'b0;
      m_i <= {SAMPLE_W{1'b0}};
      m_q <= {SAMPLE_W{1'b0}};
      m_tag <= {`CVT_TAG_W{1'b0}};
    end else begin
      m_valid <= s_valid;
      if (s_valid) begin
        m_i   <= saturate(removed_i);
        m_q   <= saturate(removed_q);
        m_tag <= s_tag;
      end
    end
  end

endmodule
