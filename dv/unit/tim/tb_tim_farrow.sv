`include "cvt_defs.vh"

// Farrow interpolator against the cubic Lagrange polynomial in real arithmetic
module tb_tim_farrow;

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam TRIALS = 4000;
  // Truncating x / 8 costs up to 12 units of 8 LSBs in s1, scaled by mu/6 and a few rounding steps
  localparam real TOLERANCE = 24.0;

  reg clk = 1'b0;
  reg rst = 1'b1;
  reg start = 1'b0;
  reg [10:0] mu = '0;
  reg [SAMPLE_W-1:0] x_before = '0;
  reg [SAMPLE_W-1:0] x0 = '0;
  reg [SAMPLE_W-1:0] x1 = '0;
  reg [SAMPLE_W-1:0] x_after = '0;
  wire y_valid;
  wire [SAMPLE_W-1:0] y;

  always #1 clk = ~clk;

  cvt_tim_farrow dut (
      .clk     (clk),
      .rst     (rst),
      .start   (start),
      .mu      (mu),
      .x_before(x_before),
      .x0      (x0),
      .x1      (x1),
      .x_after (x_after),
      .y_valid (y_valid),
      .y       (y)
  );

  integer checks = 0;
  integer errors = 0;
  real worst = 0.0;

  function automatic real lagrange(input real a, input real b, input real c, input real d,
                                   input real m);
    lagrange = a * (-m * (m - 1.0) * (m - 2.0) / 6.0) + b * ((m + 1.0) * (m - 1.0) * (m - 2.0) / 2.0)
        + c * (-(m + 1.0) * m * (m - 2.0) / 2.0) + d * ((m + 1.0) * m * (m - 1.0) / 6.0);
  endfunction

  function automatic [SAMPLE_W-1:0] draw(input integer span);
    integer value;
    value = $urandom_range(2 * span) - span;
    draw = value[SAMPLE_W-1:0];
  endfunction

  initial begin
    integer trial;
    integer span;
    real expected;
    real difference;

    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    for (trial = 0; trial < TRIALS; trial = trial + 1) begin
      // Edge values of mu first, then random ones; spans up to a quarter of full scale
      span = (trial % 4 == 0) ? 8191 : 3000;
      x_before <= draw(span);
      x0 <= draw(span);
      x1 <= draw(span);
      x_after <= draw(span);
      mu <= (trial == 0) ? 11'd0 : (trial == 1) ? 11'd2047 : 11'($urandom_range(2047));
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      wait (y_valid);
      @(negedge clk);
      expected = lagrange($signed(x_before), $signed(x0), $signed(x1), $signed(x_after),
                          mu / 2048.0);
      difference = $signed(y) - expected;
      if (difference < 0) difference = -difference;
      if (difference > worst) worst = difference;
      checks = checks + 1;
      if (difference > TOLERANCE) begin
        errors = errors + 1;
        $error("mu %0d window %0d %0d %0d %0d: %0d, expected %f", mu, $signed(x_before),
               $signed(x0), $signed(x1), $signed(x_after), $signed(y), expected);
      end
      @(posedge clk);
    end
    if (errors != 0) $error("tb_tim_farrow: %0d of %0d checks failed", errors, checks);
    else $display("tb_tim_farrow: %0d checks passed, worst error %f LSB", checks, worst);
    $finish;
  end

  initial begin
    #(64'd40 * TRIALS);
    $fatal(1, "tb_tim_farrow: watchdog expired");
  end

endmodule
