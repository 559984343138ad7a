`include "cvt_defs.vh"

// Derotator and power stage shared by the coarse and fine carrier loops.
// A sample is rotated by the NCO phase and then squared twice (once for BPSK)
// on two multipliers, one fixed step sequence per sample. The imaginary part of
// the power comes out a step ahead of the real part because the phase loop
// needs it first.

module cvt_cfc_power (
    input wire clk,
    input wire rst,
    input wire fourth,

    input wire [9:0] phase,

    input wire                     s_valid,
    input wire [`CVT_SAMPLE_W-1:0] s_i,
    input wire [`CVT_SAMPLE_W-1:0] s_q,

    output wire                     y_valid,
    output wire [`CVT_SAMPLE_W-1:0] y_i,
    output wire [`CVT_SAMPLE_W-1:0] y_q,
    output wire                     z_imag_valid,
    output wire                     z_valid,
    output wire [`CVT_SAMPLE_W-1:0] z_i,
    output wire [`CVT_SAMPLE_W-1:0] z_q
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam STEPS = 12;
  localparam PRODUCT_W = 28;
  localparam COEF_W = 12;

  // Step sequence, step_reg[j] marks step j + 1 of the sample
  reg [STEPS-1:0] step_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_reg <= {STEPS{1'b0}};
    end else begin
      step_reg <= {step_reg[STEPS-2:0], s_valid};
    end
  end

  // Sine table
  wire signed [COEF_W-1:0] sine;
  wire signed [COEF_W-1:0] cosine;

  cvt_cfc_sine u_sine (
      .clk   (clk),
      .phase (phase),
      .sine  (sine),
      .cosine(cosine)
  );

  // Input capture
  reg signed [SAMPLE_W-1:0] x_i_reg;
  reg signed [SAMPLE_W-1:0] x_q_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      x_i_reg <= s_i;
      x_q_reg <= s_q;
    end
  end

  // Multiplier operands
  reg signed [SAMPLE_W-1:0] y_i_reg;
  reg signed [SAMPLE_W-1:0] y_q_reg;
  reg signed [SAMPLE_W-1:0] u_r_reg;
  reg signed [SAMPLE_W-1:0] u_i_reg;
  reg signed [SAMPLE_W-1:0] z_r_reg;
  reg signed [SAMPLE_W-1:0] z_i_reg;

  reg signed [  COEF_W-1:0] a_first;
  reg signed [SAMPLE_W-1:0] b_first;
  reg signed [  COEF_W-1:0] a_second;
  reg signed [SAMPLE_W-1:0] b_second;

  // The new sample and the NCO phase are the default operands, so the select
  // depends only on the step register and never on s_valid. Products of the
  // idle cycles are not used.
  always @(*) begin
    a_first  = cosine;
    b_first  = s_i;
    a_second = sine;
    b_second = s_q;
    if (step_reg[0]) begin
      b_first  = x_q_reg;
      b_second = x_i_reg;
    end else if (step_reg[3]) begin
      a_first  = y_i_reg[SAMPLE_W-1-:COEF_W];
      b_first  = y_i_reg;
      a_second = y_q_reg[SAMPLE_W-1-:COEF_W];
      b_second = y_q_reg;
    end else if (step_reg[4]) begin
      a_first = y_i_reg[SAMPLE_W-1-:COEF_W];
      b_first = y_q_reg;
    end else if (step_reg[7]) begin
      a_first = u_r_reg[SAMPLE_W-1-:COEF_W];
      b_first = u_i_reg;
    end else if (step_reg[8]) begin
      a_first  = u_r_reg[SAMPLE_W-1-:COEF_W];
      b_first  = u_r_reg;
      a_second = u_i_reg[SAMPLE_W-1-:COEF_W];
      b_second = u_i_reg;
    end
  end

  wire signed [PRODUCT_W-1:0] p_first;
  wire signed [PRODUCT_W-1:0] p_second;

  cvt_mul12x16 u_mul_first (
      .clk(clk),
      .en (1'b1),
      .a  (a_first),
      .b  (b_first),
      .p  (p_first)
  );

  cvt_mul12x16 u_mul_second (
      .clk(clk),
      .en (1'b1),
      .a  (a_second),
      .b  (b_second),
      .p  (p_second)
  );

  // Product sums
  wire signed [PRODUCT_W:0] p_sum = p_first + p_second;
  wire signed [PRODUCT_W:0] p_difference = p_first - p_second;

  // Derotation: steps 2 and 3
  always @(posedge clk) begin
    if (step_reg[1]) begin
      y_i_reg <= saturate(p_sum >>> 11);
    end
    if (step_reg[2]) begin
      y_q_reg <= saturate(p_difference >>> 11);
    end
  end

  // Square: steps 6 and 7
  always @(posedge clk) begin
    if (step_reg[5]) begin
      u_r_reg <= saturate(p_difference >>> 12);
    end
    if (step_reg[6]) begin
      u_i_reg <= saturate($signed({p_first[PRODUCT_W-1], p_first}) >>> 11);
    end
  end

  // Fourth power, or the square again for BPSK: steps 10 and 11
  always @(posedge clk) begin
    if (step_reg[9]) begin
      z_i_reg <= fourth ?
          saturate($signed({p_first[PRODUCT_W-1], p_first}) >>> 10) : (u_i_reg >>> 1);
    end
    if (step_reg[10]) begin
      z_r_reg <= fourth ? saturate(p_difference >>> 11) : (u_r_reg >>> 1);
    end
  end

  assign y_valid = step_reg[3];
  assign y_i = y_i_reg;
  assign y_q = y_q_reg;
  assign z_imag_valid = step_reg[10];
  assign z_valid = step_reg[11];
  assign z_i = z_r_reg;
  assign z_q = z_i_reg;

  function signed [SAMPLE_W-1:0] saturate;
    input signed [PRODUCT_W:0] value;
    begin
      if (value > $signed({{(PRODUCT_W - SAMPLE_W + 2) {1'b0}}, {(SAMPLE_W - 1) {1'b1}}})) begin
        saturate = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(PRODUCT_W - SAMPLE_W + 2) {1'b1}}, {(SAMPLE_W - 1) {1'b0}}}
          )) begin
        saturate = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      end else begin
        saturate = value[SAMPLE_W-1:0];
      end
    end
  endfunction

endmodule
