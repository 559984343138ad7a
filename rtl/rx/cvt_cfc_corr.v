`include "cvt_defs.vh"

// Luise correlation of the power stream at the symbol-spaced lags 4, 8 .. 4M.
// Because every lag carries the weight 1/512, the lags fold into one running
// sum S(k) of the last M symbol-spaced samples, and each sample adds
// z(k) conj(S(k)) to the block sums. The block sums are handed on and cleared
// every 512 samples.

module cvt_cfc_corr #(
    parameter LAGS = 10
) (
    input wire clk,
    input wire rst,

    input wire                     s_valid,
    input wire [`CVT_SAMPLE_W-1:0] s_i,
    input wire [`CVT_SAMPLE_W-1:0] s_q,

    output wire        block_valid,
    output wire [31:0] block_i,
    output wire [31:0] block_q
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam SPACING = 4;
  localparam DEPTH = SPACING * LAGS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam SUM_W = SAMPLE_W + 5;
  localparam PRODUCT_W = 28;
  localparam ACC_W = 32;
  localparam COUNT_W = 9;
  localparam STEPS = 7;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH - 1;

  // Step sequence, step_reg[j] marks step j + 1 of the sample
  reg [STEPS-1:0] step_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_reg <= {STEPS{1'b0}};
    end else begin
      step_reg <= {step_reg[STEPS-2:0], s_valid};
    end
  end

  // Delay line of four samples
  reg signed [SAMPLE_W-1:0] z_i_reg;
  reg signed [SAMPLE_W-1:0] z_q_reg;
  reg signed [SAMPLE_W-1:0] delay_i_reg[0:SPACING-1];
  reg signed [SAMPLE_W-1:0] delay_q_reg[0:SPACING-1];
  integer tap;

  always @(posedge clk) begin
    if (s_valid) begin
      z_i_reg <= s_i;
      z_q_reg <= s_q;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (tap = 0; tap < SPACING; tap = tap + 1) begin
        delay_i_reg[tap] <= {SAMPLE_W{1'b0}};
        delay_q_reg[tap] <= {SAMPLE_W{1'b0}};
      end
    end else if (step_reg[0]) begin
      delay_i_reg[0] <= z_i_reg;
      delay_q_reg[0] <= z_q_reg;
      for (tap = 1; tap < SPACING; tap = tap + 1) begin
        delay_i_reg[tap] <= delay_i_reg[tap-1];
        delay_q_reg[tap] <= delay_q_reg[tap-1];
      end
    end
  end

  // History of the delayed samples, z(k - 4) in, z(k - 4 - 4M) out
  reg [ADDR_W-1:0] pointer_reg;
  reg wrapped_reg;
  wire [2*SAMPLE_W-1:0] history_data;

  // The memory holds DEPTH words, fewer than the pointer can count. We limit
  // the address to the last word so that no pointer value reads past it, and
  // the equivalence proof then needs no invariant on the pointer.
  wire [ADDR_W-1:0] history_addr = (pointer_reg > LAST_ADDR) ? LAST_ADDR : pointer_reg;

  always @(posedge clk) begin
    if (rst) begin
      pointer_reg <= {ADDR_W{1'b0}};
      wrapped_reg <= 1'b0;
    end else if (s_valid) begin
      if (pointer_reg == LAST_ADDR) begin
        pointer_reg <= {ADDR_W{1'b0}};
        wrapped_reg <= 1'b1;
      end else begin
        pointer_reg <= pointer_reg + 1'b1;
      end
    end
  end

  // The word read at a sample is written back one cycle later, at step 1,
  // from a local copy of the address. The memory's write enables then hang on
  // the step register rather than on s_valid, which comes from the power
  // stage. The same word is next read 4M samples later.
  reg [ADDR_W-1:0] write_addr_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      write_addr_reg <= history_addr;
    end
  end

  cvt_ram_1r1w #(
      .WIDTH(2 * SAMPLE_W),
      .DEPTH(DEPTH)
  ) u_history (
      .clk  (clk),
      .we   (step_reg[0]),
      .waddr(write_addr_reg),
      .wdata({delay_i_reg[SPACING-1], delay_q_reg[SPACING-1]}),
      .re   (s_valid),
      .raddr(history_addr),
      .rdata(history_data)
  );

  // Entries not yet written since reset count as zero
  reg wrapped_at_read_reg;

  always @(posedge clk) begin
    if (rst) begin
      wrapped_at_read_reg <= 1'b0;
    end else if (s_valid) begin
      wrapped_at_read_reg <= wrapped_reg;
    end
  end

  wire signed [SAMPLE_W-1:0] oldest_i = wrapped_at_read_reg ? history_data[2*SAMPLE_W-1:SAMPLE_W] :
      {SAMPLE_W{1'b0}};
  wire signed [SAMPLE_W-1:0] oldest_q = wrapped_at_read_reg ? history_data[SAMPLE_W-1:0] :
      {SAMPLE_W{1'b0}};

  // Running lag sums, one per sample phase
  reg signed [SUM_W-1:0] sum_i_reg[0:SPACING-1];
  reg signed [SUM_W-1:0] sum_q_reg[0:SPACING-1];

  wire signed [SUM_W-1:0] newest_i_wide = {
    {(SUM_W - SAMPLE_W) {delay_i_reg[SPACING-1][SAMPLE_W-1]}}, delay_i_reg[SPACING-1]
  };
  wire signed [SUM_W-1:0] newest_q_wide = {
    {(SUM_W - SAMPLE_W) {delay_q_reg[SPACING-1][SAMPLE_W-1]}}, delay_q_reg[SPACING-1]
  };
  wire signed [SUM_W-1:0] oldest_i_wide = {{(SUM_W - SAMPLE_W) {oldest_i[SAMPLE_W-1]}}, oldest_i};
  wire signed [SUM_W-1:0] oldest_q_wide = {{(SUM_W - SAMPLE_W) {oldest_q[SAMPLE_W-1]}}, oldest_q};
  wire signed [SUM_W-1:0] next_i = sum_i_reg[SPACING-1] + newest_i_wide - oldest_i_wide;
  wire signed [SUM_W-1:0] next_q = sum_q_reg[SPACING-1] + newest_q_wide - oldest_q_wide;

  always @(posedge clk) begin
    if (rst) begin
      for (tap = 0; tap < SPACING; tap = tap + 1) begin
        sum_i_reg[tap] <= {SUM_W{1'b0}};
        sum_q_reg[tap] <= {SUM_W{1'b0}};
      end
    end else if (step_reg[0]) begin
      sum_i_reg[0] <= next_i;
      sum_q_reg[0] <= next_q;
      for (tap = 1; tap < SPACING; tap = tap + 1) begin
        sum_i_reg[tap] <= sum_i_reg[tap-1];
        sum_q_reg[tap] <= sum_q_reg[tap-1];
      end
    end
  end

  // Products z conj(S): operands chosen at steps 1 and 2
  // The multiplier takes S(k) / 16. With at most 16 lags |S| < 2^19, so bit
  // 20 only copies bit 19. The sum operands are taken from the adder in the
  // step that updates the sums, so registering the operands costs no step.
  wire signed [SAMPLE_W-1:0] next_i_short = next_i[SUM_W-2:4];
  wire signed [SAMPLE_W-1:0] next_q_short = next_q[SUM_W-2:4];
  wire signed [11:0] z_i_short = z_i_reg[SAMPLE_W-1:4];
  wire signed [11:0] z_q_short = z_q_reg[SAMPLE_W-1:4];

  reg signed [11:0] a_first_reg;
  reg signed [SAMPLE_W-1:0] b_first_reg;
  reg signed [11:0] a_second_reg;
  reg signed [SAMPLE_W-1:0] b_second_reg;

  always @(posedge clk) begin
    if (step_reg[0]) begin
      a_first_reg  <= z_i_short;
      b_first_reg  <= next_i_short;
      a_second_reg <= z_q_short;
      b_second_reg <= next_q_short;
    end else if (step_reg[1]) begin
      a_first_reg  <= z_q_short;
      a_second_reg <= z_i_short;
    end
  end

  wire signed [PRODUCT_W-1:0] p_first;
  wire signed [PRODUCT_W-1:0] p_second;

  cvt_mul12x16 u_mul_first (
      .clk(clk),
      .en (1'b1),
      .a  (a_first_reg),
      .b  (b_first_reg),
      .p  (p_first)
  );

  cvt_mul12x16 u_mul_second (
      .clk(clk),
      .en (1'b1),
      .a  (a_second_reg),
      .b  (b_second_reg),
      .p  (p_second)
  );

  // Block sums: steps 4 to 7
  reg signed [PRODUCT_W:0] real_reg;
  reg signed [PRODUCT_W:0] imag_reg;
  reg signed [ACC_W-1:0] acc_i_reg;
  reg signed [ACC_W-1:0] acc_q_reg;
  reg [COUNT_W-1:0] count_reg;
  reg last_reg;
  reg block_valid_reg;
  reg signed [ACC_W-1:0] block_i_reg;
  reg signed [ACC_W-1:0] block_q_reg;

  always @(posedge clk) begin
    if (step_reg[3]) begin
      real_reg <= p_first + p_second;
    end
    if (step_reg[4]) begin
      imag_reg <= p_first - p_second;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
      last_reg  <= 1'b0;
    end else if (step_reg[0]) begin
      count_reg <= count_reg + 1'b1;
      last_reg  <= &count_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      acc_i_reg       <= {ACC_W{1'b0}};
      acc_q_reg       <= {ACC_W{1'b0}};
      block_valid_reg <= 1'b0;
      block_i_reg     <= {ACC_W{1'b0}};
      block_q_reg     <= {ACC_W{1'b0}};
    end else begin
      block_valid_reg <= step_reg[6] && last_reg;
      if (step_reg[4]) begin
        acc_i_reg <= accumulate(acc_i_reg, real_reg);
      end
      if (step_reg[5]) begin
        acc_q_reg <= accumulate(acc_q_reg, imag_reg);
      end
      if (step_reg[6] && last_reg) begin
        block_i_reg <= acc_i_reg;
        block_q_reg <= acc_q_reg;
        acc_i_reg   <= {ACC_W{1'b0}};
        acc_q_reg   <= {ACC_W{1'b0}};
      end
    end
  end

  assign block_valid = block_valid_reg;
  assign block_i = block_i_reg;
  assign block_q = block_q_reg;

  function signed [ACC_W-1:0] accumulate;
    input signed [ACC_W-1:0] acc;
    input signed [PRODUCT_W:0] product;
    reg signed [ACC_W:0] total;
    begin
      total = {acc[ACC_W-1], acc} + {{(ACC_W - PRODUCT_W + 3) {product[PRODUCT_W]}}, product[PRODUCT_W:3]};
      if (total[ACC_W] != total[ACC_W-1]) begin
        accumulate = {total[ACC_W], {(ACC_W - 1) {~total[ACC_W]}}};
      end else begin
        accumulate = total[ACC_W-1:0];
      end
    end
  endfunction

endmodule
