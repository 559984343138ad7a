`include "cvt_defs.vh"

// Posterior store of the decoder, 255 registers that rotate by one column per
// row, so every lane reads and writes fixed positions. Position p holds column
// (p + offset) mod 255, and offset is r while row r is read. A write-back lands
// K rows later, in the same cycle as a rotation, on the current value of its
// column, which forwards back-to-back updates without a stall. After the drain
// rows a jump by 175 - K brings the offset back to zero.

module cvt_dec_post #(
    parameter K = 6,
    parameter POST_W = 9,
    parameter DELTA_W = 8
) (
    input wire clk,

    input wire                  shift,
    input wire                  load,
    input wire [`CVT_LLR_W-1:0] load_value,
    input wire                  jump,

    input wire                               write,
    input wire [`CVT_ROW_WEIGHT*DELTA_W-1:0] write_delta,

    output wire [`CVT_ROW_WEIGHT*POST_W-1:0] read_value,
    output wire [        `CVT_CODE_BITS-1:0] hard
);

  localparam SUM_W = POST_W + 1;
  localparam COLUMNS = `CVT_CODE_BITS;
  localparam LANES = `CVT_ROW_WEIGHT;
  localparam ROWS = `CVT_PARITY_BITS;
  localparam JUMP = COLUMNS - ROWS - K;
  localparam signed [SUM_W-1:0] POST_MAX = 255;
  localparam signed [SUM_W-1:0] POST_MIN = -255;

  `include "cvt_code_tables.vh"

  // Lane that writes position p, or LANES for none
  function automatic integer write_lane;
    input integer position;
    integer j;
    begin
      write_lane = LANES;
      for (j = 0; j < LANES; j = j + 1) begin
        if ((({24'd0, cvt_code_column(j[3:0])} + 2 * COLUMNS - K - 1) % COLUMNS) == position) begin
          write_lane = j;
        end
      end
    end
  endfunction

  wire [COLUMNS*POST_W-1:0] post_flat;

  genvar p;
  generate
    for (p = 0; p < COLUMNS; p = p + 1) begin : g_position
      localparam integer NEXT = (p + 1) % COLUMNS;
      localparam integer JUMP_SOURCE = (p + JUMP) % COLUMNS;
      localparam integer LANE = write_lane(p);

      reg  [POST_W-1:0] value_reg;
      wire [POST_W-1:0] shifted;

      // Rotation, with new channel LLRs entering at the top while loading
      if (p == COLUMNS - 1) begin : g_top
        assign shifted = load ? {{(POST_W - `CVT_LLR_W) {load_value[`CVT_LLR_W-1]}}, load_value} :
            post_flat[NEXT*POST_W+:POST_W];
      end else begin : g_body
        assign shifted = post_flat[NEXT*POST_W+:POST_W];
      end

      // Write-back on the rotated value
      if (LANE < LANES) begin : g_write
        wire signed [  SUM_W-1:0] sum;
        wire signed [DELTA_W-1:0] delta = write_delta[LANE*DELTA_W+:DELTA_W];
        wire        [ POST_W-1:0] updated;

        assign sum = $signed(
            {shifted[POST_W-1], shifted}
        ) + {{(SUM_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
        assign updated = (sum > POST_MAX) ? POST_MAX[POST_W-1:0] :
            (sum < POST_MIN) ? POST_MIN[POST_W-1:0] : sum[POST_W-1:0];

        always @(posedge clk) begin
          if (jump) begin
            value_reg <= post_flat[JUMP_SOURCE*POST_W+:POST_W];
          end else if (shift) begin
            value_reg <= write ? updated : shifted;
          end
        end
      end else begin : g_plain
        always @(posedge clk) begin
          if (jump) begin
            value_reg <= post_flat[JUMP_SOURCE*POST_W+:POST_W];
          end else if (shift) begin
            value_reg <= shifted;
          end
        end
      end

      assign post_flat[p*POST_W+:POST_W] = value_reg;
      assign hard[p] = value_reg[POST_W-1];
    end
  endgenerate

  // Fixed read positions, one per row column
  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_read
      localparam integer COLUMN = {24'd0, cvt_code_column(j)};
      assign read_value[j*POST_W+:POST_W] = post_flat[COLUMN*POST_W+:POST_W];
    end
  endgenerate

endmodule
