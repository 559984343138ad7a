`include "cvt_defs.vh"

// Time base: the 64-bit converter-sample count, its set, the 1PPS capture and
// one launch compare channel per port. The next count is prepared in the idle
// cycles between strobes in two 32-bit halves, so a strobe only loads it.
// Each compare channel evaluates value - count at every strobe in two
// pipeline stages and reports fire or late CVT_CMP_LATENCY cycles later.

module cvt_tbase #(
    parameter NUM_PORTS = 1,
    parameter STROBE_DELAY = 0
) (
    input wire clk,
    input wire rst,
    input wire strobe,
    input wire pps_async,

    input  wire [`CVT_TIME_W-1:0] set_value,
    input  wire                   set_request,
    output wire [`CVT_TIME_W-1:0] time_now,
    output wire                   set_pending,
    output wire                   set_event,
    output wire [`CVT_TIME_W-1:0] pps_time,
    output wire                   pps_event,
    output wire                   strobe_error,

    input  wire [            NUM_PORTS-1:0] cmp_load,
    input  wire [NUM_PORTS*`CVT_TIME_W-1:0] cmp_value,
    input  wire [            NUM_PORTS-1:0] cmp_clear,
    output wire [            NUM_PORTS-1:0] cmp_armed,
    output wire [            NUM_PORTS-1:0] cmp_fire,
    output wire [            NUM_PORTS-1:0] cmp_late
);

  localparam TIME_W = `CVT_TIME_W;
  localparam HALF_W = TIME_W / 2;
  localparam PPS_STAGES = 2 + STROBE_DELAY;
  localparam GAP_W = 4;
  localparam [GAP_W-1:0] GAP_MIN = `CVT_CYCLES_PER_SAMPLE;

  // Count and its precomputed successor
  reg  [HALF_W-1:0] count_low_reg;
  reg  [HALF_W-1:0] count_high_reg;
  reg  [HALF_W-1:0] next_low_reg;
  reg  [HALF_W-1:0] next_high_reg;
  reg               next_carry_reg;
  reg  [TIME_W-1:0] set_value_reg;
  reg               set_pending_reg;
  reg               set_event_reg;

  wire              set_apply = strobe && set_pending_reg;

  // The successor is valid once the count has been stable for one cycle, so
  // strobes two cycles apart still count correctly. It is reset to the
  // successor of zero so that a strobe right after a short reset counts too.
  always @(posedge clk) begin
    if (rst) begin
      next_low_reg   <= {{(HALF_W - 1) {1'b0}}, 1'b1};
      next_carry_reg <= 1'b0;
      next_high_reg  <= {{(HALF_W - 1) {1'b0}}, 1'b1};
    end else begin
      {next_carry_reg, next_low_reg} <= {1'b0, count_low_reg} + 1'b1;
      next_high_reg <= count_high_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_low_reg  <= {HALF_W{1'b0}};
      count_high_reg <= {HALF_W{1'b0}};
    end else if (set_apply) begin
      count_low_reg  <= set_value_reg[HALF_W-1:0];
      count_high_reg <= set_value_reg[TIME_W-1:HALF_W];
    end else if (strobe) begin
      count_low_reg <= next_low_reg;
      if (next_carry_reg) begin
        count_high_reg <= next_high_reg;
      end
    end
  end

  // Time set
  // A request in the cycle of a strobe waits for the next strobe.
  always @(posedge clk) begin
    if (rst) begin
      set_pending_reg <= 1'b0;
      set_event_reg   <= 1'b0;
    end else begin
      set_event_reg <= set_apply;
      if (set_request) begin
        set_pending_reg <= 1'b1;
      end else if (strobe) begin
        set_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      set_value_reg <= {TIME_W{1'b0}};
    end else if (set_request) begin
      set_value_reg <= set_value;
    end
  end

  assign time_now = {count_high_reg, count_low_reg};
  assign set_pending = set_pending_reg;
  assign set_event = set_event_reg;

  // Strobe spacing
  reg [GAP_W-1:0] gap_reg;
  reg             strobe_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      gap_reg          <= {GAP_W{1'b1}};
      strobe_error_reg <= 1'b0;
    end else begin
      strobe_error_reg <= strobe && (gap_reg < GAP_MIN);
      if (strobe) begin
        gap_reg <= {{(GAP_W - 1) {1'b0}}, 1'b1};
      end else if (gap_reg != {GAP_W{1'b1}}) begin
        gap_reg <= gap_reg + 1'b1;
      end
    end
  end

  assign strobe_error = strobe_error_reg;

  // Strobe one cycle back
  reg strobe_delay_reg;

  always @(posedge clk) begin
    if (rst) begin
      strobe_delay_reg <= 1'b0;
    end else begin
      strobe_delay_reg <= strobe;
    end
  end

  // 1PPS capture
  // The synchronized edge shows 1 + STROBE_DELAY cycles after the first flop
  // sampled it, and strobe lags the pins by STROBE_DELAY cycles. A strobe in
  // that cycle came after the edge at the pins, so the count from before that
  // strobe is taken. A longer chain would need a longer strobe history.
  wire              pps_sync;
  reg               pps_level_reg;
  reg  [TIME_W-1:0] previous_count_reg;
  reg  [TIME_W-1:0] pps_time_reg;
  reg               pps_event_reg;

  wire              pps_rise = pps_sync && !pps_level_reg;

  cvt_sync #(
      .WIDTH (1),
      .STAGES(PPS_STAGES)
  ) u_pps_sync (
      .clk(clk),
      .rst(rst),
      .d  (pps_async),
      .q  (pps_sync)
  );

  always @(posedge clk) begin
    if (rst) begin
      pps_level_reg      <= 1'b0;
      pps_event_reg      <= 1'b0;
      previous_count_reg <= {TIME_W{1'b0}};
      pps_time_reg       <= {TIME_W{1'b0}};
    end else begin
      pps_level_reg <= pps_sync;
      pps_event_reg <= pps_rise;
      if (strobe) begin
        previous_count_reg <= time_now;
      end
      if (pps_rise) begin
        pps_time_reg <= strobe_delay_reg ? previous_count_reg : time_now;
      end
    end
  end

  assign pps_time  = pps_time_reg;
  assign pps_event = pps_event_reg;

  // Compare channels
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_cmp
      reg  [TIME_W-1:0] value_reg;
      reg               armed_reg;
      reg               low_valid_reg;
      reg               low_equal_reg;
      reg               high_equal_reg;
      reg               borrow_reg;
      reg               fire_reg;
      reg               late_reg;

      wire              load = cmp_load[port];
      wire              clear = cmp_clear[port];
      wire [HALF_W-1:0] value_low = value_reg[HALF_W-1:0];
      wire [HALF_W-1:0] value_high = value_reg[TIME_W-1:HALF_W];

      // Stage 1: low half of value - count, both halves' equality
      // A load or clear after the strobe cancels the evaluation, and the new
      // value waits for the next strobe.
      wire [  HALF_W:0] low_difference = {1'b0, value_low} - {1'b0, count_low_reg};

      always @(posedge clk) begin
        if (rst) begin
          low_valid_reg <= 1'b0;
        end else begin
          low_valid_reg <= strobe_delay_reg && armed_reg && !load && !clear;
        end
      end

      always @(posedge clk) begin
        low_equal_reg  <= (value_low == count_low_reg);
        high_equal_reg <= (value_high == count_high_reg);
        borrow_reg     <= low_difference[HALF_W];
      end

      // Stage 2: sign of the high half
      wire [HALF_W-1:0] high_difference = value_high - count_high_reg - {{(HALF_W - 1) {1'b0}}, borrow_reg};
      wire evaluate = low_valid_reg && !load && !clear;
      wire fire_next = evaluate && low_equal_reg && high_equal_reg;
      wire late_next = evaluate && high_difference[HALF_W-1];

      always @(posedge clk) begin
        if (rst) begin
          fire_reg <= 1'b0;
          late_reg <= 1'b0;
        end else begin
          fire_reg <= fire_next;
          late_reg <= late_next;
        end
      end

      // Arm, clear and disarm
      // A time set disarms at the strobe that applies it.
      always @(posedge clk) begin
        if (rst) begin
          armed_reg <= 1'b0;
        end else if (clear || set_apply) begin
          armed_reg <= 1'b0;
        end else if (load) begin
          armed_reg <= 1'b1;
        end else if (fire_next || late_next) begin
          armed_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          value_reg <= {TIME_W{1'b0}};
        end else if (load) begin
          value_reg <= cmp_value[port*TIME_W+:TIME_W];
        end
      end

      assign cmp_armed[port] = armed_reg;
      assign cmp_fire[port]  = fire_reg;
      assign cmp_late[port]  = late_reg;
    end
  endgenerate

endmodule
