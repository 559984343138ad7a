`include "cvt_defs.vh"

// Drift flag (TDRIFT) of a frame's arrival time. The stamp takes the header's
// share of the flag: the timing loop off its settling level, the OQPSK slip
// detector unsteady, an OQPSK quarter turn in lock, or a silence that the
// loops have not settled from. The frame's own flag
// adds any loop drift up to its closing header and is held from close to close.

module cvt_fsync_drift (
    input wire clk,
    input wire rst,

    input wire decide,
    input wire oqpsk,
    input wire locked,
    input wire rotation_odd,
    input wire chosen_rotation_odd,
    input wire loops_settled,
    input wire signal_present,
    input wire timing_steady,
    input wire frame_open,
    input wire in_frame,
    input wire frame_close,
    input wire header_drift,

    output wire stamp_drift,
    output wire frame_drift
);

  localparam COUNT_W = 7;

  // Arrival time and its drift flag
  // A frame's arrival time is flagged when the timing loop could be off at its
  // header: the loop's mean error has left the settling level while a signal
  // was present and has not settled again since, the OQPSK slip detector has
  // not looked steady over the header, or an OQPSK header in lock turns the
  // rotation by a quarter. Such a turn without a swap of the timing takes the
  // rail half a symbol from the loop's lock point, as a phase loop part way
  // through a slip can make it. Settling lost to a silence does not flag the
  // payload, because the loops coast through it on held rates. It must come
  // back within 64 symbols of the signal's return, though, and we flag it when
  // it has not by RETURN_SYMBOLS. A loop that returns with its strobes off pulls them
  // in with the settling count already cleared, so this is the only trace of
  // it. A header stamped before the loops settle again after a silence is
  // flagged too, because the strobes can have coasted a tenth of a symbol off
  // and a header soon after the signal returns leaves the loop no time to pull
  // them back.
  localparam [COUNT_W-1:0] RETURN_SYMBOLS = 7'd72;

  reg settled_before_reg;
  reg silence_lost_reg;
  reg [COUNT_W-1:0] present_symbols_reg;
  reg excursion_reg;
  reg quarter_turn_reg;
  wire loop_drift = excursion_reg || !timing_steady;

  always @(posedge clk) begin
    if (rst) begin
      settled_before_reg  <= 1'b0;
      silence_lost_reg    <= 1'b0;
      present_symbols_reg <= {COUNT_W{1'b0}};
      excursion_reg       <= 1'b0;
      quarter_turn_reg    <= 1'b0;
    end else begin
      settled_before_reg <= loops_settled;
      if (!signal_present) present_symbols_reg <= {COUNT_W{1'b0}};
      else if (decide && present_symbols_reg != RETURN_SYMBOLS)
        present_symbols_reg <= present_symbols_reg + 1'b1;
      if (loops_settled) silence_lost_reg <= 1'b0;
      else if (settled_before_reg && !signal_present) silence_lost_reg <= 1'b1;
      if (loops_settled) excursion_reg <= 1'b0;
      else if (signal_present && (settled_before_reg ||
                                  (silence_lost_reg && present_symbols_reg == RETURN_SYMBOLS)))
        excursion_reg <= 1'b1;
      if (decide) begin
        quarter_turn_reg <= oqpsk && locked && (chosen_rotation_odd != rotation_odd);
      end
    end
  end

  // Drift over the whole frame
  // The loop's mean error can take longer than a header to rise, as when a
  // lock meets strobes that another mode moved in a gap, so we also flag a
  // frame whose loop drifts at any symbol up to its closing header. The flag
  // is held from that close to the next, like the unconfirmed flag.
  reg drift_seen_reg;
  reg end_drift_reg;

  always @(posedge clk) begin
    if (rst) begin
      drift_seen_reg <= 1'b0;
      end_drift_reg  <= 1'b0;
    end else if (decide) begin
      if (frame_open) drift_seen_reg <= 1'b0;
      else if (in_frame && loop_drift) drift_seen_reg <= 1'b1;
      if (frame_close) end_drift_reg <= header_drift || drift_seen_reg || loop_drift;
    end
  end

  assign stamp_drift = loop_drift || quarter_turn_reg || silence_lost_reg;
  assign frame_drift = end_drift_reg;

endmodule
