`include "cvt_defs.vh"

// Close of a data frame. A frame waits from its last payload symbol for the
// next header found in lock that passes the signal test, and that header
// confirms it, or discards it when it shows a half turn. The frame is closed
// unconfirmed at the second header position without one, and its EVM sums and
// UNCONF are held from its close to the next.

module cvt_fsync_close (
    input wire clk,
    input wire rst,

    input wire       decide,
    input wire       locked,
    input wire       at_nominal,
    input wire       at_late,
    input wire       header,
    input wire       trip,
    input wire       data_in_lock,
    input wire       last_payload,
    input wire       held_choice,
    input wire [1:0] held_rotation,
    input wire       held_shifted,
    input wire [1:0] chosen_rotation,
    input wire       chosen_shifted,
    input wire       level_pass,
    input wire       level_pass_turned,
    input wire       level_split_pass,
    input wire       split_found,

    input wire [`CVT_EVM_W-1:0] evm_err,
    input wire [`CVT_EVM_W-1:0] evm_ref,

    output wire                  waiting,
    output wire                  resolve,
    output wire                  turned,
    output wire                  discard,
    output wire                  frame_end,
    output wire                  frame_unconf,
    output wire [`CVT_EVM_W-1:0] frame_evm_err,
    output wire [`CVT_EVM_W-1:0] frame_evm_ref,
    output wire                  ev_discard
);

  localparam EVM_W = `CVT_EVM_W;

  // A frame waits from its last payload symbol for the next header found in
  // lock that passes the signal test, across one header position that does
  // not give one. A header that turns the held rotation by 180 degrees at the
  // same pairing discards it, and any other header closes it. A header on
  // noise can pass the lock threshold just after a cut, while the presence
  // measure still reads a signal, so a header whose correlation at the held
  // rotation falls short counts as missing for the waiting frame. It still
  // keeps the lock and may start the next frame, and then the waiting frame
  // is closed unconfirmed at once, because the LLR store holds only the frame
  // in progress and one waiting. A header a quarter turn off correlates near
  // zero and counts as missing too.
  // The half turn discards without the signal test. A discard never delivers
  // wrong data, and a slipped frame whose turned header fell short would
  // otherwise wait for a header at the new rotation and be confirmed by it.
  // A split header with signal, whose first symbols still show the held
  // rotation, lets the half turn at the next position close the frame, and
  // then that header's correlation must reach the test with its sign turned.
  // At the second position without a header the frame is closed unconfirmed,
  // so that the last frame of a stream is still delivered. The return to
  // search after failures discards it. Only the half turn is discarded,
  // because it alone can leave a codeword, and a carrier that still drifts
  // during acquisition moves the rotation a quarter turn at a time. The
  // frame's EVM sums are kept for the close, because a data header in the
  // same step starts the next frame's sums.
  reg end_wait_reg;
  reg wait_missed_reg;
  reg split_seen_reg;
  reg split_level_reg;

  wire half_turn = !held_choice && (chosen_rotation == (held_rotation ^ 2'd2)) &&
      (chosen_shifted == held_shifted);
  wire signal_ok = !half_turn ? level_pass : (!split_seen_reg || level_pass_turned);
  wire confirmed = header && signal_ok;
  wire position_missed = (at_late && !header && !trip) || (header && !signal_ok);
  wire miss_close = position_missed && (wait_missed_reg || data_in_lock);
  wire end_resolve = decide && end_wait_reg && locked && (trip || confirmed || miss_close);
  wire end_turned = confirmed && half_turn && !split_seen_reg;
  wire end_discard = trip || end_turned;

  always @(posedge clk) begin
    if (rst) begin
      wait_missed_reg <= 1'b0;
      split_seen_reg  <= 1'b0;
      split_level_reg <= 1'b0;
    end else if (decide) begin
      if (locked && at_nominal) split_level_reg <= level_split_pass;
      if (last_payload) begin
        wait_missed_reg <= 1'b0;
        split_seen_reg  <= 1'b0;
      end else if (end_wait_reg && locked && position_missed && !end_resolve) begin
        wait_missed_reg <= 1'b1;
        split_seen_reg  <= !header && split_found && split_level_reg;
      end
    end
  end

  // Close of the frame that waited for this header
  reg frame_end_reg;
  reg [EVM_W-1:0] end_evm_err_reg;
  reg [EVM_W-1:0] end_evm_ref_reg;
  reg end_unconf_reg;
  reg ev_discard_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_wait_reg    <= 1'b0;
      frame_end_reg   <= 1'b0;
      end_evm_err_reg <= {EVM_W{1'b0}};
      end_evm_ref_reg <= {EVM_W{1'b0}};
      end_unconf_reg  <= 1'b0;
      ev_discard_reg  <= 1'b0;
    end else begin
      frame_end_reg  <= 1'b0;
      ev_discard_reg <= 1'b0;
      if (decide) begin
        if (last_payload && !trip) end_wait_reg <= 1'b1;
        if (end_resolve) begin
          end_wait_reg    <= 1'b0;
          end_evm_err_reg <= evm_err;
          end_evm_ref_reg <= evm_ref;
          end_unconf_reg  <= !trip && !confirmed;
          if (!end_discard) frame_end_reg <= 1'b1;
          ev_discard_reg <= end_turned;
        end
      end
    end
  end

  assign waiting       = end_wait_reg;
  assign resolve       = end_resolve;
  assign turned        = end_turned;
  assign discard       = end_discard;
  assign frame_end     = frame_end_reg;
  assign frame_unconf  = end_unconf_reg;
  assign frame_evm_err = end_evm_err_reg;
  assign frame_evm_ref = end_evm_ref_reg;
  assign ev_discard    = ev_discard_reg;

endmodule
