`include "cvt_defs.vh"

// Halfband interpolation by F = 2**log2f for one rail, up to four stages.
// Stage j (1 next to the DAC) produces a sample every 2**(j-1) strobes: every
// second one is a copy of its centre tap, and the others are six-tap sums that
// are worked out on the shared multiplier in the window before they are due.
// Those windows never coincide, so one multiplier serves the whole cascade.

module cvt_hb_interp (
    input wire clk,
    input wire rst,
    input wire clear,
    input wire strobe,

    input wire [`CVT_LOG2F_W-1:0] log2f,
    input wire [             3:0] phase_next,
    input wire [             3:0] phase_now,
    input wire [             3:0] window_cycle,

    input  wire signed [`CVT_SAMPLE_W-1:0] s_sample,
    output wire signed [`CVT_SAMPLE_W-1:0] m_sample
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam STAGES = 4;
  localparam TAPS = 6;
  localparam LINE_W = TAPS * SAMPLE_W;
  localparam ACC_W = 29;
  localparam COEF_SHIFT = 11;

  // The rounding constant seeds the accumulator, so no adder follows it
  localparam signed [ACC_W-1:0] ROUNDING = 1 <<< (COEF_SHIFT - 1);

  reg signed  [SAMPLE_W-1:0] mac_reg;

  wire        [  LINE_W-1:0] line     [  1:STAGES];
  wire signed [SAMPLE_W-1:0] stage_out[1:STAGES+1];

  assign stage_out[STAGES+1] = s_sample;

  // Stages
  genvar stage;
  generate
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
      reg  [  LINE_W-1:0] line_reg;
      wire                enabled = (log2f >= stage);
      wire                input_due = (phase_next[stage-1:0] == {stage{1'b0}});
      wire [SAMPLE_W-1:0] upstream = (log2f == stage) ? s_sample : stage_out[stage+1];

      always @(posedge clk) begin
        if (rst || clear) begin
          line_reg <= {LINE_W{1'b0}};
        end else if (strobe && enabled && input_due) begin
          line_reg <= {line_reg[LINE_W-SAMPLE_W-1:0], upstream};
        end
      end

      assign line[stage] = line_reg;
      assign stage_out[stage] = input_due ? line_reg[2*SAMPLE_W+:SAMPLE_W] : mac_reg;
    end
  endgenerate

  assign m_sample = (log2f == 3'd0) ? s_sample : stage_out[1];

  // Stage whose sum is due at the next strobe
  reg [2:0] mac_stage;
  always @(*) begin
    casez (phase_now[3:0])
      4'b???0: mac_stage = 3'd1;
      4'b??01: mac_stage = 3'd2;
      4'b?011: mac_stage = 3'd3;
      4'b0111: mac_stage = 3'd4;
      default: mac_stage = 3'd5;
    endcase
  end

  wire               mac_active = ({1'b0, mac_stage} <= {1'b0, log2f}) && (mac_stage != 3'd5);
  wire               issue = mac_active && (window_cycle < TAPS);

  // Operand select
  wire        [ 2:0] tap = window_cycle[2:0];
  wire signed [11:0] coef;

  cvt_hb_coef u_coef (
      .index(tap),
      .coef (coef)
  );

  reg [LINE_W-1:0] selected_line;

  // Line padded to eight words, so that every 3-bit tap is in range
  wire [8*SAMPLE_W-1:0] padded_line = {{((8 - TAPS) * SAMPLE_W) {1'b0}}, selected_line};
  always @(*) begin
    case (mac_stage)
      3'd1: selected_line = line[1];
      3'd2: selected_line = line[2];
      3'd3: selected_line = line[3];
      default: selected_line = line[4];
    endcase
  end

  reg signed [        11:0] operand_a_reg;
  reg signed [SAMPLE_W-1:0] operand_b_reg;
  reg        [         2:0] valid_pipe_reg;
  reg        [         1:0] first_pipe_reg;
  reg        [         2:0] last_pipe_reg;

  always @(posedge clk) begin
    operand_a_reg <= coef;
    operand_b_reg <= padded_line[tap*SAMPLE_W+:SAMPLE_W];
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      valid_pipe_reg <= 3'b000;
      first_pipe_reg <= 2'b00;
      last_pipe_reg  <= 3'b000;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[1:0], issue};
      first_pipe_reg <= {first_pipe_reg[0], issue && (tap == 3'd0)};
      last_pipe_reg  <= {last_pipe_reg[1:0], issue && (tap == TAPS - 1)};
    end
  end

  // Shared multiplier
  wire signed [27:0] product;

  cvt_mul12x16 u_mul (
      .clk(clk),
      .en (1'b1),
      .a  (operand_a_reg),
      .b  (operand_b_reg),
      .p  (product)
  );

  // Accumulate, round and saturate
  reg signed [ACC_W-1:0] acc_reg;
  reg                    done_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      acc_reg  <= {ACC_W{1'b0}};
      done_reg <= 1'b0;
    end else begin
      done_reg <= valid_pipe_reg[2] && last_pipe_reg[2];
      if (first_pipe_reg[1]) begin
        acc_reg <= ROUNDING;
      end else if (valid_pipe_reg[2]) begin
        acc_reg <= acc_reg + {{(ACC_W - 28) {product[27]}}, product};
      end
    end
  end

  wire signed [ACC_W-1:0] rounded = acc_reg >>> COEF_SHIFT;
  wire                    too_high = (rounded > 32767);
  wire                    too_low = (rounded < -32768);

  always @(posedge clk) begin
    if (rst || clear) begin
      mac_reg <= {SAMPLE_W{1'b0}};
    end else if (done_reg) begin
      if (too_high) begin
        mac_reg <= 16'sh7fff;
      end else if (too_low) begin
        mac_reg <= -16'sh8000;
      end else begin
        mac_reg <= rounded[SAMPLE_W-1:0];
      end
    end
  end

endmodule
