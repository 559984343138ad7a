`include "cvt_defs.vh"

// Halfband decimation by F = 2**log2f for both rails, up to four stages.
// Stage j (1 next to the ADC) takes a sample every 2**(j-1) input samples and
// gives one every 2**j. Its sum is worked out in the window in which the
// input count has exactly j-1 trailing ones, so the windows of the stages
// never meet and one multiplier per rail serves the whole cascade. Each stage
// moves the tag back by its own group delay, five of its input samples.

module cvt_hb_decim (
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
  localparam TAG_HALF = TAG_W / 2;
  localparam STAGES = 4;
  localparam LENGTH = 11;
  localparam CENTRE = 5;
  localparam SIDE_TAPS = 6;
  localparam LINE_W = LENGTH * SAMPLE_W;
  localparam ACC_W = 29;
  localparam COEF_SHIFT = 12;

  // The rounding constant joins the centre tap, so no adder follows the sum
  localparam signed [ACC_W-1:0] ROUNDING = 1 <<< (COEF_SHIFT - 1);
  localparam [3:0] ISSUE_FIRST = 4'd1;
  localparam [3:0] ISSUE_LAST = ISSUE_FIRST + SIDE_TAPS - 1;

  // Input count and the cycle within the current sample
  reg [3:0] count_reg;
  reg [3:0] cycle_reg;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= 4'd15;
      cycle_reg <= 4'd15;
    end else if (s_valid) begin
      count_reg <= count_reg + 4'd1;
      cycle_reg <= 4'd0;
    end else if (cycle_reg != 4'd15) begin
      cycle_reg <= cycle_reg + 4'd1;
    end
  end

  // Stage whose output is due in this window
  reg [2:0] mac_stage;
  always @(*) begin
    casez (count_reg)
      4'b???0: mac_stage = 3'd1;
      4'b??01: mac_stage = 3'd2;
      4'b?011: mac_stage = 3'd3;
      4'b0111: mac_stage = 3'd4;
      default: mac_stage = 3'd5;
    endcase
  end

  wire mac_active = (mac_stage != 3'd5) && ({1'b0, mac_stage} <= {1'b0, log2f});

  // Sums leave the shared arithmetic here
  wire sum_done;
  wire signed [SAMPLE_W-1:0] sum_i;
  wire signed [SAMPLE_W-1:0] sum_q;
  reg [2:0] sum_stage_reg;

  // Delay lines, newest sample in the low word
  wire [LINE_W-1:0] line_i[1:STAGES];
  wire [LINE_W-1:0] line_q[1:STAGES];
  wire [TAG_W-1:0] output_tag[0:STAGES];

  assign output_tag[0] = s_tag;

  genvar stage;
  generate
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
      reg  [  LINE_W-1:0] line_i_reg;
      reg  [  LINE_W-1:0] line_q_reg;
      reg  [   TAG_W-1:0] tag_reg;
      reg  [   TAG_W-1:0] output_tag_reg;
      wire                push_first = (stage == 1) && s_valid;
      wire                push_later = (stage > 1) && sum_done && (sum_stage_reg == stage - 1);
      wire [SAMPLE_W-1:0] upstream_i = (stage == 1) ? s_i : sum_i;
      wire [SAMPLE_W-1:0] upstream_q = (stage == 1) ? s_q : sum_q;
      localparam [TAG_W-1:0] GROUP_DELAY = CENTRE << (stage - 1);

      always @(posedge clk) begin
        if (rst) begin
          line_i_reg <= {LINE_W{1'b0}};
          line_q_reg <= {LINE_W{1'b0}};
          tag_reg <= {TAG_W{1'b0}};
        end else if ((log2f >= stage) && (push_first || push_later)) begin
          line_i_reg <= {line_i_reg[LINE_W-SAMPLE_W-1:0], upstream_i};
          line_q_reg <= {line_q_reg[LINE_W-SAMPLE_W-1:0], upstream_q};
          tag_reg <= output_tag[stage-1];
        end
      end

      // Output tag of the stage, two cycles behind its newest tag. Its readers
      // (the next stage's push and the output) come ten or more cycles after
      // a push, so the subtraction runs over two cycles, low half first, with
      // the borrow registered between the halves.
      reg tag_borrow_reg;

      always @(posedge clk) begin
        if (rst) begin
          output_tag_reg <= {TAG_W{1'b0}};
          tag_borrow_reg <= 1'b0;
        end else begin
          {tag_borrow_reg, output_tag_reg[TAG_HALF-1:0]} <=
              {1'b0, tag_reg[TAG_HALF-1:0]} - {1'b0, GROUP_DELAY[TAG_HALF-1:0]};
          output_tag_reg[TAG_W-1:TAG_HALF] <= tag_reg[TAG_W-1:TAG_HALF] - GROUP_DELAY[TAG_W-1:TAG_HALF] -
              {{(TAG_W - TAG_HALF - 1) {1'b0}}, tag_borrow_reg};
        end
      end

      assign line_i[stage] = line_i_reg;
      assign line_q[stage] = line_q_reg;
      assign output_tag[stage] = output_tag_reg;
    end
  endgenerate

  // Operand select: side taps 0, 2, ..., 10 of the stage's line
  reg [LINE_W-1:0] selected_i;
  reg [LINE_W-1:0] selected_q;
  always @(*) begin
    case (mac_stage)
      3'd1: begin
        selected_i = line_i[1];
        selected_q = line_q[1];
      end
      3'd2: begin
        selected_i = line_i[2];
        selected_q = line_q[2];
      end
      3'd3: begin
        selected_i = line_i[3];
        selected_q = line_q[3];
      end
      default: begin
        selected_i = line_i[4];
        selected_q = line_q[4];
      end
    endcase
  end

  wire issue = mac_active && (cycle_reg >= ISSUE_FIRST) && (cycle_reg <= ISSUE_LAST);
  wire [2:0] tap = cycle_reg[2:0] - ISSUE_FIRST[2:0];
  wire [3:0] position = {tap, 1'b0};

  // Lines padded to 16 words, so that every 4-bit position is in range
  wire [16*SAMPLE_W-1:0] padded_i = {{((16 - LENGTH) * SAMPLE_W) {1'b0}}, selected_i};
  wire [16*SAMPLE_W-1:0] padded_q = {{((16 - LENGTH) * SAMPLE_W) {1'b0}}, selected_q};
  wire signed [11:0] coef;

  cvt_hb_coef u_coef (
      .index(tap),
      .coef (coef)
  );

  reg signed [        11:0] operand_a_reg;
  reg signed [SAMPLE_W-1:0] operand_i_reg;
  reg signed [SAMPLE_W-1:0] operand_q_reg;
  reg        [         2:0] valid_pipe_reg;
  reg        [         1:0] first_pipe_reg;
  reg        [         2:0] last_pipe_reg;

  always @(posedge clk) begin
    operand_a_reg <= coef;
    operand_i_reg <= padded_i[position*SAMPLE_W+:SAMPLE_W];
    operand_q_reg <= padded_q[position*SAMPLE_W+:SAMPLE_W];
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= 3'b000;
      first_pipe_reg <= 2'b00;
      last_pipe_reg  <= 3'b000;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[1:0], issue};
      first_pipe_reg <= {first_pipe_reg[0], issue && (tap == 3'd0)};
      last_pipe_reg  <= {last_pipe_reg[1:0], issue && (tap == SIDE_TAPS - 1)};
    end
  end

  // One multiplier per rail
  wire signed [27:0] product_i;
  wire signed [27:0] product_q;

  cvt_mul12x16 u_mul_i (
      .clk(clk),
      .en (1'b1),
      .a  (operand_a_reg),
      .b  (operand_i_reg),
      .p  (product_i)
  );

  cvt_mul12x16 u_mul_q (
      .clk(clk),
      .en (1'b1),
      .a  (operand_a_reg),
      .b  (operand_q_reg),
      .p  (product_q)
  );

  // Accumulate; the centre tap of one half enters as a shift
  wire [SAMPLE_W-1:0] centre_i = selected_i[CENTRE*SAMPLE_W+:SAMPLE_W];
  wire [SAMPLE_W-1:0] centre_q = selected_q[CENTRE*SAMPLE_W+:SAMPLE_W];
  wire signed [ACC_W-1:0] centre_i_term = {
    {(ACC_W - SAMPLE_W - 11) {centre_i[SAMPLE_W-1]}}, centre_i, 11'd0
  };
  wire signed [ACC_W-1:0] centre_q_term = {
    {(ACC_W - SAMPLE_W - 11) {centre_q[SAMPLE_W-1]}}, centre_q, 11'd0
  };

  reg signed [ACC_W-1:0] acc_i_reg;
  reg signed [ACC_W-1:0] acc_q_reg;
  reg acc_done_reg;

  // The line is stable through the window, so the seed is ready by the first product
  reg signed [ACC_W-1:0] seed_i_reg;
  reg signed [ACC_W-1:0] seed_q_reg;

  always @(posedge clk) begin
    seed_i_reg <= centre_i_term + ROUNDING;
    seed_q_reg <= centre_q_term + ROUNDING;
  end

  always @(posedge clk) begin
    if (rst) begin
      acc_i_reg <= {ACC_W{1'b0}};
      acc_q_reg <= {ACC_W{1'b0}};
      acc_done_reg <= 1'b0;
      sum_stage_reg <= 3'd0;
    end else begin
      acc_done_reg <= valid_pipe_reg[2] && last_pipe_reg[2];
      if (first_pipe_reg[1]) begin
        acc_i_reg <= seed_i_reg;
        acc_q_reg <= seed_q_reg;
      end else if (valid_pipe_reg[2]) begin
        acc_i_reg <= acc_i_reg + {{(ACC_W - 28) {product_i[27]}}, product_i};
        acc_q_reg <= acc_q_reg + {{(ACC_W - 28) {product_q[27]}}, product_q};
      end
      if (issue && (tap == 3'd0)) begin
        sum_stage_reg <= mac_stage;
      end
    end
  end

  function automatic [SAMPLE_W-1:0] round_saturate;
    input signed [ACC_W-1:0] value;
    reg signed [ACC_W-1:0] rounded;
    begin
      rounded = value >>> COEF_SHIFT;
      if (rounded > 32767) begin
        round_saturate = 16'h7fff;
      end else if (rounded < -32768) begin
        round_saturate = 16'h8000;
      end else begin
        round_saturate = rounded[SAMPLE_W-1:0];
      end
    end
  endfunction

  reg                       sum_done_reg;
  reg signed [SAMPLE_W-1:0] sum_i_reg;
  reg signed [SAMPLE_W-1:0] sum_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      sum_done_reg <= 1'b0;
      sum_i_reg <= {SAMPLE_W{1'b0}};
      sum_q_reg <= {SAMPLE_W{1'b0}};
    end else begin
      sum_done_reg <= acc_done_reg;
      if (acc_done_reg) begin
        sum_i_reg <= round_saturate(acc_i_reg);
        sum_q_reg <= round_saturate(acc_q_reg);
      end
    end
  end

  assign sum_done = sum_done_reg;
  assign sum_i = sum_i_reg;
  assign sum_q = sum_q_reg;

  // Output: the last stage's sum, or the input itself when F = 1
  wire last_sum = sum_done && ({1'b0, sum_stage_reg} == {1'b0, log2f});
  reg [TAG_W-1:0] sum_tag;
  always @(*) begin
    case (sum_stage_reg)
      3'd1: sum_tag = output_tag[1];
      3'd2: sum_tag = output_tag[2];
      3'd3: sum_tag = output_tag[3];
      default: sum_tag = output_tag[STAGES];
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      m_valid <= 1'b0;
      m_i <= {SAMPLE_W{1'b0}};
      m_q <= {SAMPLE_W{1'b0}};
      m_tag <= {TAG_W{1'b0}};
    end else if (log2f == 3'd0) begin
      m_valid <= s_valid;
      if (s_valid) begin
        m_i   <= s_i;
        m_q   <= s_q;
        m_tag <= s_tag;
      end
    end else begin
      m_valid <= last_sum;
      if (last_sum) begin
        m_i   <= sum_i;
        m_q   <= sum_q;
        m_tag <= sum_tag;
      end
    end
  end

endmodule
