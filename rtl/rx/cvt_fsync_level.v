`include "cvt_defs.vh"

// Signal level of a header window against the payload of the last data
// frame. We sum the rail magnitudes over the last 13 symbols and over the
// frame's payload, the I rail alone for BPSK, and pass a header whose mean
// magnitude reaches a fixed ratio of the payload's, 11/16 (9/16 for BPSK).
// Noise read at a header position just after a cut or fade mostly stays
// below that, even once the AGC has raised its gain.

module cvt_fsync_level (
    input wire clk,
    input wire rst,
    input wire bpsk,
    input wire advance,
    input wire [`CVT_SAMPLE_W-1:0] in_i,
    input wire [`CVT_SAMPLE_W-1:0] in_q,
    input wire frame_open,
    input wire payload,
    output wire pass
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam HEADER_W = `CVT_HEADER_SYMBOLS;
  localparam DROP = 7;
  localparam MAG_W = SAMPLE_W - 1 - DROP;
  localparam SYMBOL_W = MAG_W + 1;
  localparam WINDOW_W = SYMBOL_W + 4;
  localparam PAYLOAD_W = SYMBOL_W + 7;
  // The BPSK window has 13 values, not 26, and its mean spreads further on
  // signal, so its ratio sits lower to keep good headers passing.
  localparam RATIO_16THS = 11;
  localparam RATIO_16THS_BPSK = 9;
  // Header mean at least ratio x payload mean, with the payload sum over 128
  // symbols (256 for BPSK) and the window over 13: window x 128 x 16 against
  // payload x 13 x ratio in 16ths, a factor of two more on the left for BPSK
  localparam [7:0] PAYLOAD_FACTOR = 13 * RATIO_16THS;
  localparam [7:0] PAYLOAD_FACTOR_BPSK = 13 * RATIO_16THS_BPSK;
  localparam COMPARE_W = WINDOW_W + 12;

  // Ones' complement magnitude, one code low on negative values
  wire [MAG_W-1:0] magnitude_i = in_i[SAMPLE_W-1] ? ~in_i[SAMPLE_W-2:DROP] : in_i[SAMPLE_W-2:DROP];
  wire [MAG_W-1:0] magnitude_q = in_q[SAMPLE_W-1] ? ~in_q[SAMPLE_W-2:DROP] : in_q[SAMPLE_W-2:DROP];
  wire [SYMBOL_W-1:0] magnitude = {1'b0, magnitude_i} + (bpsk ? {SYMBOL_W{1'b0}} : {1'b0, magnitude_q});

  // Header window
  reg [HEADER_W*SYMBOL_W-1:0] history_reg;
  reg [WINDOW_W-1:0] window_reg;
  reg [SYMBOL_W-1:0] symbol_reg;
  wire [SYMBOL_W-1:0] oldest = history_reg[HEADER_W*SYMBOL_W-1-:SYMBOL_W];

  always @(posedge clk) begin
    if (rst) begin
      history_reg <= {(HEADER_W * SYMBOL_W) {1'b0}};
      window_reg  <= {WINDOW_W{1'b0}};
      symbol_reg  <= {SYMBOL_W{1'b0}};
    end else if (advance) begin
      history_reg <= {history_reg[(HEADER_W-1)*SYMBOL_W-1:0], magnitude};
      window_reg  <= window_reg + {4'd0, magnitude} - {4'd0, oldest};
      symbol_reg  <= magnitude;
    end
  end

  // Payload of the frame and the level it asks of a header
  wire [7:0] payload_factor = bpsk ? PAYLOAD_FACTOR_BPSK : PAYLOAD_FACTOR;
  reg [PAYLOAD_W-1:0] payload_reg;
  reg [COMPARE_W-1:0] floor_reg;

  always @(posedge clk) begin
    if (rst) begin
      payload_reg <= {PAYLOAD_W{1'b0}};
      floor_reg   <= {COMPARE_W{1'b0}};
    end else begin
      if (frame_open) payload_reg <= {PAYLOAD_W{1'b0}};
      else if (payload) payload_reg <= payload_reg + {7'd0, symbol_reg};
      floor_reg <= payload_reg * payload_factor;
    end
  end

  wire [COMPARE_W-1:0] window_scaled = bpsk ? {window_reg, 12'd0} : {1'b0, window_reg, 11'd0};

  assign pass = window_scaled >= floor_reg;

endmodule
