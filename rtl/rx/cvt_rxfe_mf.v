`include "cvt_defs.vh"

// 33-tap root-raised-cosine matched filter for both rails at four samples
// per symbol. The taps are symmetric, so pairs are added first and the 17
// products of a sample are shared by two multipliers per rail over nine
// cycles. The output tag is the input tag 16 samples back.

module cvt_rxfe_mf (
    input wire clk,
    input wire rst,

    input wire [`CVT_LOG2F_W-1:0] log2f,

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
  localparam TAG_W = `CVT_TAG_W;
  localparam TAPS = 33;
  localparam CENTRE = 16;
  localparam LINE_W = TAPS * SAMPLE_W;
  localparam ISSUES = 9;
  localparam ACC_W = 29;
  localparam OUT_SHIFT = 11;

  // The rounding constant seeds one half of the sum
  localparam signed [ACC_W-1:0] ROUNDING = 1 <<< (OUT_SHIFT - 1);

  // Peak 2047; the first half, the centre is index 16
  function automatic signed [11:0] mf_coef;
    input [4:0] index;
    begin
      case (index)
        5'd0: mf_coef = 12'sd4;
        5'd1: mf_coef = 12'sd25;
        5'd2: mf_coef = 12'sd18;
        5'd3: mf_coef = -12'sd18;
        5'd4: mf_coef = -12'sd48;
        5'd5: mf_coef = -12'sd28;
        5'd6: mf_coef = 12'sd48;
        5'd7: mf_coef = 12'sd122;
        5'd8: mf_coef = 12'sd107;
        5'd9: mf_coef = -12'sd41;
        5'd10: mf_coef = -12'sd253;
        5'd11: mf_coef = -12'sd352;
        5'd12: mf_coef = -12'sd158;
        5'd13: mf_coef = 12'sd387;
        5'd14: mf_coef = 12'sd1136;
        5'd15: mf_coef = 12'sd1788;
        5'd16: mf_coef = 12'sd2047;
        default: mf_coef = 12'sd0;
      endcase
    end
  endfunction

  // Delay lines, newest sample in the low word
  reg [LINE_W-1:0] line_i_reg;
  reg [LINE_W-1:0] line_q_reg;
  reg [ TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      line_i_reg <= {LINE_W{1'b0}};
      line_q_reg <= {LINE_W{1'b0}};
      tag_reg <= {TAG_W{1'b0}};
    end else if (s_valid) begin
      line_i_reg <= {line_i_reg[LINE_W-SAMPLE_W-1:0], s_i};
      line_q_reg <= {line_q_reg[LINE_W-SAMPLE_W-1:0], s_q};
      tag_reg <= s_tag;
    end
  end

  // Issue sequence: nine cycles after each new sample. The count runs 0 to 8
  // while issuing and rests at 9, so the tap indexes below are its bits.
  localparam [3:0] ISSUE_IDLE = ISSUES;
  reg [3:0] issue_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_count_reg <= ISSUE_IDLE;
    end else if (s_valid) begin
      issue_count_reg <= 4'd0;
    end else if (issue_count_reg != ISSUE_IDLE) begin
      issue_count_reg <= issue_count_reg + 4'd1;
    end
  end

  wire issuing = (issue_count_reg != ISSUE_IDLE);

  // Multiplier A takes pairs 0 to 7 and then the centre, B takes pairs 8 to 15
  wire centre_step = issue_count_reg[3];
  wire [4:0] index_a = {issue_count_reg[3], 1'b0, issue_count_reg[2:0]};
  wire [4:0] index_b = {2'b01, issue_count_reg[2:0]};

  // The pair sum is halved to fit the multiplier, so its LSB is dropped
  function automatic [SAMPLE_W-1:0] pair_half;
    input [LINE_W-1:0] line;
    input [4:0] index;
    // verilator lint_off UNUSEDSIGNAL
    reg signed [SAMPLE_W:0] pair;
    // verilator lint_on UNUSEDSIGNAL
    begin
      if (index == CENTRE) begin
        pair = {line[CENTRE*SAMPLE_W+SAMPLE_W-1], line[CENTRE*SAMPLE_W+:SAMPLE_W]};
      end else begin
        pair = $signed({line[index*SAMPLE_W+SAMPLE_W-1], line[index*SAMPLE_W+:SAMPLE_W]}) + $signed(
            {line[(TAPS-1-index)*SAMPLE_W+SAMPLE_W-1], line[(TAPS-1-index)*SAMPLE_W+:SAMPLE_W]});
      end
      pair_half = pair[SAMPLE_W:1];
    end
  endfunction

  reg signed [        11:0] coef_a_reg;
  reg signed [        11:0] coef_b_reg;
  reg signed [SAMPLE_W-1:0] pair_ia_reg;
  reg signed [SAMPLE_W-1:0] pair_ib_reg;
  reg signed [SAMPLE_W-1:0] pair_qa_reg;
  reg signed [SAMPLE_W-1:0] pair_qb_reg;
  reg        [         2:0] valid_pipe_reg;
  reg        [         1:0] first_pipe_reg;
  reg        [         2:0] last_pipe_reg;

  always @(posedge clk) begin
    coef_a_reg  <= mf_coef(index_a);
    coef_b_reg  <= centre_step ? 12'sd0 : mf_coef(index_b);
    pair_ia_reg <= pair_half(line_i_reg, index_a);
    pair_ib_reg <= pair_half(line_i_reg, index_b);
    pair_qa_reg <= pair_half(line_q_reg, index_a);
    pair_qb_reg <= pair_half(line_q_reg, index_b);
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= 3'b000;
      first_pipe_reg <= 2'b00;
      last_pipe_reg  <= 3'b000;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[1:0], issuing};
      first_pipe_reg <= {first_pipe_reg[0], issue_count_reg == 4'd0};
      last_pipe_reg  <= {last_pipe_reg[1:0], centre_step && issuing};
    end
  end

  // Two multipliers per rail
  wire signed [27:0] product_ia;
  wire signed [27:0] product_ib;
  wire signed [27:0] product_qa;
  wire signed [27:0] product_qb;

  cvt_mul12x16 u_mul_ia (
      .clk(clk),
      .en (1'b1),
      .a  (coef_a_reg),
      .b  (pair_ia_reg),
      .p  (product_ia)
  );

  cvt_mul12x16 u_mul_ib (
      .clk(clk),
      .en (1'b1),
      .a  (coef_b_reg),
      .b  (pair_ib_reg),
      .p  (product_ib)
  );

  cvt_mul12x16 u_mul_qa (
      .clk(clk),
      .en (1'b1),
      .a  (coef_a_reg),
      .b  (pair_qa_reg),
      .p  (product_qa)
  );

  cvt_mul12x16 u_mul_qb (
      .clk(clk),
      .en (1'b1),
      .a  (coef_b_reg),
      .b  (pair_qb_reg),
      .p  (product_qb)
  );

  // Accumulate each multiplier on its own, then add the halves
  reg signed [ACC_W-1:0] acc_ia_reg;
  reg signed [ACC_W-1:0] acc_ib_reg;
  reg signed [ACC_W-1:0] acc_qa_reg;
  reg signed [ACC_W-1:0] acc_qb_reg;
  reg                    acc_done_reg;

  function automatic signed [ACC_W-1:0] widen;
    input signed [27:0] value;
    begin
      widen = {{(ACC_W - 28) {value[27]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      acc_ia_reg   <= {ACC_W{1'b0}};
      acc_ib_reg   <= {ACC_W{1'b0}};
      acc_qa_reg   <= {ACC_W{1'b0}};
      acc_qb_reg   <= {ACC_W{1'b0}};
      acc_done_reg <= 1'b0;
    end else begin
      acc_done_reg <= valid_pipe_reg[2] && last_pipe_reg[2];
      if (first_pipe_reg[1]) begin
        acc_ia_reg <= ROUNDING;
        acc_ib_reg <= {ACC_W{1'b0}};
        acc_qa_reg <= ROUNDING;
        acc_qb_reg <= {ACC_W{1'b0}};
      end else if (valid_pipe_reg[2]) begin
        acc_ia_reg <= acc_ia_reg + widen(product_ia);
        acc_ib_reg <= acc_ib_reg + widen(product_ib);
        acc_qa_reg <= acc_qa_reg + widen(product_qa);
        acc_qb_reg <= acc_qb_reg + widen(product_qb);
      end
    end
  end

  // Halves added in their own cycle, then shifted and saturated
  reg                  total_done_reg;
  reg signed [ACC_W:0] total_i_reg;
  reg signed [ACC_W:0] total_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      total_done_reg <= 1'b0;
      total_i_reg <= {(ACC_W + 1) {1'b0}};
      total_q_reg <= {(ACC_W + 1) {1'b0}};
    end else begin
      total_done_reg <= acc_done_reg;
      if (acc_done_reg) begin
        total_i_reg <= {acc_ia_reg[ACC_W-1], acc_ia_reg} + {acc_ib_reg[ACC_W-1], acc_ib_reg};
        total_q_reg <= {acc_qa_reg[ACC_W-1], acc_qa_reg} + {acc_qb_reg[ACC_W-1], acc_qb_reg};
      end
    end
  end

  function automatic [SAMPLE_W-1:0] shift_saturate;
    input signed [ACC_W:0] total;
    reg signed [ACC_W:0] shifted;
    begin
      shifted = total >>> OUT_SHIFT;
      if (shifted > 32767) begin
        shift_saturate = 16'h7fff;
      end else if (shifted < -32768) begin
        shift_saturate = 16'h8000;
      end else begin
        shift_saturate = shifted[SAMPLE_W-1:0];
      end
    end
  endfunction

  // Output tag, formed well ahead of the output so the subtraction has a
  // cycle of its own
  reg [TAG_W-1:0] output_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      output_tag_reg <= {TAG_W{1'b0}};
    end else begin
      output_tag_reg <= tag_reg - ({{(TAG_W - 5) {1'b0}}, 5'd16} << log2f);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_valid <= 1'b0;
      m_i <= {SAMPLE_W{1'b0}};
      m_q <= {SAMPLE_W{1'b0}};
      m_tag <= {TAG_W{1'b0}};
    end else begin
      m_valid <= total_done_reg;
      if (total_done_reg) begin
        m_i   <= shift_saturate(total_i_reg);
        m_q   <= shift_saturate(total_q_reg);
        m_tag <= output_tag_reg;
      end
    end
  end

endmodule
