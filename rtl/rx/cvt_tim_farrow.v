`include "cvt_defs.vh"

// Cubic Lagrange interpolator in Farrow form for one rail, on one multiplier.
// The interpolant between x0 and x1 at fraction mu is
// x0 + (mu/6) (s1 + mu (3 s2 + mu s3)), evaluated by Horner's rule in four
// products; the window and mu must hold still for 13 cycles after start.

module cvt_tim_farrow (
    input wire clk,
    input wire rst,

    input wire                     start,
    input wire [             10:0] mu,
    input wire [`CVT_SAMPLE_W-1:0] x_before,
    input wire [`CVT_SAMPLE_W-1:0] x0,
    input wire [`CVT_SAMPLE_W-1:0] x1,
    input wire [`CVT_SAMPLE_W-1:0] x_after,

    output wire                     y_valid,
    output wire [`CVT_SAMPLE_W-1:0] y
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam WIDE_W = SAMPLE_W + 4;
  localparam PRODUCT_W = 28;
  localparam STEPS = 13;
  localparam signed [11:0] SIXTH = 12'sd683;

  reg [STEPS-1:0] step_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_reg <= {STEPS{1'b0}};
    end else begin
      step_reg <= {step_reg[STEPS-2:0], start};
    end
  end

  // Farrow sums from x / 8
  wire signed [  WIDE_W-1:0] a = $signed({{4{x_before[SAMPLE_W-1]}}, x_before}) >>> 3;
  wire signed [  WIDE_W-1:0] b = $signed({{4{x0[SAMPLE_W-1]}}, x0}) >>> 3;
  wire signed [  WIDE_W-1:0] c = $signed({{4{x1[SAMPLE_W-1]}}, x1}) >>> 3;
  wire signed [  WIDE_W-1:0] d = $signed({{4{x_after[SAMPLE_W-1]}}, x_after}) >>> 3;

  wire signed [  WIDE_W-1:0] b_minus_c = b - c;
  wire signed [  WIDE_W-1:0] sum3 = (b_minus_c <<< 1) + b_minus_c + d - a;
  wire signed [  WIDE_W-1:0] sum2 = a + c - (b <<< 1);
  wire signed [  WIDE_W-1:0] sum1 = (c <<< 2) + (c <<< 1) - (a <<< 1) - (b <<< 1) - b - d;

  reg signed  [SAMPLE_W-1:0] s2_reg;
  reg signed  [SAMPLE_W-1:0] s1_reg;

  always @(posedge clk) begin
    if (start) begin
      s2_reg <= saturate(sum2);
      s1_reg <= saturate(sum1);
    end
  end

  // Horner steps
  // Each partial result goes straight into the multiplier's operand register,
  // so no select sits in front of the multiplier. The operands hold between
  // steps, and a product is read only two cycles after its operands change.
  reg signed [11:0] mul_a_reg;
  reg signed [SAMPLE_W-1:0] mul_b_reg;
  wire signed [PRODUCT_W-1:0] product;
  wire signed [11:0] mu_signed = {1'b0, mu};

  wire signed [  WIDE_W-1:0] product_mu = {{3{product[PRODUCT_W-1]}}, product[PRODUCT_W-1:11]};
  wire signed [  WIDE_W-1:0] s2_wide = {{4{s2_reg[SAMPLE_W-1]}}, s2_reg};
  wire signed [  WIDE_W-1:0] s1_wide = {{4{s1_reg[SAMPLE_W-1]}}, s1_reg};
  wire signed [  WIDE_W-1:0] x0_wide = {{4{x0[SAMPLE_W-1]}}, x0};
  wire signed [  WIDE_W-1:0] correction = {{4{product[PRODUCT_W-1]}}, product[PRODUCT_W-1:12]};
  reg signed  [SAMPLE_W-1:0] y_reg;

  always @(posedge clk) begin
    if (start) begin
      mul_a_reg <= mu_signed;
      mul_b_reg <= saturate(sum3);
    end
    if (step_reg[2]) begin
      mul_b_reg <= saturate(product_mu + (s2_wide <<< 1) + s2_wide);
    end
    if (step_reg[5]) begin
      mul_b_reg <= saturate(product_mu + s1_wide);
    end
    if (step_reg[8]) begin
      mul_a_reg <= SIXTH;
      mul_b_reg <= saturate(product_mu);
    end
    if (step_reg[11]) begin
      y_reg <= saturate(x0_wide + (correction <<< 3));
    end
  end

  cvt_mul12x16 u_mul (
      .clk(clk),
      .en (1'b1),
      .a  (mul_a_reg),
      .b  (mul_b_reg),
      .p  (product)
  );

  assign y_valid = step_reg[12];
  assign y = y_reg;

  function signed [SAMPLE_W-1:0] saturate;
    input signed [WIDE_W-1:0] value;
    begin
      if (value[WIDE_W-1:SAMPLE_W-1] != {(WIDE_W - SAMPLE_W + 1) {value[WIDE_W-1]}}) begin
        saturate = {value[WIDE_W-1], {(SAMPLE_W - 1) {~value[WIDE_W-1]}}};
      end else begin
        saturate = value[SAMPLE_W-1:0];
      end
    end
  endfunction

endmodule
