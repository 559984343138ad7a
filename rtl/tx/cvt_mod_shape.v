`include "cvt_defs.vh"

// Root-raised-cosine shaping at four samples per symbol for both rails.
// Symbols are +1, -1 or 0, so each output sample is a running sum of at most
// nine signed coefficients, one addition per cycle over the sample window.

module cvt_mod_shape (
    input wire clk,
    input wire rst,
    input wire clear,
    input wire tick,

    input wire [1:0] symbol_i,
    input wire [1:0] symbol_q,

    input wire       compute,
    input wire [1:0] phase,
    input wire [3:0] window_cycle,

    output reg signed [`CVT_SAMPLE_W-1:0] m_i,
    output reg signed [`CVT_SAMPLE_W-1:0] m_q
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam SPAN = 9;
  localparam LINE_W = 2 * SPAN;
  localparam ACC_W = 17;
  localparam [1:0] SYMBOL_MINUS = 2'b11;
  localparam [3:0] LAST_TAP = 4'd8;

  // Pulse peak 22400, so the worst-case symbol pattern stays inside 16 bits
  function automatic signed [SAMPLE_W-1:0] rrc_coef;
    input [5:0] index;
    begin
      case (index)
        6'd0, 6'd32: rrc_coef = 16'sd42;
        6'd1, 6'd31: rrc_coef = 16'sd272;
        6'd2, 6'd30: rrc_coef = 16'sd196;
        6'd3, 6'd29: rrc_coef = -16'sd195;
        6'd4, 6'd28: rrc_coef = -16'sd520;
        6'd5, 6'd27: rrc_coef = -16'sd302;
        6'd6, 6'd26: rrc_coef = 16'sd524;
        6'd7, 6'd25: rrc_coef = 16'sd1336;
        6'd8, 6'd24: rrc_coef = 16'sd1168;
        6'd9, 6'd23: rrc_coef = -16'sd451;
        6'd10, 6'd22: rrc_coef = -16'sd2763;
        6'd11, 6'd21: rrc_coef = -16'sd3857;
        6'd12, 6'd20: rrc_coef = -16'sd1731;
        6'd13, 6'd19: rrc_coef = 16'sd4229;
        6'd14, 6'd18: rrc_coef = 16'sd12426;
        6'd15, 6'd17: rrc_coef = 16'sd19568;
        6'd16: rrc_coef = 16'sd22400;
        default: rrc_coef = 16'sd0;
      endcase
    end
  endfunction

  // Symbol lines, newest in bits 1:0
  reg [LINE_W-1:0] line_i_reg;
  reg [LINE_W-1:0] line_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      line_i_reg <= {LINE_W{1'b0}};
      line_q_reg <= {LINE_W{1'b0}};
    end else if (clear) begin
      line_i_reg <= {{(LINE_W - 2) {1'b0}}, symbol_i};
      line_q_reg <= {{(LINE_W - 2) {1'b0}}, symbol_q};
    end else if (tick) begin
      line_i_reg <= {line_i_reg[LINE_W-3:0], symbol_i};
      line_q_reg <= {line_q_reg[LINE_W-3:0], symbol_q};
    end
  end

  // Window controls, registered
  // The taps run one cycle behind the window, so the phase arithmetic ahead
  // of this module ends at a register. The sample is still out by cycle 12,
  // two cycles before the earliest next strobe.
  reg [3:0] tap_reg;
  reg [1:0] phase_reg;
  reg restart_reg;
  reg accumulate_reg;
  reg finish_reg;

  always @(posedge clk) begin
    if (rst) begin
      tap_reg <= 4'd15;
      phase_reg <= 2'd0;
      restart_reg <= 1'b0;
      accumulate_reg <= 1'b0;
      finish_reg <= 1'b0;
    end else begin
      tap_reg <= window_cycle;
      phase_reg <= phase;
      restart_reg <= (window_cycle == 4'd1);
      accumulate_reg <= compute && (window_cycle >= 4'd1) && (window_cycle <= LAST_TAP + 4'd1);
      finish_reg <= compute && (window_cycle == LAST_TAP + 4'd2);
    end
  end

  // Tap j of phase p uses coefficient p + 4j; the lines are padded to 16
  // symbols so that every 4-bit tap is in range
  wire [31:0] padded_i = {{(32 - LINE_W) {1'b0}}, line_i_reg};
  wire [31:0] padded_q = {{(32 - LINE_W) {1'b0}}, line_q_reg};
  wire [3:0] tap = tap_reg;
  wire [5:0] coef_index = {tap, phase_reg};
  wire signed [SAMPLE_W-1:0] coef = (tap <= LAST_TAP) ? rrc_coef(coef_index) : 16'sd0;
  wire [1:0] tap_i = (tap <= LAST_TAP) ? padded_i[tap*2+:2] : 2'b00;
  wire [1:0] tap_q = (tap <= LAST_TAP) ? padded_q[tap*2+:2] : 2'b00;

  wire signed [ACC_W-1:0] coef_wide = {coef[SAMPLE_W-1], coef};
  wire signed [ACC_W-1:0] term_i = (tap_i == SYMBOL_MINUS) ? -coef_wide : (tap_i[1] ? coef_wide : {ACC_W{1'b0}});
  wire signed [ACC_W-1:0] term_q = (tap_q == SYMBOL_MINUS) ? -coef_wide : (tap_q[1] ? coef_wide : {ACC_W{1'b0}});

  // Terms are registered before they are added, one cycle behind the taps
  reg signed [ACC_W-1:0] term_i_reg;
  reg signed [ACC_W-1:0] term_q_reg;
  reg signed [ACC_W-1:0] acc_i_reg;
  reg signed [ACC_W-1:0] acc_q_reg;

  always @(posedge clk) begin
    term_i_reg <= term_i;
    term_q_reg <= term_q;
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      acc_i_reg <= {ACC_W{1'b0}};
      acc_q_reg <= {ACC_W{1'b0}};
    end else if (accumulate_reg) begin
      acc_i_reg <= (restart_reg ? {ACC_W{1'b0}} : acc_i_reg) + term_i_reg;
      acc_q_reg <= (restart_reg ? {ACC_W{1'b0}} : acc_q_reg) + term_q_reg;
    end
  end

  // Output, held until the next computed sample
  always @(posedge clk) begin
    if (rst || clear) begin
      m_i <= {SAMPLE_W{1'b0}};
      m_q <= {SAMPLE_W{1'b0}};
    end else if (finish_reg) begin
      m_i <= acc_i_reg[SAMPLE_W-1:0];
      m_q <= acc_q_reg[SAMPLE_W-1:0];
    end
  end

endmodule
