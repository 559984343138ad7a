// Signed 12 x 16 multiplier in two pipeline stages

module cvt_mul12x16 (
    input  wire               clk,
    input  wire               en,
    input  wire signed [11:0] a,
    input  wire signed [15:0] b,
    output wire signed [27:0] p
);

  localparam SPLIT = 8;
  localparam LOW_W = 21;
  localparam HIGH_W = 20;

  // Stage 1: two 12 x 8 partial products
  // The low byte of b is unsigned, so it is zero-extended before the signed
  // multiply, and the high byte carries the sign of b.
  wire signed [SPLIT:0] b_low = {1'b0, b[SPLIT-1:0]};
  wire signed [SPLIT-1:0] b_high = b[15:SPLIT];

  reg signed [LOW_W-1:0] low_reg;
  reg signed [HIGH_W-1:0] high_reg;

  always @(posedge clk) begin
    if (en) begin
      low_reg  <= a * b_low;
      high_reg <= a * b_high;
    end
  end

  // Stage 2: shift and add
  reg signed [27:0] p_reg;

  always @(posedge clk) begin
    if (en) begin
      p_reg <= {high_reg, {SPLIT{1'b0}}} + {{(28 - LOW_W) {low_reg[LOW_W-1]}}, low_reg};
    end
  end

  assign p = p_reg;

endmodule
