// Modulator testbench
`include "cvt_defs.vh"

module tb_mod;

  localparam int CYCLES_PER_SAMPLE = 15;
  localparam int MAX_SAMPLES = 1 << 19;
  localparam int PULSE_MAX = 1024;
  localparam real AMPLITUDE = 1400.0;
  localparam int TOLERANCE = 2;
  localparam longint WATCHDOG_CYCLES = 64'd60_000_000;

  // Clock, reset, strobe
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic enable = 1'b0;
  logic strobe = 1'b0;
  always #1 clk = ~clk;

  int gap_jitter = 0;
  int strobe_count = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (strobe_count == 0) begin
      strobe <= 1'b1;
      strobe_count <= CYCLES_PER_SAMPLE - 1 + ((gap_jitter != 0) ? $urandom_range(
          gap_jitter, 0
      ) : 0);
    end else begin
      strobe <= 1'b0;
      strobe_count <= strobe_count - 1;
    end
  end

  // Time base model: count, set, compare channel with its fixed latency
  logic [`CVT_TIME_W-1:0] time_now = '0;
  longint sample_index = 0;
  logic set_pending = 1'b0;
  logic [`CVT_TIME_W-1:0] set_value = '0;
  logic time_set_event = 1'b0;

  logic cmp_load;
  logic [`CVT_TIME_W-1:0] cmp_value;
  logic cmp_clear;
  logic armed = 1'b0;
  logic [`CVT_TIME_W-1:0] armed_value = '0;
  logic [`CVT_CMP_LATENCY-1:0] fire_pipe = '0;
  logic [`CVT_CMP_LATENCY-1:0] late_pipe = '0;
  wire model_fire = fire_pipe[`CVT_CMP_LATENCY-1];
  wire model_late = late_pipe[`CVT_CMP_LATENCY-1];

  // A strobe evaluates the armed value against the new count, a load in the
  // strobe cycle included. A time set disarms without a verdict, and a load or
  // clear in the two cycles after the strobe cancels the verdict.
  always @(posedge clk) begin
    logic [`CVT_TIME_W-1:0] count_next;
    logic [`CVT_TIME_W-1:0] value_now;
    logic armed_now;
    logic fire_now;
    logic late_now;
    logic cancel;
    fire_now = 1'b0;
    late_now = 1'b0;
    cancel   = cmp_load || cmp_clear;
    time_set_event <= 1'b0;
    if (rst) begin
      time_now <= '0;
      sample_index <= 0;
      armed <= 1'b0;
      set_pending <= 1'b0;
    end else begin
      armed_now = cmp_load ? 1'b1 : (armed && !cmp_clear);
      value_now = cmp_load ? cmp_value : armed_value;
      if (cmp_load) armed_value <= cmp_value;
      armed <= armed_now;
      if (strobe) begin
        count_next = set_pending ? set_value : time_now + 1;
        time_now <= count_next;
        sample_index <= sample_index + 1;
        set_pending <= 1'b0;
        time_set_event <= set_pending;
        if (set_pending) begin
          armed <= 1'b0;
        end else if (armed_now && !cmp_clear) begin
          if (value_now == count_next) fire_now = 1'b1;
          else if ($signed(value_now - count_next) < 0) late_now = 1'b1;
          if (fire_now || late_now) armed <= 1'b0;
        end
      end
    end
    fire_pipe <= {fire_pipe[`CVT_CMP_LATENCY-2:0] & {(`CVT_CMP_LATENCY - 1) {!cancel}}, fire_now};
    late_pipe <= {late_pipe[`CVT_CMP_LATENCY-2:0] & {(`CVT_CMP_LATENCY - 1) {!cancel}}, late_now};
  end

  // With CVT_TB_TBASE the modulator talks to the project's time base, and the
  // model above runs beside it as the reference for the count
  wire cmp_fire;
  wire cmp_late;
  wire cmp_armed;
  wire dut_time_set_event;
  wire dut_time_set_pending;
  wire [`CVT_TIME_W-1:0] dut_time_now;

`ifdef CVT_TB_TBASE
  logic set_pending_last = 1'b0;
  always @(posedge clk) set_pending_last <= set_pending;

  cvt_tbase #(
      .NUM_PORTS(1)
  ) u_tbase (
      .clk         (clk),
      .rst         (rst),
      .strobe      (strobe),
      .pps_async   (1'b0),
      .set_value   (set_value),
      .set_request (set_pending && !set_pending_last),
      .time_now    (dut_time_now),
      .set_pending (dut_time_set_pending),
      .set_event   (dut_time_set_event),
      .pps_time    (),
      .pps_event   (),
      .strobe_error(),
      .cmp_load    (cmp_load),
      .cmp_value   (cmp_value),
      .cmp_clear   (cmp_clear),
      .cmp_armed   (cmp_armed),
      .cmp_fire    (cmp_fire),
      .cmp_late    (cmp_late)
  );

  always @(negedge clk) begin
    if (!rst && (dut_time_now != time_now))
      $error("time base count %0d, model %0d", dut_time_now, time_now);
    if (!rst && (dut_time_set_event != time_set_event))
      $error("time base set event differs from the model");
    // the model's request reaches the time base a cycle later, so only the
    // strobe cycles, where the set is applied, must agree
    if (!rst && strobe && (dut_time_set_pending != set_pending))
      $error("time base pending set on a strobe differs from the model");
    if (!rst && ((cmp_fire != model_fire) || (cmp_late != model_late))) begin
      $error("time base compare (fire %0b late %0b) differs from the model (%0b %0b)", cmp_fire,
             cmp_late, model_fire, model_late);
    end
  end
`else
  assign cmp_fire = model_fire;
  assign cmp_late = model_late;
  assign cmp_armed = armed;
  assign dut_time_set_event = time_set_event;
  assign dut_time_set_pending = set_pending;
  assign dut_time_now = time_now;
`endif

  // Frame source: a launch queue head
  typedef struct {
    logic [`CVT_FRAME_BITS-1:0] bits;
    logic [`CVT_TIME_W-1:0] launch;
    logic [`CVT_MOD_W-1:0] modulation;
    logic [`CVT_LOG2F_W-1:0] log2f;
  } frame_t;

  frame_t source[$];
  logic s_frame_ready;
  logic s_frame_valid = 1'b0;
  frame_t head = '{default: '0};

  int sent_count = 0;
  int refused_count = 0;
  int popped_count = 0;
  longint last_pop_cycle = -1;
  int clear_count = 0;
  logic ev_sent;
  logic ev_refused;
  logic streaming;
  logic [`CVT_DAC_W-1:0] dac_i;
  logic [`CVT_DAC_W-1:0] dac_q;

  always @(posedge clk) begin
    if (!rst) begin
      if (s_frame_ready && !s_frame_valid) begin
        $error("s_frame_ready without a frame at the head");
      end
      if (s_frame_ready && s_frame_valid) begin
        void'(source.pop_front());
        popped_count++;
        last_pop_cycle = cycle;
      end
      if (ev_sent) sent_count++;
      if (ev_refused) refused_count++;
      if (cmp_clear && enable) clear_count++;
    end else begin
      if (s_frame_ready || ev_sent || ev_refused || cmp_load) $error("modulator active in reset");
    end
    s_frame_valid <= (source.size() != 0);
    head <= (source.size() != 0) ? source[0] : '{default: '0};
  end

  cvt_mod u_dut (
      .clk           (clk),
      .rst           (rst),
      .enable        (enable),
      .strobe        (strobe),
      .time_now      (dut_time_now),
      .set_pending   (dut_time_set_pending),
      .time_set_event(dut_time_set_event),
      .s_frame_valid (s_frame_valid),
      .s_frame_ready (s_frame_ready),
      .s_frame_bits  (head.bits),
      .s_frame_launch(head.launch),
      .s_frame_mod   (head.modulation),
      .s_frame_log2f (head.log2f),
      .cmp_load      (cmp_load),
      .cmp_value     (cmp_value),
      .cmp_clear     (cmp_clear),
      .cmp_armed     (cmp_armed),
      .cmp_fire      (cmp_fire),
      .cmp_late      (cmp_late),
      .dac_i         (dac_i),
      .dac_q         (dac_q),
      .streaming     (streaming),
      .ev_sent       (ev_sent),
      .ev_refused    (ev_refused)
  );

  // DAC capture: sample n is what the DAC shows after the edge of strobe n
  shortint captured_i        [MAX_SAMPLES];
  shortint captured_q        [MAX_SAMPLES];
  bit      captured_streaming[MAX_SAMPLES];

  always @(negedge clk) begin
    if (!rst && (sample_index < MAX_SAMPLES)) begin
      captured_i[sample_index] = shortint'($signed(dac_i));
      captured_q[sample_index] = shortint'($signed(dac_q));
      captured_streaming[sample_index] = streaming;
    end
  end

  // Checks
  longint window_start = 0;
  int checks = 0;
  int errors = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("%s", what);
    end
  endtask

  // Reference pulse: ideal root-raised cosine at four samples per symbol
  // followed by the halfband stages of the design description, in floating point
  real pulse[5][PULSE_MAX];
  int pulse_length[5];
  int pulse_centre[5];

  function automatic real rrc_ideal(input real t);
    real beta;
    real pi;
    beta = 0.35;
    pi   = 3.14159265358979323846;
    if (t == 0.0) return 1.0 - beta + 4.0 * beta / pi;
    if ((4.0 * beta * t == 1.0) || (4.0 * beta * t == -1.0)) begin
      return beta / $sqrt(2.0) *
          ((1.0 + 2.0 / pi) * $sin(pi / (4.0 * beta)) + (1.0 - 2.0 / pi) * $cos(pi / (4.0 * beta)));
    end
    return ($sin(
        pi * t * (1.0 - beta)
    ) + 4.0 * beta * t * $cos(
        pi * t * (1.0 + beta)
    )) / (pi * t * (1.0 - (4.0 * beta * t) ** 2));
  endfunction

  task automatic build_pulses();
    real halfband[11];
    real work[PULSE_MAX];
    real next[PULSE_MAX];
    real peak;
    int length;
    int centre;
    halfband = '{33.0, 0.0, -224.0, 0.0, 1215.0, 2048.0, 1215.0, 0.0, -224.0, 0.0, 33.0};
    peak = rrc_ideal(0.0);
    for (int n = 0; n < 33; n++) work[n] = rrc_ideal((n - 16) / 4.0) / peak;
    length = 33;
    centre = 16;
    for (int stage = 0; stage <= 4; stage++) begin
      for (int n = 0; n < length; n++) pulse[stage][n] = work[n];
      pulse_length[stage] = length;
      pulse_centre[stage] = centre;
      if (stage == 4) break;
      for (int n = 0; n < 2 * length + 10; n++) begin
        next[n] = 0.0;
        for (int t = 0; t < 11; t++) begin
          if (((n - t) >= 0) && ((n - t) % 2 == 0) && ((n - t) / 2 < length)) begin
            next[n] += halfband[t] / 2048.0 * work[(n-t)/2];
          end
        end
      end
      length = 2 * length + 10;
      centre = 2 * centre + 5;
      for (int n = 0; n < length; n++) work[n] = next[n];
    end
  endtask

  // Expected waveform, built from the frames the specification says go out
  real expected_i[MAX_SAMPLES];
  real expected_q[MAX_SAMPLES];

  task automatic clear_expected(input longint from, input longint to);
    for (longint n = from; n < to; n++) begin
      expected_i[n] = 0.0;
      expected_q[n] = 0.0;
    end
  endtask

  // A stream cut short by the start of the next one shows nothing after the
  // sample of the start strobe
  longint pulse_limit = MAX_SAMPLES;

  task automatic add_pulse(input longint peak_sample, input int log2f, input int sign,
                           input bit rail_q);
    longint n;
    for (int m = 0; m < pulse_length[log2f]; m++) begin
      n = peak_sample + m - pulse_centre[log2f];
      if ((n >= 0) && (n < MAX_SAMPLES) && (n <= pulse_limit)) begin
        if (rail_q) expected_q[n] += sign * AMPLITUDE * pulse[log2f][m];
        else expected_i[n] += sign * AMPLITUDE * pulse[log2f][m];
      end
    end
  endtask

  localparam logic [12:0] BARKER = `CVT_BARKER;

  // One frame as the specification maps it, reference point at peak_sample
  task automatic add_frame(input longint peak_sample, input int modulation, input int log2f,
                           input bit idle, input logic [`CVT_FRAME_BITS-1:0] bits);
    int factor;
    int spacing;
    int symbol_i;
    int symbol_q;
    int header_sign;
    bit whitening[256];
    bit whitened[256];
    factor  = 1 << log2f;
    spacing = 4 * factor;
    for (int k = 0; k < 256; k++) begin
      whitening[k] = (k < 9) ? 1'b1 : (whitening[k-4] ^ whitening[k-9]);
      whitened[k]  = (idle ? 1'b0 : bits[k]) ^ whitening[k];
    end
    for (int k = 0; k < 13; k++) begin
      header_sign = BARKER[12-k] ? 1 : -1;
      if (idle && (k % 2 == 1)) header_sign = -header_sign;
      add_pulse(peak_sample + k * spacing, log2f, header_sign, 1'b0);
      if (modulation != `CVT_MOD_BPSK) begin
        add_pulse(peak_sample + k * spacing + ((modulation == `CVT_MOD_OQPSK) ? 2 * factor : 0),
                  log2f, header_sign, 1'b1);
      end
    end
    if (modulation == `CVT_MOD_BPSK) begin
      for (int m = 0; m < 256; m++) begin
        add_pulse(peak_sample + (13 + m) * spacing, log2f, whitened[m] ? -1 : 1, 1'b0);
      end
    end else begin
      for (int m = 0; m < 128; m++) begin
        symbol_i = whitened[2*m] ? -1 : 1;
        symbol_q = whitened[2*m+1] ? -1 : 1;
        add_pulse(peak_sample + (13 + m) * spacing, log2f, symbol_i, 1'b0);
        add_pulse(
            peak_sample + (13 + m) * spacing + ((modulation == `CVT_MOD_OQPSK) ? 2 * factor : 0),
            log2f, symbol_q, 1'b1);
      end
    end
  endtask

  function automatic longint slot_samples(input int modulation, input int log2f);
    return ((modulation == `CVT_MOD_BPSK) ? 1076 : 564) << log2f;
  endfunction

  function automatic longint lead_samples(input int log2f);
    return (22 << log2f) - 4;
  endfunction

  function automatic longint flush_samples(input int modulation, input int log2f);
    return ((modulation == `CVT_MOD_OQPSK) ? (71 << log2f) : (69 << log2f)) - 5;
  endfunction

  // Closing header: the idle header alone, reference point at the end of the
  // last frame
  task automatic add_closing(input longint peak_sample, input int modulation, input int log2f);
    int factor;
    int header_sign;
    factor = 1 << log2f;
    for (int k = 0; k < 13; k++) begin
      header_sign = BARKER[12-k] ? 1 : -1;
      if (k % 2 == 1) header_sign = -header_sign;
      add_pulse(peak_sample + k * 4 * factor, log2f, header_sign, 1'b0);
      if (modulation != `CVT_MOD_BPSK) begin
        add_pulse(peak_sample + k * 4 * factor + ((modulation == `CVT_MOD_OQPSK) ? 2 * factor : 0),
                  log2f, header_sign, 1'b1);
      end
    end
  endtask

  // After a stream that ended at E the DAC is exactly zero and the port
  // quiet from E + FLUSH + 1, and the stream flag is still set at E + FLUSH
  task automatic check_stream_end(input longint stream_end, input int modulation, input int log2f,
                                  input string label);
    longint last;
    int nonzero;
    last = stream_end + flush_samples(modulation, log2f);
    nonzero = 0;
    for (longint n = last + 1; n < last + 200; n++) begin
      if (captured_i[n] != 0 || captured_q[n] != 0) nonzero++;
    end
    check(nonzero == 0, $sformatf(
          "%s: %0d nonzero DAC samples after E + FLUSH = %0d", label, nonzero, last));
    check(captured_streaming[last] && !captured_streaming[last+1], $sformatf(
          "%s: stream flag %0b at E + FLUSH and %0b after it",
          label,
          captured_streaming[last],
          captured_streaming[last+1]
          ));
  endtask

  // Compare the captured DAC samples with the expected waveform
  task automatic compare_window(input longint from, input longint to, input string label);
    int bad;
    int expected_code;
    bad = 0;
    if (from < window_start) from = window_start;
    for (longint n = from; n < to; n++) begin
      expected_code = $rtoi((expected_i[n] >= 0.0) ? expected_i[n] + 0.5 : expected_i[n] - 0.5);
      if ((captured_i[n] - expected_code > TOLERANCE) || (expected_code - captured_i[n] > TOLERANCE)) begin
        bad++;
        if (bad <= 5)
          $display(
              "  %s: I sample %0d is %0d, expected %0d", label, n, captured_i[n], expected_code
          );
      end
      expected_code = $rtoi((expected_q[n] >= 0.0) ? expected_q[n] + 0.5 : expected_q[n] - 0.5);
      if ((captured_q[n] - expected_code > TOLERANCE) || (expected_code - captured_q[n] > TOLERANCE)) begin
        bad++;
        if (bad <= 5)
          $display(
              "  %s: Q sample %0d is %0d, expected %0d", label, n, captured_q[n], expected_code
          );
      end
    end
    check(bad == 0, $sformatf(
          "%s: %0d DAC samples off the expected waveform in [%0d, %0d)", label, bad, from, to));
  endtask

  // Reference point: the lag at which the captured I rail best fits the
  // expected waveform over the header must be zero
  task automatic check_reference(input longint launch_sample, input int modulation, input int log2f,
                                 input bit idle, input string label);
    real score;
    real best_score;
    real difference;
    int best;
    int factor;
    longint from;
    longint to;
    factor = 1 << log2f;
    from = launch_sample - pulse_centre[log2f];
    to = launch_sample + 13 * 4 * factor + pulse_centre[log2f];
    best = 1 << 30;
    best_score = 1.0e30;
    for (int lag = -8 * factor; lag <= 8 * factor; lag++) begin
      score = 0.0;
      for (longint n = from; n < to; n++) begin
        difference = captured_i[n+lag] - expected_i[n];
        score += difference * difference;
      end
      if (score < best_score) begin
        best_score = score;
        best = lag;
      end
    end
    check(best == 0, $sformatf(
          "%s: header reference point at DAC sample %0d, programmed %0d (MOD=%0d, idle %0b)",
          label,
          launch_sample + best,
          launch_sample,
          modulation,
          idle
          ));
  endtask

  // Helpers for the scenarios
  function automatic logic [`CVT_FRAME_BITS-1:0] random_bits();
    logic [`CVT_FRAME_BITS-1:0] value;
    for (int w = 0; w < 8; w++) value[w*32+:32] = $urandom;
    value[255] = 1'b0;
    return value;
  endfunction

  task automatic push_frame(input longint launch, input int modulation, input int log2f,
                            input logic [`CVT_FRAME_BITS-1:0] bits);
    frame_t frame;
    frame.bits = bits;
    frame.launch = launch;
    frame.modulation = modulation[`CVT_MOD_W-1:0];
    frame.log2f = log2f[`CVT_LOG2F_W-1:0];
    source.push_back(frame);
  endtask

  task automatic wait_samples(input longint count);
    repeat (count) @(posedge clk iff strobe);
  endtask

  task automatic wait_until_sample(input longint target);
    while (sample_index < target) @(posedge clk);
  endtask

  // Time base count of sample index n, as long as no set has happened since
  function automatic longint time_of(input longint n);
    return n + longint'(time_now) - sample_index;
  endfunction

  task automatic restart(input string label);
    @(posedge clk);
    enable <= 1'b0;
    source.delete();
    repeat (3 * CYCLES_PER_SAMPLE) @(posedge clk);
    while (streaming) @(posedge clk);
    check(dac_i == '0 && dac_q == '0 && !streaming, $sformatf(
          "%s: transmit half not quiet while disabled", label));
    enable <= 1'b1;
    window_start = sample_index + 1;
    sent_count = 0;
    refused_count = 0;
    popped_count = 0;
    clear_count = 0;
  endtask

  // Launch, back to back, idle slots and the idle header for one mode
  task automatic scenario_launch(input int modulation, input int log2f);
    longint base;
    longint slot;
    longint first;
    longint stop;
    logic [`CVT_FRAME_BITS-1:0] bits[3];
    string label;
    label = $sformatf("launch MOD=%0d LOG2F=%0d", modulation, log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f) + $urandom_range(7, 0);
    for (int k = 0; k < 3; k++) bits[k] = random_bits();
    // frames in slots 0, 1 and 4; slots 2 and 3 carry idle frames
    push_frame(time_of(base), modulation, log2f, bits[0]);
    push_frame(time_of(base + slot), modulation, log2f, bits[1]);
    push_frame(time_of(base + 4 * slot), modulation, log2f, bits[2]);
    first = base - pulse_centre[log2f] - 8;
    stop  = base + 6 * slot - lead_samples(log2f);
    clear_expected(first - 64, base + 8 * slot);
    add_frame(base, modulation, log2f, 1'b0, bits[0]);
    add_frame(base + slot, modulation, log2f, 1'b0, bits[1]);
    add_frame(base + 2 * slot, modulation, log2f, 1'b1, '0);
    add_frame(base + 3 * slot, modulation, log2f, 1'b1, '0);
    add_frame(base + 4 * slot, modulation, log2f, 1'b0, bits[2]);
    add_frame(base + 5 * slot, modulation, log2f, 1'b1, '0);
    add_closing(base + 6 * slot, modulation, log2f);
    wait_until_sample(stop);
    // disable in mid-frame: the idle frame on the air ends whole, and the
    // closing header and the tail follow it
    @(posedge clk);
    enable <= 1'b0;
    wait_until_sample(base + 6 * slot + flush_samples(modulation, log2f) + 250);
    if ($test$plusargs("debug")) begin
      for (longint n = first - 4; n < first + 120; n++)
      $display(
          "%0d: %0d %0d | %0.1f %0.1f",
          n - base,
          captured_i[n],
          captured_q[n],
          expected_i[n],
          expected_q[n]
      );
    end
    compare_window(first - 64, base + 6 * slot + flush_samples(modulation, log2f) + 200, label);
    check_stream_end(base + 6 * slot, modulation, log2f, label);
    check_reference(base, modulation, log2f, 1'b0, label);
    check_reference(base + slot, modulation, log2f, 1'b0, {label, " back to back"});
    check_reference(base + 2 * slot, modulation, log2f, 1'b1, {label, " idle"});
    check_reference(base + 4 * slot, modulation, log2f, 1'b0, {label, " after idle"});
    check_reference(base + 6 * slot, modulation, log2f, 1'b1, {label, " closing header"});
    check(sent_count == 3, $sformatf("%s: %0d frames sent, expected 3", label, sent_count));
    check(refused_count == 0, $sformatf("%s: %0d frames refused, expected 0", label, refused_count
          ));
    check(popped_count == 3, $sformatf("%s: %0d frames taken, expected 3", label, popped_count));
    check(captured_streaming[stop-1] == 1'b1, $sformatf("%s: not streaming mid-stream", label));
  endtask

  // Off the grid, behind the grid, then frames on the grid
  task automatic scenario_refuse(input int modulation, input int log2f);
    longint base;
    longint slot;
    longint stop;
    logic [`CVT_FRAME_BITS-1:0] bits[3];
    string label;
    label = $sformatf("refuse MOD=%0d LOG2F=%0d", modulation, log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f);
    for (int k = 0; k < 3; k++) bits[k] = random_bits();
    push_frame(time_of(base), modulation, log2f, bits[0]);
    // one sample off the grid, then behind it: both refused at the head
    push_frame(time_of(base + slot + 1), modulation, log2f, random_bits());
    push_frame(time_of(base), modulation, log2f, random_bits());
    push_frame(time_of(base + slot), modulation, log2f, bits[1]);
    push_frame(time_of(base + 3 * slot), modulation, log2f, bits[2]);
    stop = base + 4 * slot + slot / 2;
    clear_expected(base - 2048, base + 6 * slot);
    add_frame(base, modulation, log2f, 1'b0, bits[0]);
    add_frame(base + slot, modulation, log2f, 1'b0, bits[1]);
    add_frame(base + 2 * slot, modulation, log2f, 1'b1, '0);
    add_frame(base + 3 * slot, modulation, log2f, 1'b0, bits[2]);
    add_frame(base + 4 * slot, modulation, log2f, 1'b1, '0);
    wait_until_sample(stop);
    compare_window(base - pulse_centre[log2f] - 64, stop, label);
    check(sent_count == 3, $sformatf("%s: %0d frames sent, expected 3", label, sent_count));
    check(refused_count == 2, $sformatf("%s: %0d frames refused, expected 2", label, refused_count
          ));
    check(source.size() == 0, $sformatf("%s: %0d frames left at the head", label, source.size()));
  endtask

  // An off-grid frame ahead of G is refused at the head, so the frame behind
  // it still takes the next slot: once one sample past the next slot, once a
  // quarter symbol past a slot further ahead
  task automatic scenario_off_grid(input int modulation, input int log2f);
    longint base;
    longint slot;
    longint stop;
    logic [`CVT_FRAME_BITS-1:0] bits[6];
    string label;
    label = $sformatf("off grid MOD=%0d LOG2F=%0d", modulation, log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f);
    for (int k = 0; k < 6; k++) bits[k] = random_bits();
    push_frame(time_of(base), modulation, log2f, bits[0]);
    push_frame(time_of(base + slot), modulation, log2f, bits[1]);
    push_frame(time_of(base + 3 * slot), modulation, log2f, bits[2]);
    push_frame(time_of(base + 4 * slot + 1), modulation, log2f, random_bits());
    push_frame(time_of(base + 4 * slot), modulation, log2f, bits[3]);
    push_frame(time_of(base + 6 * slot), modulation, log2f, bits[4]);
    push_frame(time_of(base + 9 * slot + (4 << log2f)), modulation, log2f, random_bits());
    push_frame(time_of(base + 7 * slot), modulation, log2f, bits[5]);
    stop = base + 8 * slot + slot / 2;
    clear_expected(base - 2048, base + 10 * slot);
    add_frame(base, modulation, log2f, 1'b0, bits[0]);
    add_frame(base + slot, modulation, log2f, 1'b0, bits[1]);
    add_frame(base + 2 * slot, modulation, log2f, 1'b1, '0);
    add_frame(base + 3 * slot, modulation, log2f, 1'b0, bits[2]);
    add_frame(base + 4 * slot, modulation, log2f, 1'b0, bits[3]);
    add_frame(base + 5 * slot, modulation, log2f, 1'b1, '0);
    add_frame(base + 6 * slot, modulation, log2f, 1'b0, bits[4]);
    add_frame(base + 7 * slot, modulation, log2f, 1'b0, bits[5]);
    add_frame(base + 8 * slot, modulation, log2f, 1'b1, '0);
    wait_until_sample(stop);
    compare_window(base - pulse_centre[log2f] - 64, stop, label);
    check_reference(base + 4 * slot, modulation, log2f, 1'b0, {label, " after the refusal"});
    check_reference(base + 7 * slot, modulation, log2f, 1'b0, {label, " after the far refusal"});
    check(sent_count == 6, $sformatf("%s: %0d frames sent, expected 6", label, sent_count));
    check(refused_count == 2, $sformatf("%s: %0d frames refused, expected 2", label, refused_count
          ));
    check(source.size() == 0, $sformatf("%s: %0d frames left at the head", label, source.size()));
  endtask

  // A mode change must leave room for the old flush and the new LEAD
  task automatic scenario_mode_change(input int old_mod, input int old_log2f, input int new_mod,
                                      input int new_log2f, input longint first_launch,
                                      input longint early_launch, input string label);
    longint offset;
    longint slot;
    longint limit;
    longint legal;
    longint grid;
    longint stop;
    int idle_slots;
    logic [`CVT_FRAME_BITS-1:0] bits[2];
    restart(label);
    // a negative first launch is counted from the time after the restart
    if (first_launch < 0) first_launch = longint'(time_now) - first_launch;
    offset = sample_index - longint'(time_now);
    slot = slot_samples(old_mod, old_log2f);
    bits[0] = random_bits();
    bits[1] = random_bits();
    // the earliest legal launch, straight from the rule
    limit = first_launch + slot + flush_samples(old_mod, old_log2f) + lead_samples(new_log2f);
    legal = limit + ((early_launch == 0) ? 3 * slot + 5 : 0);
    push_frame(first_launch, old_mod, old_log2f, bits[0]);
    if (early_launch != 0) begin
      push_frame(early_launch, new_mod, new_log2f, random_bits());
      push_frame(limit - 1, new_mod, new_log2f, random_bits());
    end
    push_frame(legal, new_mod, new_log2f, bits[1]);
    // idle frames of the old stream go out while another one still fits
    idle_slots = 0;
    grid = first_launch + slot;
    while (legal - lead_samples(
        new_log2f
    ) >= grid + slot + flush_samples(
        old_mod, old_log2f
    )) begin
      idle_slots++;
      grid += slot;
    end
    clear_expected(first_launch + offset - 2048, legal + offset + 2 * slot_samples(
                   new_mod, new_log2f));
    add_frame(first_launch + offset, old_mod, old_log2f, 1'b0, bits[0]);
    for (int k = 1; k <= idle_slots; k++)
      add_frame(first_launch + offset + k * slot, old_mod, old_log2f, 1'b1, '0);
    add_closing(grid + offset, old_mod, old_log2f);
    add_frame(legal + offset, new_mod, new_log2f, 1'b0, bits[1]);
    add_frame(legal + offset + slot_samples(new_mod, new_log2f), new_mod, new_log2f, 1'b1, '0);
    stop = legal + offset + slot_samples(new_mod, new_log2f) + slot_samples(new_mod, new_log2f) / 2;
    wait_until_sample(stop);
    compare_window(first_launch + offset - 1024, stop, label);
    check_reference(legal + offset, new_mod, new_log2f, 1'b0, label);
    check_reference(grid + offset, old_mod, old_log2f, 1'b1, {label, " closing header"});
    check(sent_count == 2, $sformatf("%s: %0d frames sent, expected 2", label, sent_count));
    check(refused_count == ((early_launch != 0) ? 2 : 0), $sformatf(
          "%s: %0d frames refused", label, refused_count));
  endtask

  // A frame of another mode that meets the rule against the last data frame but
  // has fallen behind by the time it reaches the head: the compare channel
  // refuses it, and the old stream goes on with its idle frames untouched
  task automatic scenario_mode_late(input int modulation, input int log2f, input int new_mod,
                                    input int new_log2f);
    longint base;
    longint slot;
    longint stop;
    logic [`CVT_FRAME_BITS-1:0] bits;
    string label;
    label = $sformatf("mode change behind the time MOD=%0d LOG2F=%0d", modulation, log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f);
    bits = random_bits();
    push_frame(time_of(base), modulation, log2f, bits);
    wait_until_sample(base + 3 * slot);
    push_frame(time_of(base + slot + flush_samples(modulation, log2f) + lead_samples(new_log2f) + 10
               ), new_mod, new_log2f, random_bits());
    stop = base + 5 * slot;
    clear_expected(window_start, stop + slot);
    add_frame(base, modulation, log2f, 1'b0, bits);
    for (int k = 1; k <= 5; k++) add_frame(base + k * slot, modulation, log2f, 1'b1, '0);
    wait_until_sample(stop);
    compare_window(window_start, stop, label);
    check(sent_count == 1, $sformatf("%s: %0d frames sent, expected 1", label, sent_count));
    check(refused_count == 1, $sformatf("%s: %0d frames refused, expected 1", label, refused_count
          ));
    check(captured_streaming[stop-1], $sformatf("%s: the old stream stopped", label));
  endtask

  // Time set: an armed frame is refused, a frame being sent finishes
  task automatic scenario_time_set(input int modulation, input int log2f);
    longint base;
    longint slot;
    longint stop;
    longint mark;
    logic [`CVT_FRAME_BITS-1:0] bits;
    string label;
    label = $sformatf("time set MOD=%0d LOG2F=%0d", modulation, log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    // armed frame refused
    push_frame(time_of(sample_index + 5000), modulation, log2f, random_bits());
    wait_samples(20);
    check(cmp_armed && source.size() == 0, $sformatf("%s: frame not armed", label));
    @(posedge clk);
    set_value   <= time_now + 64'd1_000_000;
    set_pending <= 1'b1;
    wait_samples(3);
    check(refused_count == 1 && clear_count == 1 && !cmp_armed, $sformatf(
          "%s: armed frame not refused and cleared", label));
    // a frame being sent finishes; the one committed behind it is refused
    base = sample_index + 40 + lead_samples(log2f);
    bits = random_bits();
    push_frame(time_of(base), modulation, log2f, bits);
    push_frame(time_of(base + slot), modulation, log2f, random_bits());
    clear_expected(base - 2048, base + 3 * slot);
    add_frame(base, modulation, log2f, 1'b0, bits);
    add_closing(base + slot, modulation, log2f);
    mark = base + slot / 2;
    wait_until_sample(mark);
    @(posedge clk);
    set_value   <= time_now - 64'd777;
    set_pending <= 1'b1;
    stop = base + 2 * slot;
    wait_until_sample(stop);
    compare_window(base - pulse_centre[log2f] - 64, stop, label);
    check(sent_count == 1, $sformatf("%s: %0d frames sent, expected 1", label, sent_count));
    check(refused_count == 2, $sformatf("%s: %0d frames refused, expected 2", label, refused_count
          ));
    check(captured_streaming[base+slot-lead_samples(log2f)-4] == 1'b1, $sformatf(
          "%s: stream ended early", label));
    check_stream_end(base + slot, modulation, log2f, label);
    check_reference(base + slot, modulation, log2f, 1'b1, {label, " closing header"});
    // the port starts a new stream on the new time
    base = sample_index + 40 + lead_samples(log2f);
    bits = random_bits();
    push_frame(time_of(base), modulation, log2f, bits);
    clear_expected(base - 2048, base + 2 * slot);
    add_frame(base, modulation, log2f, 1'b0, bits);
    add_frame(base + slot, modulation, log2f, 1'b1, '0);
    stop = base + slot + slot / 2;
    wait_until_sample(stop);
    compare_window(base - pulse_centre[log2f] - 64, stop, {label, " new stream"});
    check(sent_count == 2, $sformatf("%s: new stream not started", label));
  endtask

  // A set strobe that is the start strobe of slot G refuses the frame of
  // slot G and the closing header goes out at G; a set one strobe later
  // leaves that frame whole and the closing header follows it
  task automatic scenario_time_set_boundary(input int modulation, input int log2f, input int after
                                            );
    longint base;
    longint slot;
    longint stream_end;
    longint set_sample;
    logic [`CVT_FRAME_BITS-1:0] bits[2];
    string label;
    label = $sformatf("time set %0d strobes after the start strobe MOD=%0d LOG2F=%0d", after,
                      modulation, log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f);
    bits[0] = random_bits();
    bits[1] = random_bits();
    push_frame(time_of(base), modulation, log2f, bits[0]);
    push_frame(time_of(base + slot), modulation, log2f, bits[1]);
    stream_end = base + slot + ((after != 0) ? slot : 0);
    clear_expected(base - 2048, base + 4 * slot);
    add_frame(base, modulation, log2f, 1'b0, bits[0]);
    if (after != 0) add_frame(base + slot, modulation, log2f, 1'b0, bits[1]);
    add_closing(stream_end, modulation, log2f);
    set_sample = base + slot - lead_samples(log2f) + 1 + after;
    wait_until_sample(set_sample - 1);
    @(negedge clk);
    set_value   = time_now + 64'd40_000;
    set_pending = 1'b1;
    wait_until_sample(stream_end + flush_samples(modulation, log2f) + 300);
    compare_window(base - 2048, stream_end + flush_samples(modulation, log2f) + 250, label);
    check_stream_end(stream_end, modulation, log2f, label);
    check_reference(stream_end, modulation, log2f, 1'b1, {label, " closing header"});
    check(sent_count == ((after != 0) ? 2 : 1) && refused_count == ((after != 0) ? 0 : 1),
          $sformatf("%s: %0d sent and %0d refused", label, sent_count, refused_count));
  endtask

  // A frame of another mode that reaches the head while an idle frame that
  // fails the room test is on the air: the closing header follows the idle
  // frame and the new stream's start cuts it
  task automatic scenario_mode_cut(input int modulation, input int log2f, input int new_mod,
                                   input int new_log2f, input int into_header);
    longint base;
    longint slot;
    longint launch;
    longint cut;
    longint stop;
    logic [`CVT_FRAME_BITS-1:0] bits[2];
    string label;
    label = $sformatf("mode change cutting the closing header MOD=%0d LOG2F=%0d", modulation, log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f);
    bits[0] = random_bits();
    bits[1] = random_bits();
    push_frame(time_of(base), modulation, log2f, bits[0]);
    launch = base + 2 * slot + into_header + lead_samples(new_log2f);
    cut = launch - lead_samples(new_log2f) + 1;
    clear_expected(base - 2048, launch + 2 * slot_samples(new_mod, new_log2f));
    pulse_limit = cut;
    add_frame(base, modulation, log2f, 1'b0, bits[0]);
    add_frame(base + slot, modulation, log2f, 1'b1, '0);
    add_closing(base + 2 * slot, modulation, log2f);
    pulse_limit = MAX_SAMPLES;
    add_frame(launch, new_mod, new_log2f, 1'b0, bits[1]);
    add_frame(launch + slot_samples(new_mod, new_log2f), new_mod, new_log2f, 1'b1, '0);
    wait_until_sample(base + slot - lead_samples(log2f) + 20);
    push_frame(time_of(launch), new_mod, new_log2f, bits[1]);
    stop = launch + slot_samples(new_mod, new_log2f) + slot_samples(new_mod, new_log2f) / 2;
    wait_until_sample(stop);
    compare_window(base - 2048, stop, label);
    check_reference(launch, new_mod, new_log2f, 1'b0, {label, " new stream"});
    check(sent_count == 2 && refused_count == 0, $sformatf(
          "%s: %0d sent and %0d refused, expected 2 and 0", label, sent_count, refused_count));
    check(captured_streaming[cut-2] && captured_streaming[cut+2], $sformatf(
          "%s: stream flag dropped across the cut", label));
  endtask

  // Samples at which the modulator refused a frame
  longint refusal_samples[$];

  always @(posedge clk) begin
    if (!rst && ev_refused) refusal_samples.push_back(sample_index);
  end

  // A frame of another mode reaches the head while the last idle frame of the
  // old stream is on the air, with no room for another idle frame, so the old
  // stream ends with its closing header at G. The frame meets the limit against
  // the last data frame but is behind the count, and the compare channel
  // refuses it only after the boundary strobe of G. The stream ended for a frame
  // of another mode, so E is still the end of the last data frame, and a second
  // frame of the new mode launched at G + into_tail + LEAD(new) meets the limit
  // and starts there, cutting the closing header or its tail. It is queued
  // behind the first frame (late 0) or pushed once the closing header is on
  // the air (late 1). A disable (cause 1) or a time set (cause 2) after the
  // refusal may cut neither the closing header nor its tail, so there the
  // second frame is refused and a third one at G + FLUSH(old) + LEAD(new) is
  // sent.
  task automatic scenario_limit_change(input int modulation, input int log2f, input int new_mod,
                                       input int new_log2f, input int idle_slots,
                                       input int into_tail, input int late, input int cause);
    longint base;
    longint slot;
    longint new_slot;
    longint data_end;
    longint closing;
    longint boundary_sample;
    longint launch;
    longint limit;
    longint cut;
    longint stop;
    logic [`CVT_FRAME_BITS-1:0] bits[2];
    string label;
    label = $sformatf(
        "limit after a mode change ended by a frame behind the count%s, second frame %0d samples past G, MOD=%0d LOG2F=%0d to MOD=%0d LOG2F=%0d",
        (cause == 1) ? " and a disable" : (cause == 2) ? " and a time set" : "", into_tail,
        modulation, log2f, new_mod, new_log2f);
    restart(label);
    refusal_samples.delete();
    slot = slot_samples(modulation, log2f);
    new_slot = slot_samples(new_mod, new_log2f);
    base = sample_index + 40 + lead_samples(log2f);
    data_end = base + slot;
    closing = data_end + idle_slots * slot;
    boundary_sample = closing - lead_samples(log2f) + 1;
    launch = closing + into_tail + lead_samples(new_log2f);
    limit = closing + flush_samples(modulation, log2f) + lead_samples(new_log2f);
    if (cause != 0) launch = limit;
    cut = launch - lead_samples(new_log2f) + 1;
    bits[0] = random_bits();
    bits[1] = random_bits();
    push_frame(time_of(base), modulation, log2f, bits[0]);

    clear_expected(base - 2048, launch + 2 * new_slot);
    if (cause == 0) pulse_limit = cut;
    add_frame(base, modulation, log2f, 1'b0, bits[0]);
    for (int k = 1; k <= idle_slots; k++) add_frame(base + k * slot, modulation, log2f, 1'b1, '0);
    add_closing(closing, modulation, log2f);
    pulse_limit = MAX_SAMPLES;
    add_frame(launch, new_mod, new_log2f, 1'b0, bits[1]);
    add_frame(launch + new_slot, new_mod, new_log2f, 1'b1, '0);

    // The first frame shows 19 cycles before the boundary strobe of G, so its
    // compare value is loaded about half a sample before that strobe. It meets
    // the limit against the last data frame by 100 samples and is far behind.
    @(posedge clk iff (strobe_count == 0 && sample_index == boundary_sample - 3));
    repeat (11) @(posedge clk);
    push_frame(time_of(data_end + flush_samples(modulation, log2f) + lead_samples(new_log2f) + 100),
               new_mod, new_log2f, random_bits());
    if (late == 0) push_frame(time_of(launch), new_mod, new_log2f, bits[1]);
    wait_until_sample(closing + 1);
    check(refusal_samples.size() != 0 && refusal_samples[0] >= boundary_sample, $sformatf(
          "%s: first frame refused at sample %0d, expected a refusal at or after %0d", label,
          (refusal_samples.size() != 0) ? refusal_samples[0] : -1, boundary_sample));
    if (cause == 1) begin
      @(posedge clk);
      enable <= 1'b0;
      @(posedge clk);
      enable <= 1'b1;
    end else if (cause == 2) begin
      @(posedge clk);
      set_value   <= time_now + 64'd250_000;
      set_pending <= 1'b1;
    end
    if (cause != 0) begin
      wait_samples(3);
      push_frame(time_of(closing + into_tail + lead_samples(new_log2f)), new_mod, new_log2f,
                 random_bits());
    end
    if (late != 0) push_frame(time_of(launch), new_mod, new_log2f, bits[1]);

    stop = launch + new_slot + new_slot / 2;
    wait_until_sample(stop);
    compare_window(base - 2048, stop, label);
    check_reference(closing, modulation, log2f, 1'b1, {label, " closing header"});
    check_reference(launch, new_mod, new_log2f, 1'b0, {label, " frame of the new stream"});
    check(sent_count == 2 && refused_count == ((cause != 0) ? 2 : 1) && source.size() == 0,
          $sformatf("%s: %0d sent, %0d refused, %0d left, expected 2, %0d and 0", label,
                    sent_count, refused_count, source.size(), (cause != 0) ? 2 : 1));
    check(captured_streaming[cut-2] && captured_streaming[cut+2], $sformatf(
          "%s: stream flag dropped before the new stream", label));
  endtask

  // Compare loads and armed cycles from the set event on
  longint set_event_cycle = -1;
  int load_count = 0;
  int armed_cycles = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (dut_time_set_event) set_event_cycle = cycle;
      if (cmp_load && set_event_cycle >= 0) load_count++;
      if (cmp_armed && set_event_cycle >= 0) armed_cycles++;
    end
  end

  // Head frame taken into the hold 1 to 4 cycles ahead of the set event,
  // with no stream running. The set lands the new count 30 samples short of
  // the frame's old compare value, so a stale load would arm the channel and
  // fire in the new time base. The frame must be refused once and nothing
  // sent, and the next frame must start its stream on its own sample.
  task automatic scenario_time_set_take(input int modulation, input int log2f, input int ahead);
    longint launch;
    longint base;
    longint slot;
    longint set_sample;
    longint stop;
    logic [`CVT_FRAME_BITS-1:0] bits;
    string label;
    label = $sformatf("time set, take %0d before the event, MOD=%0d LOG2F=%0d", ahead, modulation,
                      log2f);
    restart(label);
    slot   = slot_samples(modulation, log2f);
    launch = time_of(sample_index + 400);

    // Request the set just after strobe S0, so that it applies at S0 + 15
    @(posedge clk iff strobe);
    @(negedge clk);
    set_value   = launch - lead_samples(log2f) - 30;
    set_pending = 1'b1;

    // The head shows in the cycle after the push, which is the take
    repeat (CYCLES_PER_SAMPLE - 1 - ahead) @(negedge clk);
    set_event_cycle = -1;
    load_count = 0;
    armed_cycles = 0;
    push_frame(launch, modulation, log2f, random_bits());
    wait_samples(2);
    set_sample = sample_index;
    check(popped_count == 1 && set_event_cycle - last_pop_cycle == ahead, $sformatf(
          "%s: take %0d cycles before the set event, %0d frames taken",
          label,
          set_event_cycle - last_pop_cycle,
          popped_count
          ));
    check(refused_count == 1 && clear_count == 1, $sformatf(
          "%s: %0d refusals and %0d clears at the set, expected 1 and 1",
          label,
          refused_count,
          clear_count
          ));

    // Nothing reaches the compare channel in the new time base
    wait_samples(30 + 2 * lead_samples(log2f) + 40);
    check(load_count == 0 && armed_cycles == 0, $sformatf(
          "%s: %0d loads and %0d armed cycles after the set", label, load_count, armed_cycles));
    check(sent_count == 0 && refused_count == 1 && popped_count == 1, $sformatf(
          "%s: %0d sent, %0d refused, expected 0 and 1", label, sent_count, refused_count));
    check(!streaming, $sformatf("%s: stream running after the set", label));

    // Next frame on the new count
    base = sample_index + 40 + lead_samples(log2f);
    bits = random_bits();
    push_frame(time_of(base), modulation, log2f, bits);
    clear_expected(set_sample - 16, base + 2 * slot);
    add_frame(base, modulation, log2f, 1'b0, bits);
    add_frame(base + slot, modulation, log2f, 1'b1, '0);
    stop = base + slot + slot / 2;
    wait_until_sample(stop);
    compare_window(set_sample, stop, label);
    check_reference(base, modulation, log2f, 1'b0, {label, " next frame"});
    check(
        sent_count == 1 && refused_count == 1 && popped_count == 2, $sformatf(
        "%s: next frame: %0d sent, %0d refused, expected 1 and 1", label, sent_count, refused_count
        ));
  endtask

  // Disable with a frame armed and no stream: refused at once, nothing on the air
  task automatic disable_armed(input int modulation, input int log2f, input string label);
    push_frame(time_of(sample_index + 3000), modulation, log2f, random_bits());
    wait_samples(20);
    check(cmp_armed, $sformatf("%s: frame not armed", label));
    @(posedge clk);
    enable <= 1'b0;
    @(negedge clk);
    check(ev_refused, $sformatf("%s: armed frame not refused as the enable falls", label));
    @(posedge clk);
    @(posedge clk);
    check(!cmp_armed && cmp_clear, $sformatf("%s: compare not cleared on disable", label));
    repeat (4 * CYCLES_PER_SAMPLE) @(posedge clk);
    check(refused_count == 1, $sformatf(
          "%s: %0d refusals on disable, expected 1", label, refused_count));
    check(dac_i == '0 && dac_q == '0 && !streaming, $sformatf(
          "%s: port not quiet after a disable with no stream", label));
    push_frame(time_of(sample_index + 500), modulation, log2f, random_bits());
    wait_samples(4);
    check(source.size() == 1, $sformatf("%s: a frame was taken while disabled", label));
    source.delete();
  endtask

  // Disable in a stream: the frame on the air ends whole with the closing
  // header and the tail, the frame committed to the next slot is refused once.
  // The enable comes back during the tail, and a frame of another mode at
  // E + FLUSH + LEAD + shortfall is sent (no shortfall) or refused.
  task automatic disable_stream(input int modulation, input int log2f, input int new_mod,
                                input int new_log2f, input int shortfall, input string label);
    longint base;
    longint slot;
    longint stream_end;
    longint launch;
    longint stop;
    logic [`CVT_FRAME_BITS-1:0] bits[2];
    int sent_before;
    int refused_before;
    sent_before = sent_count;
    refused_before = refused_count;
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f);
    bits[0] = random_bits();
    bits[1] = random_bits();
    push_frame(time_of(base), modulation, log2f, bits[0]);
    push_frame(time_of(base + slot), modulation, log2f, random_bits());
    stream_end = base + slot;
    launch = stream_end + flush_samples(modulation, log2f) + lead_samples(new_log2f) - shortfall;
    clear_expected(base - 2048, launch + 2 * slot_samples(new_mod, new_log2f));
    add_frame(base, modulation, log2f, 1'b0, bits[0]);
    add_closing(stream_end, modulation, log2f);
    wait_until_sample(base + slot / 3);
    check(captured_streaming[base+slot/3-1], $sformatf("%s: no stream after enable", label));
    check(source.size() == 0, $sformatf("%s: second frame not taken", label));
    @(posedge clk);
    enable <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(refused_count == refused_before + 1, $sformatf(
          "%s: committed frame not refused in the first disabled cycle", label));
    wait_until_sample(base + slot / 2);
    check(streaming, $sformatf("%s: stream flag cleared before the tail has passed", label));
    @(posedge clk);
    enable <= 1'b1;
    push_frame(time_of(launch), new_mod, new_log2f, bits[1]);
    if (shortfall == 0) begin
      add_frame(launch, new_mod, new_log2f, 1'b0, bits[1]);
      add_frame(launch + slot_samples(new_mod, new_log2f), new_mod, new_log2f, 1'b1, '0);
    end
    stop = launch + slot_samples(new_mod, new_log2f) + slot_samples(new_mod, new_log2f) / 2;
    wait_until_sample(stop);
    compare_window(base - pulse_centre[log2f] - 64, stop, label);
    check_reference(stream_end, modulation, log2f, 1'b1, {label, " closing header"});
    if (shortfall == 0) begin
      check_reference(launch, new_mod, new_log2f, 1'b0, {label, " frame at the limit"});
    end else begin
      check_stream_end(stream_end, modulation, log2f, label);
    end
    check(sent_count == sent_before + ((shortfall == 0) ? 2 : 1) &&
              refused_count == refused_before + ((shortfall == 0) ? 1 : 2), $sformatf(
          "%s: %0d sent and %0d refused", label, sent_count - sent_before,
          refused_count - refused_before));
    check(source.size() == 0, $sformatf("%s: frame left at the head", label));
  endtask

  // The first disabled cycle on the start strobe of the first frame refuses
  // it; one cycle later the frame has started and is sent whole
  task automatic disable_at_start(input int modulation, input int log2f, input int delay,
                                  input string label);
    longint base;
    longint slot;
    longint start_sample;
    int sent_before;
    int refused_before;
    logic [`CVT_FRAME_BITS-1:0] bits;
    sent_before = sent_count;
    refused_before = refused_count;
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f);
    start_sample = base - lead_samples(log2f) + 1;
    bits = random_bits();
    push_frame(time_of(base), modulation, log2f, bits);
    clear_expected(base - 2048, base + 3 * slot);
    if (delay != 0) begin
      add_frame(base, modulation, log2f, 1'b0, bits);
      add_closing(base + slot, modulation, log2f);
    end
    @(posedge clk iff (strobe_count == 0 && sample_index == start_sample - 1));
    repeat (delay) @(posedge clk);
    enable <= 1'b0;
    wait_until_sample(base + 2 * slot);
    compare_window(base - 2048, base + 2 * slot, label);
    if (delay != 0) check_stream_end(base + slot, modulation, log2f, label);
    check(sent_count == sent_before + ((delay != 0) ? 1 : 0) &&
              refused_count == refused_before + ((delay != 0) ? 0 : 1), $sformatf(
          "%s: %0d sent and %0d refused", label, sent_count - sent_before,
          refused_count - refused_before));
    while (streaming) @(posedge clk);
    @(posedge clk);
    enable <= 1'b1;
  endtask

  task automatic scenario_disable(input int modulation, input int log2f);
    string label;
    int other_mod;
    label = $sformatf("disable MOD=%0d LOG2F=%0d", modulation, log2f);
    other_mod = (modulation == `CVT_MOD_BPSK) ? `CVT_MOD_OQPSK : `CVT_MOD_BPSK;
    restart(label);
    disable_armed(modulation, log2f, label);
    enable <= 1'b1;
    disable_stream(modulation, log2f, other_mod, log2f, 0, {label, " at the limit"});
    restart(label);
    disable_stream(modulation, log2f, modulation, (log2f + 1) % 5, 1, {label, " one short"});
    restart(label);
    disable_at_start(modulation, log2f, 0, {label, " on the start strobe"});
    disable_at_start(modulation, log2f, 1, {label, " after the start strobe"});
  endtask

  // New-stream limit after a disable (cause 0) or a time set (cause 1) ends
  // the stream of a frame at base, so E = base + slot. Three frames at lim -
  // shortfall, lim and lim + one new slot, with lim = E + FLUSH + LEAD(new),
  // reach the head while the stream ends (during 0) or while its tail drains
  // (during 1). The first is refused as it reaches the head, the second is
  // taken at once and starts the new stream exactly at lim, and the third
  // follows it in the next slot.
  task automatic scenario_limit(input int modulation, input int log2f, input int new_mod,
                                input int new_log2f, input int cause, input int during,
                                input int shortfall);
    longint base;
    longint slot;
    longint new_slot;
    longint stream_end;
    longint limit;
    longint stop;
    longint push_cycle;
    logic [`CVT_FRAME_BITS-1:0] bits[3];
    string label;
    label = $sformatf("limit after %s, pushed while the stream %s, MOD=%0d LOG2F=%0d to MOD=%0d LOG2F=%0d",
                      (cause == 0) ? "a disable" : "a time set", (during == 0) ? "ends" : "drains",
                      modulation, log2f, new_mod, new_log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    new_slot = slot_samples(new_mod, new_log2f);
    base = sample_index + 40 + lead_samples(log2f);
    stream_end = base + slot;
    limit = stream_end + flush_samples(modulation, log2f) + lead_samples(new_log2f);
    for (int k = 0; k < 3; k++) bits[k] = random_bits();
    push_frame(time_of(base), modulation, log2f, bits[0]);
    clear_expected(base - 2048, limit + 3 * new_slot);
    add_frame(base, modulation, log2f, 1'b0, bits[0]);
    add_closing(stream_end, modulation, log2f);
    add_frame(limit, new_mod, new_log2f, 1'b0, bits[1]);
    add_frame(limit + new_slot, new_mod, new_log2f, 1'b0, bits[2]);
    add_frame(limit + 2 * new_slot, new_mod, new_log2f, 1'b1, '0);

    // end the stream while its frame is on the air
    wait_until_sample(base + slot / 4);
    @(posedge clk);
    if (cause == 0) begin
      enable <= 1'b0;
      @(posedge clk);
      enable <= 1'b1;
    end else begin
      set_value   <= time_now + 64'd250_000;
      set_pending <= 1'b1;
    end
    wait_samples(3);
    if (during != 0) wait_until_sample(stream_end - lead_samples(log2f) + 10);
    check(captured_streaming[sample_index-1], $sformatf("%s: old stream already over", label));

    // time_of follows the count, so a set above is already taken into account
    @(posedge clk);
    push_cycle = cycle;
    push_frame(time_of(limit - shortfall), new_mod, new_log2f, random_bits());
    push_frame(time_of(limit), new_mod, new_log2f, bits[1]);
    push_frame(time_of(limit + new_slot), new_mod, new_log2f, bits[2]);

    // the frame short of the limit leaves the head within the bound, and the
    // frame at the limit is taken right behind it
    repeat (9) @(posedge clk);
    check(refused_count == 1 && sent_count == 1, $sformatf(
          "%s: %0d cycles after the push %0d refused and %0d sent, expected 1 and 1", label,
          cycle - push_cycle, refused_count, sent_count));
    repeat (9) @(posedge clk);
    check(popped_count == 3 && source.size() == 1, $sformatf(
          "%s: %0d frames taken and %0d at the head, expected 3 and 1 with the frame at the limit held",
          label, popped_count, source.size()));

    stop = limit + 2 * new_slot + new_slot / 2;
    wait_until_sample(stop);
    compare_window(base - pulse_centre[log2f] - 64, stop, label);
    check_reference(stream_end, modulation, log2f, 1'b1, {label, " closing header"});
    check_reference(limit, new_mod, new_log2f, 1'b0, {label, " frame at the limit"});
    check_reference(limit + new_slot, new_mod, new_log2f, 1'b0, {label, " frame after it"});
    check(sent_count == 3 && refused_count == 1 && source.size() == 0, $sformatf(
          "%s: %0d sent, %0d refused, %0d left, expected 3, 1 and 0", label, sent_count,
          refused_count, source.size()));
  endtask

  // Random frame sequences against a predictor written from the launch rules:
  // on the grid, ahead of it, off it, behind it, and mode changes with and
  // without room for the old flush
  typedef struct {
    longint peak;
    int modulation;
    int log2f;
    bit idle;
    logic [`CVT_FRAME_BITS-1:0] bits;
    longint limit;
    bit closing;
  } expected_frame_t;

  task automatic scenario_random(input int frames);
    expected_frame_t out[$];
    expected_frame_t entry;
    longint grid;
    longint slot;
    longint launch;
    longint first;
    longint stop;
    int modulation;
    int log2f;
    int new_mod;
    int new_log2f;
    int kind;
    int sent_expected;
    int refused_expected;
    longint data_end;
    logic [`CVT_FRAME_BITS-1:0] bits;
    string label;
    label = "random";
    restart(label);
    sent_expected = 0;
    refused_expected = 0;
    modulation = $urandom_range(2, 0);
    log2f = $urandom_range(2, 0);
    slot = slot_samples(modulation, log2f);
    first = sample_index + 100 + lead_samples(log2f);
    bits = random_bits();
    push_frame(time_of(first), modulation, log2f, bits);
    out.push_back('{first, modulation, log2f, 1'b0, bits, MAX_SAMPLES, 1'b0});
    sent_expected++;
    grid = first + slot;
    data_end = grid;
    for (int n = 1; n < frames; n++) begin
      kind = $urandom_range(9, 0);
      bits = random_bits();
      if (kind <= 3) begin
        // on the grid, zero to two idle slots ahead
        launch = grid + $urandom_range(2, 0) * slot;
        push_frame(time_of(launch), modulation, log2f, bits);
        while (grid < launch) begin
          out.push_back('{grid, modulation, log2f, 1'b1, '0, MAX_SAMPLES, 1'b0});
          grid += slot;
        end
        out.push_back('{grid, modulation, log2f, 1'b0, bits, MAX_SAMPLES, 1'b0});
        sent_expected++;
        grid += slot;
        data_end = grid;
      end else if (kind == 4) begin
        // ahead of the grid and off it: refused at the head
        launch = grid + $urandom_range(2, 0) * slot + $urandom_range(slot - 1, 1);
        push_frame(time_of(launch), modulation, log2f, bits);
        refused_expected++;
      end else if (kind == 5) begin
        // behind the grid
        launch = grid - $urandom_range(2 * slot, 1);
        push_frame(time_of(launch), modulation, log2f, bits);
        refused_expected++;
      end else begin
        // another mode, with room after the last data frame (kinds 6 to 8) or
        // one to 40 samples short of it; a legal launch is kept ahead of the
        // slot being sent, so it cannot have fallen behind at the head
        do begin
          new_mod   = $urandom_range(2, 0);
          new_log2f = $urandom_range(2, 0);
        end while ((new_mod == modulation) && (new_log2f == log2f));
        launch = data_end + flush_samples(modulation, log2f) + lead_samples(new_log2f);
        if (kind == 9) begin
          launch -= $urandom_range(40, 1);
        end else begin
          launch += $urandom_range(2 * slot, 0);
          if (launch - lead_samples(new_log2f) < grid - slot + 64) begin
            launch = grid - slot + 64 + lead_samples(new_log2f) + $urandom_range(slot, 0);
          end
        end
        push_frame(time_of(launch), new_mod, new_log2f, bits);
        if (kind == 9) begin
          refused_expected++;
        end else begin
          while (launch - lead_samples(
              new_log2f
          ) >= grid + slot + flush_samples(
              modulation, log2f
          )) begin
            out.push_back('{grid, modulation, log2f, 1'b1, '0, MAX_SAMPLES, 1'b0});
            grid += slot;
          end
          out.push_back('{grid, modulation, log2f, 1'b1, '0, MAX_SAMPLES, 1'b1});
          // the old stream ends where the new one starts
          foreach (out[k])
          if (out[k].limit == MAX_SAMPLES) out[k].limit = launch - lead_samples(new_log2f) + 1;
          modulation = new_mod;
          log2f = new_log2f;
          slot = slot_samples(modulation, log2f);
          out.push_back('{launch, modulation, log2f, 1'b0, bits, MAX_SAMPLES, 1'b0});
          sent_expected++;
          grid = launch + slot;
          data_end = grid;
        end
      end
    end
    // the stream goes on with idle frames
    out.push_back('{grid, modulation, log2f, 1'b1, '0, MAX_SAMPLES, 1'b0});
    out.push_back('{grid + slot, modulation, log2f, 1'b1, '0, MAX_SAMPLES, 1'b0});
    stop = grid + slot;
    check(stop < MAX_SAMPLES, $sformatf("%s: sequence too long for the capture", label));
    clear_expected(window_start, stop + 2 * slot);
    foreach (out[k]) begin
      pulse_limit = out[k].limit;
      if (out[k].closing) add_closing(out[k].peak, out[k].modulation, out[k].log2f);
      else add_frame(out[k].peak, out[k].modulation, out[k].log2f, out[k].idle, out[k].bits);
    end
    pulse_limit = MAX_SAMPLES;
    wait_until_sample(stop);
    compare_window(window_start, stop, label);
    foreach (out[k]) begin
      if (!out[k].idle || out[k].closing) begin
        check_reference(out[k].peak, out[k].modulation, out[k].log2f, 1'b0, $sformatf(
                        "%s frame at %0d", label, out[k].peak));
      end
    end
    check(sent_count == sent_expected, $sformatf(
          "%s: %0d frames sent, expected %0d", label, sent_count, sent_expected));
    check(refused_count == refused_expected, $sformatf(
          "%s: %0d frames refused, expected %0d", label, refused_count, refused_expected));
    check(source.size() == 0, $sformatf("%s: %0d frames left at the head", label, source.size()));
    $display("  %s: %0d frames, %0d sent, %0d refused, %0d slots", label, frames, sent_expected,
             refused_expected, out.size());
  endtask

  // Block reset in mid-frame, with a frame at the head in the first cycle after it
  task automatic scenario_reset(input int modulation, input int log2f);
    longint base;
    longint slot;
    longint release_cycle;
    logic [`CVT_FRAME_BITS-1:0] bits;
    string label;
    label = $sformatf("reset MOD=%0d LOG2F=%0d", modulation, log2f);
    restart(label);
    slot = slot_samples(modulation, log2f);
    base = sample_index + 40 + lead_samples(log2f);
    push_frame(time_of(base), modulation, log2f, random_bits());
    wait_until_sample(base + slot / 2);
    @(posedge clk);
    rst <= 1'b1;
    repeat (2) @(posedge clk);
    check(dac_i == '0 && dac_q == '0 && !streaming, $sformatf(
          "%s: outputs not cleared by reset", label));
    // the time base model restarts at zero with the reset
    bits = random_bits();
    push_frame(64'd40 + lead_samples(log2f), modulation, log2f, bits);
    repeat (3 * CYCLES_PER_SAMPLE) @(posedge clk);
    check(source.size() == 1, $sformatf("%s: frame taken in reset", label));
    rst <= 1'b0;
    @(posedge clk);
    release_cycle = cycle;
    window_start = 1;
    base = 40 + lead_samples(log2f);
    clear_expected(0, base + 2 * slot);
    add_frame(base, modulation, log2f, 1'b0, bits);
    add_frame(base + slot, modulation, log2f, 1'b1, '0);
    wait_until_sample(base + slot + slot / 2);
    check(last_pop_cycle == release_cycle, $sformatf(
          "%s: frame taken in cycle %0d after reset, not the first",
          label,
          last_pop_cycle - release_cycle + 1
          ));
    compare_window(1, base + slot + slot / 2, {label, " after reset"});
  endtask

  // Watchdog
  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: simulation ran past %0d cycles", WATCHDOG_CYCLES);
  end

  string scenario;
  int only_log2f;

  // A scenario call in a fork of its own, so that Verilator compiles it as a function of its own.
  // The forked process takes over this one's random state and hands it back, so the stimulus is
  // that of a plain call.
  string random_state;
`define TB_MOD_FORK(CALL) \
  begin \
    random_state = process::self().get_randstate(); \
    fork \
      begin \
        process::self().set_randstate(random_state); \
        CALL; \
        random_state = process::self().get_randstate(); \
      end \
    join \
    process::self().set_randstate(random_state); \
  end

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "launch";
    if (!$value$plusargs("log2f=%d", only_log2f)) only_log2f = -1;
    if (!$value$plusargs("jitter=%d", gap_jitter)) gap_jitter = 0;
    build_pulses();
    repeat (20) @(posedge clk);
    rst <= 1'b0;
    repeat (20) @(posedge clk);
    if (scenario == "launch") begin
      for (int log2f = 0; log2f <= 4; log2f++) begin
        if ((only_log2f >= 0) && (log2f != only_log2f)) continue;
        for (int modulation = 0; modulation <= 2; modulation++) `TB_MOD_FORK(scenario_launch(modulation, log2f))
      end
    end else if (scenario == "refuse") begin
      `TB_MOD_FORK(scenario_refuse(`CVT_MOD_QPSK, 0))
      `TB_MOD_FORK(scenario_refuse(`CVT_MOD_BPSK, 2))
      `TB_MOD_FORK(scenario_refuse(`CVT_MOD_OQPSK, 1))
    end else if (scenario == "off_grid") begin
      `TB_MOD_FORK(scenario_off_grid(`CVT_MOD_QPSK, 0))
      `TB_MOD_FORK(scenario_off_grid(`CVT_MOD_QPSK, 1))
      `TB_MOD_FORK(scenario_off_grid(`CVT_MOD_BPSK, 2))
      `TB_MOD_FORK(scenario_off_grid(`CVT_MOD_OQPSK, 0))
    end else if (scenario == "mode") begin
      // QPSK at F = 1 launched at 10,000, then F = 16 at 10,600 and 10,975 (refused) and 10,976
      `TB_MOD_FORK(scenario_mode_change(`CVT_MOD_QPSK, 0, `CVT_MOD_QPSK, 4, 64'd10_000, 64'd10_600,
                                        "mode change F=1 to F=16"))
      `TB_MOD_FORK(scenario_mode_change(`CVT_MOD_OQPSK, 1, `CVT_MOD_BPSK, 0, -300, 0,
                                        "mode change with idle frames"))
      `TB_MOD_FORK(scenario_mode_late(`CVT_MOD_QPSK, 1, `CVT_MOD_BPSK, 0))
      // QPSK at F = 1 with E at base + 564, a BPSK frame at F = 1 whose compare
      // falls 14 samples into the closing header at base + 1,128
      `TB_MOD_FORK(scenario_mode_cut(`CVT_MOD_QPSK, 0, `CVT_MOD_BPSK, 0, 14))
      `TB_MOD_FORK(scenario_mode_cut(`CVT_MOD_OQPSK, 1, `CVT_MOD_QPSK, 0, 100))
    end else if (scenario == "limit_change") begin
      // QPSK at F = 1 with two idle slots: E = base + 564 and G = base + 1,692,
      // second frames 10 samples into the closing header and one sample short
      // of G + FLUSH
      `TB_MOD_FORK(scenario_limit_change(`CVT_MOD_QPSK, 0, `CVT_MOD_BPSK, 0, 2, 10, 0, 0))
      `TB_MOD_FORK(scenario_limit_change(`CVT_MOD_QPSK, 0, `CVT_MOD_BPSK, 0, 2, 63, 1, 0))
      `TB_MOD_FORK(scenario_limit_change(`CVT_MOD_OQPSK, 1, `CVT_MOD_QPSK, 0, 1, 136, 1, 0))
      // after a disable or a time set the whole tail goes out first
      for (int cause = 1; cause <= 2; cause++) begin
        `TB_MOD_FORK(scenario_limit_change(`CVT_MOD_QPSK, 0, `CVT_MOD_BPSK, 0, 2, 10, 1, cause))
      end
    end else if (scenario == "timeset") begin
      `TB_MOD_FORK(scenario_time_set(`CVT_MOD_QPSK, 0))
      `TB_MOD_FORK(scenario_time_set(`CVT_MOD_OQPSK, 2))
      for (int after = 0; after <= 1; after++) begin
        `TB_MOD_FORK(scenario_time_set_boundary(`CVT_MOD_QPSK, 0, after))
        `TB_MOD_FORK(scenario_time_set_boundary(`CVT_MOD_BPSK, 2, after))
      end
    end else if (scenario == "timeset_take") begin
      for (int ahead = 1; ahead <= 4; ahead++) begin
        `TB_MOD_FORK(scenario_time_set_take(`CVT_MOD_QPSK, 0, ahead))
        `TB_MOD_FORK(scenario_time_set_take(`CVT_MOD_BPSK, 1, ahead))
      end
    end else if (scenario == "limit") begin
      // QPSK at F = 1: E = base + 564 and lim = E + 64 + 18
      for (int cause = 0; cause <= 1; cause++) begin
        for (int during = 0; during <= 1; during++) begin
          `TB_MOD_FORK(scenario_limit(`CVT_MOD_QPSK, 0, `CVT_MOD_QPSK, 0, cause, during, 5))
          `TB_MOD_FORK(scenario_limit(`CVT_MOD_OQPSK, 1, `CVT_MOD_BPSK, 2, cause, during, 1))
        end
      end
    end else if (scenario == "random") begin
      for (int run = 0; run < 4; run++) `TB_MOD_FORK(scenario_random(16))
    end else if (scenario == "reset") begin
      `TB_MOD_FORK(scenario_reset(`CVT_MOD_QPSK, 0))
      `TB_MOD_FORK(scenario_reset(`CVT_MOD_BPSK, 2))
    end else if (scenario == "disable") begin
      `TB_MOD_FORK(scenario_disable(`CVT_MOD_QPSK, 0))
      `TB_MOD_FORK(scenario_disable(`CVT_MOD_BPSK, 3))
    end else begin
      $fatal(1, "unknown scenario %s", scenario);
    end
    if (errors != 0) $error("tb_mod %s: %0d of %0d checks failed", scenario, errors, checks);
    $display("tb_mod %s: %0d checks, %0d errors", scenario, checks, errors);
    $finish;
  end

endmodule
