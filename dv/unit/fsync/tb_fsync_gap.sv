// Frame synchronization at BPSK header positions in a short gap, with the presence measure reading a signal

`include "cvt_defs.vh"

module tb_fsync_gap;

  localparam SYMBOL_CYCLES = 60;
  localparam SLOT = 269;
  localparam AMPLITUDE = 16170;
  localparam THRESHOLD_SEARCH = 26;
  // A gap covers the header position from 4 symbols before the header to 3
  // after it, 20 symbols as in the decision-latency test of the top level
  localparam GAP_BEFORE = 4;
  localparam GAP_AFTER = 15;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                     enable = 1'b0;
  logic [   `CVT_CFG_W-1:0] cfg = '0;
  logic [  `CVT_TIME_W-1:0] time_now = '0;
  logic                     result_queued = 1'b0;
  logic                     result_valid = 1'b0;
  logic                     result_ok = 1'b0;
  logic                     s_valid = 1'b0;
  logic [`CVT_SAMPLE_W-1:0] s_i = '0;
  logic [`CVT_SAMPLE_W-1:0] s_q = '0;
  logic [   `CVT_TAG_W-1:0] s_tag = '0;

  wire                      frame_start;
  wire                      frame_end;
  wire                      frame_unconf;
  wire                      frame_abort;
  wire  [  `CVT_LOCK_W-1:0] lock_state;
  wire                      ev_loss;
  wire                      ev_discard;
  wire                      restart_request;

  // Loops settle 512 symbols after the enable, a restart or a loss of lock
  logic [              9:0] settle_symbols = '0;
  wire                      loops_settled = (settle_symbols == 10'd512);

  always @(posedge clk) begin
    if (rst || !enable || restart_request || ev_loss) settle_symbols <= '0;
    else if (s_valid && !loops_settled) settle_symbols <= settle_symbols + 1'b1;
  end

  always @(posedge clk) time_now <= time_now + 1'b1;

  // The presence measure reads a signal throughout, as it does in a gap
  // shorter than its own delay
  cvt_fsync u_dut (
      .clk               (clk),
      .rst               (rst),
      .enable            (enable),
      .cfg               (cfg),
      .time_now          (time_now),
      .time_set_event    (1'b0),
      .result_queued     (result_queued),
      .result_valid      (result_valid),
      .result_ok         (result_ok),
      .loops_restart     (restart_request),
      .loops_restart_next(1'b0),
      .acquire_start     (1'b0),
      .loops_settled     (loops_settled),
      .signal_present    (1'b1),
      .timing_steady     (1'b1),
      .s_valid           (s_valid),
      .s_i               (s_i),
      .s_q               (s_q),
      .s_tag_i           (s_tag),
      .s_frac_i          (16'd0),
      .s_tag_q           (s_tag),
      .s_frac_q          (16'd0),
      .sym_valid         (),
      .sym_i             (),
      .sym_q             (),
      .sym_index         (),
      .frame_start       (frame_start),
      .frame_stamp       (),
      .frame_tset        (),
      .frame_drift       (),
      .frame_end         (frame_end),
      .frame_unconf      (frame_unconf),
      .frame_evm_err     (),
      .frame_evm_ref     (),
      .frame_abort       (frame_abort),
      .frame_boundary    (),
      .lock_state        (lock_state),
      .ev_frame          (),
      .ev_loss           (ev_loss),
      .ev_discard        (ev_discard),
      .restart_request   (restart_request)
  );

  `include "tb_check.svh"

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Header code and decoder stand-in
  `include "tb_fsync_common.svh"

  // Scenario. In a case run the header of gap_frame lies in a gap whose
  // symbols agree with the data header gap_shift symbols off its slot, with
  // the errors of gap_errors (bit j for header symbol j), at gap_level 48ths
  // of the signal's level. With signal_shift the header is sent instead, at
  // full level with those errors, and arrives gap_shift symbols off because
  // a payload symbol of the frame before is dropped or repeated. A rate run
  // alternates a frame of signal with a frame whose header lies in a gap of
  // Gaussian noise, for the given number of gap positions.
  int num_frames;
  int gap_frame;
  int gap_shift;
  int gap_errors;
  int gap_level;
  bit signal_shift;
  int positions;
  int noise_sigma;
  int signal_sigma;
  int fail_delay;

  // Received stream: rails, frame and position in the frame of each symbol,
  // and whether the symbol ends a header that was sent
  int rx_i[$];
  int rx_q[$];
  int rx_frame[$];
  int rx_pos[$];
  bit rx_header_end[$];
  bit frame_gap[int];

  function automatic int gaussian(input int sd);
    longint sum = 0;
    for (int n = 0; n < 12; n++) sum += longint'($urandom_range(65535));
    sum -= 6 * 65535;
    return int'((sum * sd) / 65536);
  endfunction

  function automatic int clip(input int value);
    if (value > 32767) return 32767;
    if (value < -32767) return -32767;
    return value;
  endfunction

  function automatic int random_sign();
    return $urandom_range(1) ? 1 : -1;
  endfunction

  // Sign of gap symbol g in a case run, counted from the gap frame's first
  // symbol, so that -1 is the last symbol of the frame before
  function automatic int gap_sign(input int g);
    int j = g - gap_shift;
    if (j < 0 || j > 12) return 1;
    return gap_errors[j] ? -header_symbol(j, 1'b0) : header_symbol(j, 1'b0);
  endfunction

  task automatic push(input int value_i, input int value_q, input int f, input int k, input bit header_end);
    rx_i.push_back(clip(value_i));
    rx_q.push_back(clip(value_q));
    rx_frame.push_back(f);
    rx_pos.push_back(k);
    rx_header_end.push_back(header_end);
  endtask

  task automatic build();
    for (int f = 0; f < num_frames; f++) frame_gap[f] = (positions > 0) ? (f >= 6 && f % 2 == 1) : (f == gap_frame);
    for (int f = 0; f < num_frames; f++) begin
      int sign_k[SLOT];
      for (int k = 0; k < SLOT; k++) sign_k[k] = (k < 13) ? header_symbol(k, 1'b0) : random_sign();
      if (signal_shift && f == gap_frame) for (int k = 0; k < 13; k++) if (gap_errors[k]) sign_k[k] = -sign_k[k];
      for (int k = (f == 0) ? 60 : 0; k < SLOT; k++) begin
        // Gap symbol index, counted from the header of the next gap frame
        int g = -100;
        bit header_end = (k == 12) && !(frame_gap[f] && !signal_shift && (positions > 0 || gap_shift != 0));
        if (frame_gap.exists(f) && frame_gap[f] && k <= GAP_AFTER) g = k;
        if (frame_gap.exists(f + 1) && frame_gap[f+1] && k >= SLOT - GAP_BEFORE) g = k - SLOT;
        if (signal_shift) g = -100;
        // A symbol of the frame before a shifted header is dropped or repeated
        if (signal_shift && f == gap_frame - 1 && k == SLOT - 2 && gap_shift < 0) continue;
        if (g >= -GAP_BEFORE && g <= GAP_AFTER && positions > 0) begin
          push(gaussian(noise_sigma), gaussian(noise_sigma), f, k, 1'b0);
        end else if (g >= -GAP_BEFORE && g <= GAP_AFTER) begin
          push(gap_sign(g) * AMPLITUDE * gap_level / 48, 0, f, k, header_end);
        end else begin
          push(sign_k[k] * AMPLITUDE + gaussian(signal_sigma), gaussian(signal_sigma), f, k, header_end);
        end
        if (signal_shift && f == gap_frame - 1 && k == SLOT - 2 && gap_shift > 0)
          push(sign_k[k] * AMPLITUDE + gaussian(signal_sigma), gaussian(signal_sigma), f, k, 1'b0);
      end
    end
    push(0, 0, num_frames, 0, 1'b0);
  endtask

  // Driver
  int driven = -1;

  task automatic drive_stream();
    for (int k = 0; k < rx_i.size(); k++) begin
      @(negedge clk);
      s_valid = 1'b1;
      s_i     = 16'(rx_i[k]);
      s_q     = 16'(rx_q[k]);
      s_tag   = 32'(k);
      driven  = k;
      @(negedge clk);
      s_valid = 1'b0;
      repeat (SYMBOL_CYCLES - 2) @(negedge clk);
    end
  endtask

  // Monitor: frames started, closed and aborted, and the symbol of each close
  int current = -1;
  bit current_true = 1'b0;
  int started[int];
  int closed[int];
  int aborted[int];
  bit closed_unconf[int];
  int closed_at[int];
  int false_starts = 0;
  int false_outside = 0;
  int losses = 0;
  int discards = 0;
  int discards_signal = 0;

  always @(posedge clk) begin
    if (!rst && enable) begin
      if (frame_start) begin
        automatic int f = rx_frame[driven];
        check(current < 0, "frame_start inside a frame");
        current_true = rx_header_end[driven];
        current = f;
        if (current_true) begin
          started[f] = started.exists(f) ? started[f] + 1 : 1;
        end else begin
          false_starts++;
          // In a rate run noise may open a frame at a gap position. A case
          // run builds its gaps so that none does.
          if (positions == 0 || !in_gap(driven)) begin
            false_outside++;
            check(1'b0, $sformatf("frame opened at position %0d of frame %0d", rx_pos[driven], f));
          end
        end
      end
      if (frame_end) begin
        check(current >= 0, "frame_end outside a frame");
        if (current >= 0 && current_true) begin
          closed[current] = closed.exists(current) ? closed[current] + 1 : 1;
          closed_unconf[current] = frame_unconf;
          closed_at[current] = driven;
        end
        queue_pending = 1'b1;
        result_due.push_back(cycle + fail_delay);
        result_good.push_back(current_true);
        current = -1;
      end
      if (ev_discard) begin
        discards++;
        if (current_true) discards_signal++;
      end
      if (frame_abort) begin
        if (current >= 0 && current_true) aborted[current] = aborted.exists(current) ? aborted[current] + 1 : 1;
        current = -1;
      end
      if (ev_loss) losses++;
    end
  end

  // Rate run: decisions in lock at the header positions of the gap frames.
  // A position is counted once its early decision is taken in lock, and it
  // ends at the first header taken or at the late decision.
  function automatic bit in_gap(input int k);
    int f = rx_frame[k];
    int p = rx_pos[k];
    bit gap_here = frame_gap.exists(f) && frame_gap[f];
    bit gap_next = frame_gap.exists(f + 1) && frame_gap[f+1];
    return (gap_here && p <= GAP_AFTER) || (gap_next && p >= SLOT - GAP_BEFORE);
  endfunction

  int judged[3] = '{0, 0, 0};
  int window_signal[3] = '{0, 0, 0};
  int taken_lock[3] = '{0, 0, 0};
  int taken_search[3] = '{0, 0, 0};
  int gap_positions = 0;
  int positions_lock = 0;
  int positions_search = 0;
  int taken_data = 0;

  wire header_decision = u_dut.decide && u_dut.state_reg == `CVT_LOCK_LOCKED && u_dut.in_window;

  always @(posedge clk) begin
    if (!rst && enable && positions > 0 && header_decision && driven >= 0 && in_gap(driven)) begin
      automatic int position = u_dut.at_early ? 0 : u_dut.at_nominal ? 1 : 2;
      if (position == 0) gap_positions++;
      judged[position]++;
      if (u_dut.signal_window) window_signal[position]++;
      if (u_dut.header) begin
        bit search;
        if (u_dut.header_data) search = u_dut.data_new || u_dut.data_held_reg >= THRESHOLD_SEARCH;
        else search = u_dut.idle_new || u_dut.idle_held_reg >= THRESHOLD_SEARCH;
        if (search) begin
          taken_search[position]++;
          positions_search++;
        end else begin
          taken_lock[position]++;
          positions_lock++;
        end
        if (u_dut.header_data) taken_data++;
      end
    end
  end

  // Wilson score interval of a rate at 95 % confidence
  function automatic real bound(input int hits, input int total, input bit upper);
    real n = real'(total);
    real p = real'(hits) / n;
    real z = 1.96;
    real centre = (p + z * z / (2.0 * n)) / (1.0 + z * z / n);
    real half = z * $sqrt(p * (1.0 - p) / n + z * z / (4.0 * n * n)) / (1.0 + z * z / n);
    return upper ? centre + half : centre - half;
  endfunction

  longint watchdog_cycles = 0;
  int signal_received = 0;
  int signal_frames = 0;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("gap_frame=%d", gap_frame)) gap_frame = 8;
    if (!$value$plusargs("gap_shift=%d", gap_shift)) gap_shift = -1;
    if (!$value$plusargs("gap_errors=%d", gap_errors)) gap_errors = 0;
    if (!$value$plusargs("gap_level=%d", gap_level)) gap_level = 16;
    if (!$value$plusargs("signal_shift=%d", signal_shift)) signal_shift = 1'b0;
    if (!$value$plusargs("positions=%d", positions)) positions = 0;
    // Noise alone at the matched filter, with the AGC at its reference,
    // has a rail deviation of about 5,860 in these units (gap_study.py)
    if (!$value$plusargs("noise_sigma=%d", noise_sigma)) noise_sigma = 5860;
    if (!$value$plusargs("signal_sigma=%d", signal_sigma)) signal_sigma = AMPLITUDE / 6;
    if (!$value$plusargs("fail_delay=%d", fail_delay)) fail_delay = 2000;
    num_frames = (positions > 0) ? 6 + 2 * positions + 2 : 16;
    cfg[`CVT_CFG_MOD] = `CVT_MOD_BPSK;
    cfg[`CVT_CFG_LOG2F] = 3'd0;
    build();
    watchdog_cycles = longint'(rx_i.size() + 1000) * SYMBOL_CYCLES;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    enable = 1'b1;
    drive_stream();
    repeat (100) @(negedge clk);

    check(lock_state == `CVT_LOCK_LOCKED, "not locked at the end");
    for (int f = 5; f < num_frames - 1; f++) begin
      automatic bit sent = !frame_gap[f] || signal_shift || (positions == 0 && gap_shift == 0);
      if (sent && positions == 0)
        check(started.exists(f) && started[f] == 1, $sformatf("data frame %0d not received", f));
      if (!sent) check(!started.exists(f), $sformatf("frame %0d received from its gap", f));
      if (sent && positions > 0) signal_frames++;
      if (sent && positions > 0 && started.exists(f)) signal_received++;
    end

    if (positions == 0) begin
      automatic int prior = gap_frame - 1;
      check(losses == 0 && discards == 0, $sformatf("%0d losses of lock and %0d discards", losses, discards));
      check(started.exists(prior) && closed.exists(prior) && closed[prior] == 1 && !aborted.exists(prior), $sformatf(
            "frame %0d before the gap not closed once", prior));
      if (closed.exists(prior)) begin
        // A header at its slot passes the lock threshold while the presence
        // measure reads a signal, and one that fails the signal test closes
        // the frame before unconfirmed at once. One symbol off its slot the
        // gap's window holds it to the search threshold, so the position is
        // missing and the next header confirms the frame. A header sent one
        // symbol off confirms it there.
        automatic int header_frame = (gap_shift == 0 || signal_shift) ? gap_frame : gap_frame + 1;
        automatic bit unconf = (gap_shift == 0 && !signal_shift);
        check(rx_frame[closed_at[prior]] == header_frame && rx_pos[closed_at[prior]] == 12, $sformatf(
              "frame %0d closed at position %0d of frame %0d, expected the header of frame %0d",
              prior,
              rx_pos[closed_at[prior]],
              rx_frame[closed_at[prior]],
              header_frame
              ));
        check(closed_unconf[prior] == unconf, $sformatf(
              "frame %0d closed with the unconfirmed flag %0b", prior, closed_unconf[prior]));
      end
      if (errors != 0) $fatal(1, "tb_fsync_gap: %0d of %0d checks failed", errors, checks);
      $display("tb_fsync_gap: PASS, %0d checks", checks);
    end else begin
      automatic real rate = real'(positions_lock) / real'(gap_positions);
      check(false_outside == 0, $sformatf("%0d frames opened outside the gaps", false_outside));
      check(gap_positions >= positions * 9 / 10, $sformatf(
            "%0d of %0d gap positions judged in lock", gap_positions, positions));
      check(judged[0] == gap_positions, "a gap position without its early decision");
      for (int p = 0; p < 3; p++)
      $display(
          "tb_fsync_gap: %s position: %0d judged, window read signal %0d, header at the lock threshold %0d, at the search threshold %0d",
          (p == 0) ? "early" : (p == 1) ? "nominal" : "late",
          judged[p],
          window_signal[p],
          taken_lock[p],
          taken_search[p]
      );
      // A noise header at the half turn that reaches the search threshold
      // discards the frame before it, and one that opens a frame sets its
      // rotation, so the next header discards that frame
      $display("tb_fsync_gap: %0d gap positions in lock, %0d losses, %0d headers taken (%0d data, %0d frames opened)",
               gap_positions, losses, positions_lock + positions_search, taken_data, false_starts);
      $display("tb_fsync_gap: %0d discards, %0d of them frames of signal", discards, discards_signal);
      $display(
          "tb_fsync_gap: noise passed the lock threshold at %0d positions, rate %.3e (95 %% interval %.3e to %.3e)",
          positions_lock, rate, bound(positions_lock, gap_positions, 1'b0), bound(positions_lock, gap_positions, 1'b1));
      $display("tb_fsync_gap: %0d of %0d frames of signal received", signal_received, signal_frames);
      $display("tb_fsync_gap: noise passed the search threshold at %0d positions, rate %.3e", positions_search,
               real'(positions_search) / real'(gap_positions));
      if (errors != 0) $fatal(1, "tb_fsync_gap: %0d of %0d checks failed", errors, checks);
      $display("tb_fsync_gap: PASS, %0d checks", checks);
    end
    $finish;
  end

  initial begin
    wait (watchdog_cycles > 0);
    #(4 * watchdog_cycles);
    $fatal(1, "tb_fsync_gap: watchdog expired");
  end

endmodule
