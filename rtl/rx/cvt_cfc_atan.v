// Angle of a block sum by an iterative CORDIC in vectoring mode.
// The vector is first scaled down to 14 bits, one bit a cycle, then turned into
// the right half-plane and driven onto the real axis in 14 micro-rotations. It
// takes at most 36 cycles, far less than a block of 512 samples.

module cvt_cfc_atan (
    input wire clk,
    input wire rst,

    input wire        start,
    input wire [31:0] x,
    input wire [31:0] y,

    output wire        done,
    output wire [15:0] angle
);

  localparam ACC_W = 32;
  localparam WORK_W = 18;
  localparam ANGLE_W = 16;
  localparam ITER_W = 4;
  localparam [ITER_W-1:0] LAST_ITERATION = 4'd13;
  localparam signed [ACC_W-1:0] LIMIT = 32'sd16383;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SCALE = 2'd1;
  localparam [1:0] STATE_ROTATE = 2'd2;

  reg [1:0] state_reg;
  reg signed [ACC_W-1:0] x_wide_reg;
  reg signed [ACC_W-1:0] y_wide_reg;
  reg signed [WORK_W-1:0] x_reg;
  reg signed [WORK_W-1:0] y_reg;
  reg [ANGLE_W-1:0] angle_reg;
  reg [ITER_W-1:0] iteration_reg;
  reg done_reg;

  wire x_small = (x_wide_reg <= LIMIT) && (x_wide_reg >= -LIMIT);
  wire y_small = (y_wide_reg <= LIMIT) && (y_wide_reg >= -LIMIT);

  // Micro-rotation
  wire signed [WORK_W-1:0] x_shifted = x_reg >>> iteration_reg;
  wire signed [WORK_W-1:0] y_shifted = y_reg >>> iteration_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= STATE_IDLE;
      x_wide_reg    <= {ACC_W{1'b0}};
      y_wide_reg    <= {ACC_W{1'b0}};
      x_reg         <= {WORK_W{1'b0}};
      y_reg         <= {WORK_W{1'b0}};
      angle_reg     <= {ANGLE_W{1'b0}};
      iteration_reg <= {ITER_W{1'b0}};
      done_reg      <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            x_wide_reg <= x;
            y_wide_reg <= y;
            state_reg  <= STATE_SCALE;
          end
        end

        STATE_SCALE: begin
          if (x_small && y_small) begin
            // Left half-plane: start from the opposite vector and half a turn
            if (x_wide_reg < 0) begin
              x_reg     <= -x_wide_reg[WORK_W-1:0];
              y_reg     <= -y_wide_reg[WORK_W-1:0];
              angle_reg <= 16'h8000;
            end else begin
              x_reg     <= x_wide_reg[WORK_W-1:0];
              y_reg     <= y_wide_reg[WORK_W-1:0];
              angle_reg <= 16'h0000;
            end
            iteration_reg <= {ITER_W{1'b0}};
            state_reg     <= STATE_ROTATE;
          end else begin
            x_wide_reg <= x_wide_reg >>> 1;
            y_wide_reg <= y_wide_reg >>> 1;
          end
        end

        STATE_ROTATE: begin
          if (y_reg >= 0) begin
            x_reg     <= x_reg + y_shifted;
            y_reg     <= y_reg - x_shifted;
            angle_reg <= angle_reg + arctangent(iteration_reg);
          end else begin
            x_reg     <= x_reg - y_shifted;
            y_reg     <= y_reg + x_shifted;
            angle_reg <= angle_reg - arctangent(iteration_reg);
          end
          iteration_reg <= iteration_reg + 1'b1;
          if (iteration_reg == LAST_ITERATION) begin
            done_reg  <= 1'b1;
            state_reg <= STATE_IDLE;
          end
        end

        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  assign done  = done_reg;
  assign angle = angle_reg;

  // atan(2^-i) in units of 2^-16 cycle
  function [ANGLE_W-1:0] arctangent;
    input [ITER_W-1:0] iteration;
    begin
      case (iteration)
        4'd0: arctangent = 16'd8192;
        4'd1: arctangent = 16'd4836;
        4'd2: arctangent = 16'd2555;
        4'd3: arctangent = 16'd1297;
        4'd4: arctangent = 16'd651;
        4'd5: arctangent = 16'd326;
        4'd6: arctangent = 16'd163;
        4'd7: arctangent = 16'd81;
        4'd8: arctangent = 16'd41;
        4'd9: arctangent = 16'd20;
        4'd10: arctangent = 16'd10;
        4'd11: arctangent = 16'd5;
        4'd12: arctangent = 16'd3;
        4'd13: arctangent = 16'd1;
        default: arctangent = 16'd0;
      endcase
    end
  endfunction

endmodule
