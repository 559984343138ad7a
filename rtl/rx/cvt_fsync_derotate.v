`include "cvt_defs.vh"

// Derotation of the received symbol into the transmitter's frame, at the
// rotation and OQPSK rail pairing of the last header found. A shifted pairing
// takes the Q rail of the symbol before. Payload symbols of a data frame leave
// here with their index for the demapper.

module cvt_fsync_derotate (
    input wire clk,
    input wire rst,

    input wire                        decide,
    input wire                        payload,
    input wire [                 1:0] rotation,
    input wire                        shifted,
    input wire [   `CVT_SAMPLE_W-1:0] in_i,
    input wire [   `CVT_SAMPLE_W-1:0] in_q,
    input wire [`CVT_LLR_INDEX_W-1:0] index,

    output reg  [   `CVT_SAMPLE_W-1:0] out_i,
    output reg  [   `CVT_SAMPLE_W-1:0] out_q,
    output wire                        sym_valid,
    output wire [   `CVT_SAMPLE_W-1:0] sym_i,
    output wire [   `CVT_SAMPLE_W-1:0] sym_q,
    output wire [`CVT_LLR_INDEX_W-1:0] sym_index
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam INDEX_W = `CVT_LLR_INDEX_W;

  function [SAMPLE_W-1:0] negate;
    input [SAMPLE_W-1:0] value;
    begin
      if (value == {1'b1, {(SAMPLE_W - 1) {1'b0}}}) negate = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      else negate = ~value + 1'b1;
    end
  endfunction

  // Rail pairing
  reg [SAMPLE_W-1:0] q_last_reg;

  always @(posedge clk) begin
    if (rst) q_last_reg <= {SAMPLE_W{1'b0}};
    else if (decide) q_last_reg <= in_q;
  end

  wire [SAMPLE_W-1:0] pair_q = shifted ? q_last_reg : in_q;

  // Rotation
  always @(*) begin
    case (rotation)
      2'd0: begin
        out_i = in_i;
        out_q = in_q;
      end
      2'd1: begin
        out_i = pair_q;
        out_q = negate(in_i);
      end
      2'd2: begin
        out_i = negate(in_i);
        out_q = negate(in_q);
      end
      default: begin
        out_i = negate(pair_q);
        out_q = in_i;
      end
    endcase
  end

  // Payload symbol
  reg sym_valid_reg;
  reg [SAMPLE_W-1:0] sym_i_reg;
  reg [SAMPLE_W-1:0] sym_q_reg;
  reg [INDEX_W-1:0] sym_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      sym_valid_reg <= 1'b0;
      sym_i_reg     <= {SAMPLE_W{1'b0}};
      sym_q_reg     <= {SAMPLE_W{1'b0}};
      sym_index_reg <= {INDEX_W{1'b0}};
    end else begin
      sym_valid_reg <= 1'b0;
      if (decide && payload) begin
        sym_valid_reg <= 1'b1;
        sym_i_reg     <= out_i;
        sym_q_reg     <= out_q;
        sym_index_reg <= index;
      end
    end
  end

  assign sym_valid = sym_valid_reg;
  assign sym_i     = sym_i_reg;
  assign sym_q     = sym_q_reg;
  assign sym_index = sym_index_reg;

endmodule
