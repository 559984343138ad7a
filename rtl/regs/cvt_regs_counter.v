// Saturating event counter with a registered upper increment

module cvt_regs_counter #(
    parameter WIDTH  = 32,
    parameter STEP_W = 1
) (
    input  wire              clk,
    input  wire              rst_sampled,
    input  wire [STEP_W-1:0] step,
    output wire [ WIDTH-1:0] count
);

  // The step is added to the low byte alone, and its carry picks between the
  // upper part and its increment. The increment is formed a cycle ahead from
  // byte flags that are a further cycle old, so it is stale for two cycles
  // after a carry. No carry can come then, because the low byte has just
  // wrapped to less than the largest step and a step is below 64.
  localparam LOW_W = 8;
  localparam HIGH_W = WIDTH - LOW_W;
  localparam BYTES = HIGH_W / 8;

  reg  [ WIDTH-1:0] count_reg;
  reg  [HIGH_W-1:0] high_inc_reg;
  reg  [ BYTES-1:0] byte_full_reg;
  reg               high_full_reg;
  reg  [HIGH_W-1:0] high_inc;
  wire [   LOW_W:0] low_sum;
  wire              carry;
  wire [HIGH_W-1:0] high;
  wire [ WIDTH-1:0] count_next;

  // Cleared count
  // The count reads as zero in the cycle after an edge that sampled rst, and
  // the next count is formed from that, as a reset of count_reg would give.
  assign count = rst_sampled ? {WIDTH{1'b0}} : count_reg;

  assign low_sum = {1'b0, count[LOW_W-1:0]} + {{(LOW_W + 1 - STEP_W) {1'b0}}, step};
  assign carry = low_sum[LOW_W];
  assign high = count[WIDTH-1:LOW_W];

  // Each byte of the upper part steps when every byte below it is full
  integer index;
  always @(*) begin
    for (index = 0; index < BYTES; index = index + 1) begin
      if (&(byte_full_reg | ~({BYTES{1'b1}} >> (BYTES - index)))) begin
        high_inc[index*8+:8] = high[index*8+:8] + 8'd1;
      end else begin
        high_inc[index*8+:8] = high[index*8+:8];
      end
    end
  end

  // Saturate when the carry leaves the top
  assign count_next = (carry && high_full_reg) ? {WIDTH{1'b1}} :
                      {carry ? high_inc_reg : high, low_sum[LOW_W-1:0]};

  always @(posedge clk) begin
    count_reg <= count_next;
  end

  // These settle within two cycles of the cleared count, long before the
  // first carry
  always @(posedge clk) begin
    high_inc_reg <= high_inc;
    for (index = 0; index < BYTES; index = index + 1) begin
      byte_full_reg[index] <= &high[index*8+:8];
    end
    high_full_reg <= &byte_full_reg;
  end

endmodule
