// Acquisition gear shared by the phase and timing loops. For the first 4,096
// input samples after reset or a restart the loop runs twice as wide (kp
// doubled, ki four times, same damping), and for the first 1,024 of them
// 2^FIRST_WIDER times as wide; the loop's integrator carries over, so each
// change of gains is smooth.

module cvt_loop_gear #(
    parameter FIRST_WIDER = 1
) (
    input wire clk,
    input wire rst,
    input wire restart,
    input wire s_valid,

    input  wire [4:0] kp_base,
    input  wire [4:0] ki_base,
    output wire [4:0] kp_shift,
    output wire [4:0] ki_shift
);

  localparam ACQUIRE_W = 12;
  localparam [ACQUIRE_W-1:0] ACQUIRE_LAST = {ACQUIRE_W{1'b1}};
  localparam FIRST_W = 2;

  reg [ACQUIRE_W-1:0] acquire_count_reg;
  reg                 acquire_reg;

  always @(posedge clk) begin
    if (rst || restart) begin
      acquire_count_reg <= {ACQUIRE_W{1'b0}};
      acquire_reg       <= 1'b1;
    end else if (s_valid && acquire_reg) begin
      acquire_count_reg <= acquire_count_reg + 1'b1;
      if (acquire_count_reg == ACQUIRE_LAST) acquire_reg <= 1'b0;
    end
  end

  // The first quarter of the gear is the top two bits of the count at zero
  localparam [4:0] FIRST_KP_OCTAVES = FIRST_WIDER;
  localparam [4:0] FIRST_KI_OCTAVES = 2 * FIRST_WIDER;
  wire first = acquire_count_reg[ACQUIRE_W-1-:FIRST_W] == {FIRST_W{1'b0}};
  wire [4:0] kp_octaves = first ? FIRST_KP_OCTAVES : 5'd1;
  wire [4:0] ki_octaves = first ? FIRST_KI_OCTAVES : 5'd2;

  assign kp_shift = acquire_reg ? wider(kp_base, kp_octaves) : kp_base;
  assign ki_shift = acquire_reg ? wider(ki_base, ki_octaves) : ki_base;

  function [4:0] wider;
    input [4:0] base;
    input [4:0] octaves;
    begin
      wider = (base > octaves) ? base - octaves : 5'd0;
    end
  endfunction

endmodule
