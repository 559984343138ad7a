`include "cvt_defs.vh"

// Modulator of one port: stream control, frame symbols, root-raised-cosine
// shaping at four samples per symbol and halfband interpolation by F. All
// filters step on the converter strobe; a phase counter that wraps every
// symbol (4F strobes) says which stage moves at each strobe.

module cvt_mod (
    input wire clk,
    input wire rst,
    input wire enable,
    input wire strobe,

    input wire [`CVT_TIME_W-1:0] time_now,
    input wire                   set_pending,
    input wire                   time_set_event,

    input  wire                       s_frame_valid,
    output wire                       s_frame_ready,
    input  wire [`CVT_FRAME_BITS-1:0] s_frame_bits,
    input  wire [    `CVT_TIME_W-1:0] s_frame_launch,
    input  wire [     `CVT_MOD_W-1:0] s_frame_mod,
    input  wire [   `CVT_LOG2F_W-1:0] s_frame_log2f,

    output wire                   cmp_load,
    output wire [`CVT_TIME_W-1:0] cmp_value,
    output wire                   cmp_clear,
    input  wire                   cmp_armed,
    input  wire                   cmp_fire,
    input  wire                   cmp_late,

    output wire [`CVT_DAC_W-1:0] dac_i,
    output wire [`CVT_DAC_W-1:0] dac_q,

    output wire streaming,
    output wire ev_sent,
    output wire ev_refused
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam DAC_W = `CVT_DAC_W;
  localparam LOG2F_W = `CVT_LOG2F_W;

  // The compare channel's fire must reach us well inside the sample window
  // that follows the compared strobe, or LEAD would grow by one sample.
  localparam CMP_SLACK = `CVT_CYCLES_PER_SAMPLE - `CVT_CMP_LATENCY;

  // verilator lint_off UNUSEDSIGNAL
  wire                       unused_inputs = ^{cmp_armed, CMP_SLACK[0]};
  // verilator lint_on UNUSEDSIGNAL

  // A cleared enable lets the stream end with its closing header and tail,
  // and only then holds the transmit half in reset. Nothing leaves the
  // control in a cycle of reset.
  wire                       ctrl_active;
  wire                       local_rst = rst || (!enable && !ctrl_active);

  // Stream control
  wire                       start;
  wire                       load;
  wire                       load_idle;
  wire                       load_close;
  wire [`CVT_FRAME_BITS-1:0] load_bits;
  wire [     `CVT_MOD_W-1:0] load_mod;
  wire [        LOG2F_W-1:0] load_log2f;
  wire [     `CVT_MOD_W-1:0] stream_mod;
  wire [        LOG2F_W-1:0] stream_log2f;
  wire                       at_boundary;
  wire                       tick;
  wire                       ctrl_frame_ready;
  wire                       ctrl_cmp_load;
  wire                       ctrl_cmp_clear;
  wire                       ctrl_holding;
  wire                       ctrl_sent;
  wire                       ctrl_refused;

  cvt_mod_ctrl u_ctrl (
      .clk           (clk),
      .rst           (local_rst),
      .enable        (enable),
      .strobe        (strobe),
      .set_pending   (set_pending),
      .time_set_event(time_set_event),
      .time_now      (time_now),
      .s_frame_valid (s_frame_valid),
      .s_frame_ready (ctrl_frame_ready),
      .s_frame_bits  (s_frame_bits),
      .s_frame_launch(s_frame_launch),
      .s_frame_mod   (s_frame_mod),
      .s_frame_log2f (s_frame_log2f),
      .cmp_load      (ctrl_cmp_load),
      .cmp_value     (cmp_value),
      .cmp_clear     (ctrl_cmp_clear),
      .cmp_fire      (cmp_fire),
      .cmp_late      (cmp_late),
      .tick          (tick),
      .at_boundary   (at_boundary),
      .start         (start),
      .load          (load),
      .load_idle     (load_idle),
      .load_close    (load_close),
      .load_bits     (load_bits),
      .load_mod      (load_mod),
      .load_log2f    (load_log2f),
      .stream_mod    (stream_mod),
      .stream_log2f  (stream_log2f),
      .active        (ctrl_active),
      .holding       (ctrl_holding),
      .ev_sent       (ctrl_sent),
      .ev_refused    (ctrl_refused)
  );

  assign s_frame_ready = !local_rst && ctrl_frame_ready;
  assign cmp_load = !local_rst && ctrl_cmp_load;
  assign cmp_clear = local_rst || ctrl_cmp_clear;
  assign streaming = !local_rst && ctrl_active;

  // A frame armed when the enable falls with no stream on the air is
  // discarded with the control in reset. We count it in the first disabled
  // cycle, while the hold is still intact. With a stream on the air the
  // control stays out of reset and counts its own discards.
  reg enable_reg;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= enable;
    end
  end

  wire disable_dropped = !rst && enable_reg && !enable && ctrl_holding;

  // Launch event
  // The launch decision follows the strobe combinationally, so we register
  // the event to keep the strobe input out of the counter's increment path.
  reg ev_sent_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_sent_reg <= 1'b0;
    end else begin
      ev_sent_reg <= !local_rst && ctrl_sent;
    end
  end

  assign ev_sent = ev_sent_reg && !local_rst;
  assign ev_refused = local_rst ? disable_dropped : ctrl_refused;

  // Sample window: cycle 0 follows the strobe
  reg [3:0] window_cycle_reg;

  always @(posedge clk) begin
    if (local_rst) begin
      window_cycle_reg <= 4'd15;
    end else if (strobe) begin
      window_cycle_reg <= 4'd0;
    end else if (window_cycle_reg != 4'd15) begin
      window_cycle_reg <= window_cycle_reg + 4'd1;
    end
  end

  // Phase within the symbol, in strobes (0 to 4F - 1)
  reg  [        5:0] phase_reg;
  wire [LOG2F_W-1:0] next_log2f = start ? load_log2f : stream_log2f;
  wire [        5:0] symbol_mask = (6'd4 << next_log2f) - 6'd1;
  wire [        5:0] rate_mask = (6'd1 << stream_log2f) - 6'd1;
  wire [        5:0] stream_mask = (6'd4 << stream_log2f) - 6'd1;
  wire [        5:0] phase_continued = (phase_reg + 6'd1) & stream_mask;
  wire [        5:0] phase_next = start ? symbol_mask : phase_continued;

  always @(posedge clk) begin
    if (local_rst) begin
      phase_reg <= 6'd0;
    end else if (strobe) begin
      phase_reg <= phase_next;
    end
  end

  assign tick = strobe && (phase_next == symbol_mask);

  // Symbols
  wire [1:0] symbol_i;
  wire [1:0] symbol_q;

  cvt_mod_symbols u_symbols (
      .clk        (clk),
      .rst        (local_rst),
      .tick       (tick),
      .load       (load),
      .load_idle  (load_idle),
      .load_close (load_close),
      .load_bits  (load_bits),
      .load_mod   (load_mod),
      .symbol_i   (symbol_i),
      .symbol_q   (symbol_q),
      .at_boundary(at_boundary)
  );

  // Shaping: a new sample is worked out in the window before each F-th strobe
  wire        [         5:0] phase_after = phase_reg + 6'd1;
  wire                       shape_compute = ((phase_reg & rate_mask) == rate_mask);
  wire        [         5:0] phase_scaled = phase_after >> stream_log2f;
  wire        [         1:0] shape_phase = phase_scaled[1:0];

  // The phase wraps at 4F, so only the sample within the symbol matters
  // verilator lint_off UNUSEDSIGNAL
  wire                       unused_phase = ^phase_scaled[5:2];
  // verilator lint_on UNUSEDSIGNAL
  wire signed [SAMPLE_W-1:0] shape_i;
  wire signed [SAMPLE_W-1:0] shape_q;

  cvt_mod_shape u_shape (
      .clk         (clk),
      .rst         (local_rst),
      .clear       (start),
      .tick        (tick),
      .symbol_i    (symbol_i),
      .symbol_q    (symbol_q),
      .compute     (shape_compute),
      .phase       (shape_phase),
      .window_cycle(window_cycle_reg),
      .m_i         (shape_i),
      .m_q         (shape_q)
  );

  // Offset quadrature: the Q rail runs two shaping samples (half a symbol) late
  reg signed [SAMPLE_W-1:0] offset_first_reg;
  reg signed [SAMPLE_W-1:0] offset_second_reg;
  wire shape_due = strobe && ((phase_next & rate_mask) == 6'd0);

  always @(posedge clk) begin
    if (local_rst || start) begin
      offset_first_reg  <= {SAMPLE_W{1'b0}};
      offset_second_reg <= {SAMPLE_W{1'b0}};
    end else if (shape_due) begin
      offset_first_reg  <= shape_q;
      offset_second_reg <= offset_first_reg;
    end
  end

  // The rail is read only on strobes, at least 15 cycles after a start sets
  // the mode, so its select can come from a registered copy of the mode.
  reg offset_rail_reg;

  always @(posedge clk) begin
    offset_rail_reg <= (stream_mod == `CVT_MOD_OQPSK);
  end

  wire signed [SAMPLE_W-1:0] rail_q = offset_rail_reg ? offset_second_reg : shape_q;

  // Halfband interpolation, one shared multiplier per rail. The stages see the
  // running stream's phase even on a start strobe, so the last sample of a
  // stream that a new one cuts short still leaves whole; the clear then
  // empties them.
  wire signed [SAMPLE_W-1:0] interp_i;
  wire signed [SAMPLE_W-1:0] interp_q;

  cvt_hb_interp u_interp_i (
      .clk         (clk),
      .rst         (local_rst),
      .clear       (start),
      .strobe      (strobe),
      .log2f       (stream_log2f),
      .phase_next  (phase_continued[3:0]),
      .phase_now   (phase_reg[3:0]),
      .window_cycle(window_cycle_reg),
      .s_sample    (shape_i),
      .m_sample    (interp_i)
  );

  cvt_hb_interp u_interp_q (
      .clk         (clk),
      .rst         (local_rst),
      .clear       (start),
      .strobe      (strobe),
      .log2f       (stream_log2f),
      .phase_next  (phase_continued[3:0]),
      .phase_now   (phase_reg[3:0]),
      .window_cycle(window_cycle_reg),
      .s_sample    (rail_q),
      .m_sample    (interp_q)
  );

  // DAC: drop four bits with rounding, saturate to 12 bits
  // Only the top can clip, from 0x7ff8 up, and that test reads the sample
  // itself, so no compare waits for the rounding add.
  function automatic [DAC_W-1:0] dac_code;
    input signed [SAMPLE_W-1:0] value;
    begin
      if (!value[SAMPLE_W-1] && (&value[SAMPLE_W-2:3])) begin
        dac_code = 12'h7ff;
      end else begin
        dac_code = value[SAMPLE_W-1:4] + {{(DAC_W - 1) {1'b0}}, value[3]};
      end
    end
  endfunction

  reg [DAC_W-1:0] dac_i_reg;
  reg [DAC_W-1:0] dac_q_reg;

  always @(posedge clk) begin
    if (local_rst) begin
      dac_i_reg <= {DAC_W{1'b0}};
      dac_q_reg <= {DAC_W{1'b0}};
    end else if (strobe) begin
      dac_i_reg <= dac_code(interp_i);
      dac_q_reg <= dac_code(interp_q);
    end
  end

  assign dac_i = dac_i_reg;
  assign dac_q = dac_q_reg;

endmodule
