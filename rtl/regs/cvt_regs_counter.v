// Saturating event counter with a carry-select increment

module cvt_regs_counter #(
    parameter WIDTH  = 32,
    parameter STEP_W = 1
) (
    input  wire              clk,
    input  wire              rst,
    input  wire [STEP_W-1:0] step,
    output wire [ WIDTH-1:0] count
);

  // The step is added to the low byte alone, and its carry picks between the
  // upper part and its increment, which is formed in parallel. This keeps the
  // path to one short add and a mux rather than a full 32-bit add.
  localparam LOW_W = 8;
  localparam HIGH_W = WIDTH - LOW_W;

  reg  [ WIDTH-1:0] count_reg;
  wire [   LOW_W:0] low_sum;
  wire              carry;
  wire [HIGH_W-1:0] high;
  wire [HIGH_W-1:0] high_inc;
  wire              high_full;
  wire [ WIDTH-1:0] count_next;

  assign low_sum = {1'b0, count_reg[LOW_W-1:0]} + {{(LOW_W + 1 - STEP_W) {1'b0}}, step};
  assign carry = low_sum[LOW_W];
  assign high = count_reg[WIDTH-1:LOW_W];
  assign high_inc = high + 1'b1;
  assign high_full = &high;

  // Saturate when the carry leaves the top
  assign count_next = (carry && high_full) ? {WIDTH{1'b1}} :
                      {carry ? high_inc : high, low_sum[LOW_W-1:0]};

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {WIDTH{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign count = count_reg;

endmodule
