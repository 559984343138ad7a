`include "cvt_defs.vh"

// Arrival time of a data header in lock. The 32-bit tag of the header's
// interpolant is extended to the time base's 64 bits with the count taken one
// step earlier, borrowing from the high half when the low half has wrapped
// since the tag. The stamp is flagged when a time set fell between the tag and
// the extension, because the tag was then taken on the old count. The drift
// flag is taken with the time base, one step after the header's decision.

module cvt_fsync_stamp (
    input wire clk,
    input wire rst,

    input wire [`CVT_TIME_W-1:0] time_now,
    input wire                   time_set_event,
    input wire                   step_read,
    input wire                   step_extend,
    input wire                   step_out,
    input wire                   pending,
    input wire                   in_data,
    input wire [ `CVT_TAG_W-1:0] header_tag,
    input wire [`CVT_FRAC_W-1:0] header_frac,
    input wire                   drift,

    output wire                    frame_start,
    output wire [`CVT_STAMP_W-1:0] frame_stamp,
    output wire                    frame_tset,
    output wire                    frame_drift
);

  localparam TAG_W = `CVT_TAG_W;
  localparam FRAC_W = `CVT_FRAC_W;
  localparam TIME_W = `CVT_TIME_W;
  localparam HALF_W = `CVT_TIME_W / 2;
  localparam SINCE_W = 16;

  reg [SINCE_W-1:0] since_set_reg;
  reg now_bit_reg;
  reg [TAG_W-1:0] stamp_low_reg;
  reg [FRAC_W-1:0] stamp_frac_reg;
  reg [TIME_W-1:0] now_reg;
  reg [HALF_W-1:0] now_high_reg;
  reg [HALF_W-1:0] now_high_less_reg;
  reg [TAG_W-1:0] age_reg;
  reg borrow_reg;
  reg [SINCE_W-1:0] since_snap_reg;
  reg frame_start_reg;
  reg [`CVT_STAMP_W-1:0] frame_stamp_reg;
  reg frame_tset_reg;
  reg drift_snap_reg;
  reg frame_drift_reg;

  wire [HALF_W-1:0] now_low = now_reg[HALF_W-1:0];

  // Strobes since the last time set, counted by the time base's low bit
  always @(posedge clk) begin
    if (rst) begin
      since_set_reg <= {SINCE_W{1'b1}};
      now_bit_reg   <= 1'b0;
    end else begin
      now_bit_reg <= time_now[0];
      if (time_set_event) since_set_reg <= {SINCE_W{1'b0}};
      else if (time_now[0] != now_bit_reg && since_set_reg != {SINCE_W{1'b1}})
        since_set_reg <= since_set_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stamp_low_reg     <= {TAG_W{1'b0}};
      stamp_frac_reg    <= {FRAC_W{1'b0}};
      now_reg           <= {TIME_W{1'b0}};
      now_high_reg      <= {HALF_W{1'b0}};
      now_high_less_reg <= {HALF_W{1'b0}};
      age_reg           <= {TAG_W{1'b0}};
      borrow_reg        <= 1'b0;
      since_snap_reg    <= {SINCE_W{1'b0}};
      frame_start_reg   <= 1'b0;
      frame_stamp_reg   <= {`CVT_STAMP_W{1'b0}};
      frame_tset_reg    <= 1'b0;
      drift_snap_reg    <= 1'b0;
      frame_drift_reg   <= 1'b0;
    end else begin
      frame_start_reg <= 1'b0;
      // The time base is taken a step ahead of the tag, so that the long route
      // from the time base ends in a register before the subtraction. The high
      // half is decremented beside the borrow, so the output step only selects.
      if (step_read && pending) begin
        now_reg        <= time_now;
        since_snap_reg <= time_set_event ? {SINCE_W{1'b0}} : since_set_reg;
        drift_snap_reg <= drift;
      end
      if (step_extend && pending) begin
        stamp_low_reg     <= header_tag;
        stamp_frac_reg    <= header_frac;
        now_high_reg      <= now_reg[TIME_W-1:HALF_W];
        now_high_less_reg <= now_reg[TIME_W-1:HALF_W] - 1'b1;
        age_reg           <= now_low - header_tag;
        borrow_reg        <= header_tag > now_low;
      end
      if (step_out && pending && in_data) begin
        frame_start_reg <= 1'b1;
        frame_stamp_reg <= {
          borrow_reg ? now_high_less_reg : now_high_reg, stamp_low_reg, stamp_frac_reg
        };
        // A tag older than the last time set was taken on the old count
        frame_tset_reg <= age_reg > {{(TAG_W - SINCE_W) {1'b0}}, since_snap_reg};
        frame_drift_reg <= drift_snap_reg;
      end
    end
  end

  assign frame_start = frame_start_reg;
  assign frame_stamp = frame_stamp_reg;
  assign frame_tset  = frame_tset_reg;
  assign frame_drift = frame_drift_reg;

endmodule
