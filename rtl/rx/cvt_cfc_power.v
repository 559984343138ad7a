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

  // Operand selects
  // Each step has its own select register, set a cycle ahead, and the steps
  // never overlap because samples come at least STEPS cycles apart. The
  // operands are then a plain AND-OR of registers and the new sample, with no
  // priority and no s_valid in front of the multipliers. Products of the idle
  // cycles are not used.
  reg select_sample_reg;
  reg select_rotate_reg;
  reg select_square_reg;
  reg select_cross_reg;
  reg select_fourth_cross_reg;
  reg select_fourth_square_reg;

  always @(posedge clk) begin
    if (rst) begin
      select_sample_reg        <= 1'b1;
      select_rotate_reg        <= 1'b0;
      select_square_reg        <= 1'b0;
      select_cross_reg         <= 1'b0;
      select_fourth_cross_reg  <= 1'b0;
      select_fourth_square_reg <= 1'b0;
    end else begin
      select_sample_reg <= !(s_valid || step_reg[2] || step_reg[3] || step_reg[6] || step_reg[7]);
      select_rotate_reg <= s_valid;
      select_square_reg <= step_reg[2];
      select_cross_reg <= step_reg[3];
      select_fourth_cross_reg <= step_reg[6];
      select_fourth_square_reg <= step_reg[7];
    end
  end

  wire select_nco = select_sample_reg || select_rotate_reg;
  wire select_y = select_square_reg || select_cross_reg;
  wire select_u = select_fourth_cross_reg || select_fourth_square_reg;

  wire signed [COEF_W-1:0] a_first = ({COEF_W{select_nco}} & cosine) |
      ({COEF_W{select_y}} & y_i_reg[SAMPLE_W-1-:COEF_W]) |
      ({COEF_W{select_u}} & u_r_reg[SAMPLE_W-1-:COEF_W]);
  wire signed [SAMPLE_W-1:0] b_first = ({SAMPLE_W{select_sample_reg}} & s_i) |
      ({SAMPLE_W{select_rotate_reg}} & x_q_reg) |
      ({SAMPLE_W{select_square_reg}} & y_i_reg) |
      ({SAMPLE_W{select_cross_reg}} & y_q_reg) |
      ({SAMPLE_W{select_fourth_cross_reg}} & u_i_reg) |
      ({SAMPLE_W{select_fourth_square_reg}} & u_r_reg);
  wire signed [COEF_W-1:0] a_second = ({COEF_W{select_nco}} & sine) |
      ({COEF_W{select_square_reg}} & y_q_reg[SAMPLE_W-1-:COEF_W]) |
      ({COEF_W{select_fourth_square_reg}} & u_i_reg[SAMPLE_W-1-:COEF_W]);
  wire signed [SAMPLE_W-1:0] b_second = ({SAMPLE_W{select_sample_reg}} & s_q) |
      ({SAMPLE_W{select_rotate_reg}} & x_i_reg) |
      ({SAMPLE_W{select_square_reg}} & y_q_reg) |
      ({SAMPLE_W{select_fourth_square_reg}} & u_i_reg);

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
