`include "cvt_defs.vh"

// EVM error terms and the tag history of frame synchronization. Each symbol's
// rails are measured against the nearest ideal point, squared on one shared
// multiplier and written with the symbol's interpolant tags into a 16-entry
// history. Sums over the last 13 symbols give a data header's share of its
// frame's EVM, and the history gives the stamp the tag of the first header
// symbol.

module cvt_fsync_evm #(
    parameter ERR_W    = 23,
    parameter WINDOW_W = 27
) (
    input wire clk,
    input wire rst,
    input wire bpsk,

    input wire step_sign,
    input wire step_square_i,
    input wire step_error_i,
    input wire step_error_q,
    input wire step_window,
    input wire step_stamp_read,
    input wire step_stamp_out,
    input wire decide,
    input wire stamp_shifted,

    input wire [`CVT_SAMPLE_W-1:0] in_i,
    input wire [`CVT_SAMPLE_W-1:0] in_q,
    input wire [   `CVT_TAG_W-1:0] in_tag_i,
    input wire [  `CVT_FRAC_W-1:0] in_frac_i,
    input wire [   `CVT_TAG_W-1:0] in_tag_q,
    input wire [  `CVT_FRAC_W-1:0] in_frac_q,

    output wire                   history_ready,
    output wire [      ERR_W-1:0] error_i,
    output wire [      ERR_W-1:0] error_q,
    output wire [      ERR_W-1:0] error_q_last,
    output wire [   WINDOW_W-1:0] window_i,
    output wire [   WINDOW_W-1:0] window_q,
    output wire [   WINDOW_W-1:0] window_q_last,
    output wire [ `CVT_TAG_W-1:0] header_tag,
    output wire [`CVT_FRAC_W-1:0] header_frac
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam TAG_W = `CVT_TAG_W;
  localparam FRAC_W = `CVT_FRAC_W;
  localparam DEV_W = 12;
  localparam [3:0] HEADER_SYMBOLS = `CVT_HEADER_SYMBOLS;

  // EVM reference amplitudes
  localparam [SAMPLE_W-1:0] AMPLITUDE_QPSK = 16'd11180;
  localparam [SAMPLE_W-1:0] AMPLITUDE_BPSK = 16'd16170;

  // History of tags and errors, one entry a symbol
  localparam HISTORY_DEPTH = 16;
  localparam ADDR_W = 4;
  localparam ENTRY_W = 2 * (TAG_W + FRAC_W) + 2 * ERR_W;
  localparam E_TAG_I = ENTRY_W - 1;
  localparam E_FRAC_I = E_TAG_I - TAG_W;
  localparam E_TAG_Q = E_FRAC_I - FRAC_W;
  localparam E_FRAC_Q = E_TAG_Q - TAG_W;
  localparam E_ERR_I = E_FRAC_Q - FRAC_W;
  localparam E_ERR_Q = E_ERR_I - ERR_W;

  function [SAMPLE_W-1:0] negate;
    input [SAMPLE_W-1:0] value;
    begin
      if (value == {1'b1, {(SAMPLE_W - 1) {1'b0}}}) negate = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      else negate = ~value + 1'b1;
    end
  endfunction

  // Nearest-point deviation of a rail, in units of 16 LSB
  function [DEV_W-1:0] deviation_of;
    input [SAMPLE_W-1:0] value;
    input [SAMPLE_W-1:0] amplitude;
    input ideal_zero;
    reg [SAMPLE_W-1:0] magnitude;
    // The deviation fits 12 bits for any amplitude used here
    /* verilator lint_off UNUSEDSIGNAL */
    reg [  SAMPLE_W:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      magnitude  = value[SAMPLE_W-1] ? negate(value) : value;
      difference = {1'b0, magnitude} - {1'b0, amplitude};
      if (ideal_zero) deviation_of = magnitude[SAMPLE_W-1:SAMPLE_W-DEV_W];
      else deviation_of = difference[SAMPLE_W-1:SAMPLE_W-DEV_W];
    end
  endfunction

  // Error terms
  reg  [   DEV_W-1:0] deviation_i_reg;
  reg  [   DEV_W-1:0] deviation_q_reg;
  reg  [   ERR_W-1:0] error_i_reg;
  reg  [   ERR_W-1:0] error_q_reg;
  reg  [   ERR_W-1:0] error_q_last_reg;
  // A square of a 12-bit deviation is at most 2^22
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        27:0] square;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SAMPLE_W-1:0] amplitude = bpsk ? AMPLITUDE_BPSK : AMPLITUDE_QPSK;
  wire [   DEV_W-1:0] square_input = step_square_i ? deviation_i_reg : deviation_q_reg;

  cvt_mul12x16 u_square (
      .clk(clk),
      .en (1'b1),
      .a  (square_input),
      .b  ({{(16 - DEV_W) {square_input[DEV_W-1]}}, square_input}),
      .p  (square)
  );

  always @(posedge clk) begin
    if (rst) begin
      deviation_i_reg  <= {DEV_W{1'b0}};
      deviation_q_reg  <= {DEV_W{1'b0}};
      error_i_reg      <= {ERR_W{1'b0}};
      error_q_reg      <= {ERR_W{1'b0}};
      error_q_last_reg <= {ERR_W{1'b0}};
    end else begin
      if (step_sign) begin
        deviation_i_reg <= deviation_of(in_i, amplitude, 1'b0);
        deviation_q_reg <= deviation_of(in_q, amplitude, bpsk);
      end
      if (step_error_i) error_i_reg <= square[ERR_W-1:0];
      if (step_error_q) error_q_reg <= square[ERR_W-1:0];
      if (decide) error_q_last_reg <= error_q_reg;
    end
  end

  // Tag and error history
  reg  [ ADDR_W-1:0] write_addr_reg;
  reg  [        3:0] fill_reg;
  wire [ENTRY_W-1:0] history_rdata;
  wire               history_re = step_error_q || step_stamp_read;

  // Entry n - 13 leaves the error windows; the stamp needs entry n - 12, or
  // n - 13 when the Q rail leads.
  wire [ ADDR_W-1:0] oldest_addr = write_addr_reg - HEADER_SYMBOLS;
  wire [ ADDR_W-1:0] header_addr = stamp_shifted ? oldest_addr : oldest_addr + 1'b1;
  wire [ ADDR_W-1:0] read_addr = step_stamp_read ? header_addr : oldest_addr;

  always @(posedge clk) begin
    if (rst) begin
      write_addr_reg <= {ADDR_W{1'b0}};
      fill_reg       <= 4'd0;
    end else if (step_stamp_out) begin
      write_addr_reg <= write_addr_reg + 1'b1;
      if (fill_reg != 4'hF) fill_reg <= fill_reg + 1'b1;
    end
  end

  cvt_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_history (
      .clk(clk),
      .we(step_error_q),
      .waddr(write_addr_reg),
      .wdata({in_tag_i, in_frac_i, in_tag_q, in_frac_q, error_i_reg, square[ERR_W-1:0]}),
      .re(history_re),
      .raddr(read_addr),
      .rdata(history_rdata)
  );

  // Error windows over the last 13 symbols
  reg  [WINDOW_W-1:0] window_i_reg;
  reg  [WINDOW_W-1:0] window_q_reg;
  reg  [WINDOW_W-1:0] window_q_last_reg;

  wire                full_history = (fill_reg >= HEADER_SYMBOLS);
  wire [   ERR_W-1:0] leaving_i = full_history ? history_rdata[E_ERR_I-:ERR_W] : {ERR_W{1'b0}};
  wire [   ERR_W-1:0] leaving_q = full_history ? history_rdata[E_ERR_Q-:ERR_W] : {ERR_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      window_i_reg      <= {WINDOW_W{1'b0}};
      window_q_reg      <= {WINDOW_W{1'b0}};
      window_q_last_reg <= {WINDOW_W{1'b0}};
    end else if (step_window) begin
      window_i_reg      <= window_i_reg + {4'd0, error_i_reg} - {4'd0, leaving_i};
      window_q_reg      <= window_q_reg + {4'd0, error_q_reg} - {4'd0, leaving_q};
      window_q_last_reg <= window_q_reg;
    end
  end

  assign history_ready = full_history;
  assign error_i       = error_i_reg;
  assign error_q       = error_q_reg;
  assign error_q_last  = error_q_last_reg;
  assign window_i      = window_i_reg;
  assign window_q      = window_q_reg;
  assign window_q_last = window_q_last_reg;
  assign header_tag    = stamp_shifted ? history_rdata[E_TAG_Q-:TAG_W] : history_rdata[E_TAG_I-:TAG_W];
  assign header_frac   = stamp_shifted ? history_rdata[E_FRAC_Q-:FRAC_W] : history_rdata[E_FRAC_I-:FRAC_W];

endmodule
