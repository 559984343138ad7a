// Stream end tests: the closing header after every stream, whatever ends it

task automatic wait_index(longint index);
  /*verilator no_inline_task*/
  if (index > strobe_index) wait_samples(index - strobe_index);
endtask

function automatic bit [31:0] mode_word(int modulation, int log2f);
  return (32'h1 << 16) | (32'd16 << 8) | (32'(log2f) << 4) | 32'(modulation);
endfunction

// A 180 degree slip at symbol 1, 10, 64 or 127 of the last frame of a QPSK stream,
// which then ends by a frame of another mode, a time set or a transmit disable. The
// closing header shows the turn, so the frame must be discarded there or fail its
// syndrome, unless the receiver took the turn from the frame's own header. The
// scoreboard fails any packet with SYN_OK and a complemented payload, and allows
// UNCONF only on the frame before a header that holds the slip.
task automatic test_stream_end_slip();
  /*verilator no_inline_task*/
  int positions[4] = '{1, 10, 64, 127};
  string causes[3] = '{"a frame of another mode", "a time set", "a transmit disable"};
  longint slot, first, last_launch, stream_end, end_index;
  int received_before, ok_before, delivered, good, failing;
  cvt_tb_frame frame;
  watchdog_cycles = 30_000_000;
  reset_dut();
  slot = slot_length(MOD_QPSK, 0);
  configure_port(0, MOD_QPSK, 0);
  channel[0].noise_on = 1;
  channel[0].ebn0_db = 10.0;
  channel[0].delay = uniform(20.0, 200.0);
  channel[0].phase = uniform(0.0, 360.0);
  scoreboard[0].require_syn_ok = 1'b0;
  scoreboard[0].check_failed_stamps = 1'b0;
  enable_port(0, 1'b1, 1'b1);
  foreach (causes[c]) begin
    foreach (positions[k]) begin
      received_before = scoreboard[0].received;
      ok_before = scoreboard[0].received_ok;
      scoreboard[0].started = 1'b0;
      first = launch_ahead(0, 2);
      queue_stream(0, 12, first);
      last_launch = first + 11 * slot;
      stream_end = last_launch + slot;
      end_index = index_of_time(stream_end);
      channel[0].slips_at.push_back(longint'(channel[0].arrival(index_of_time(last_launch))) + 4 * positions[k]);
      channel[0].slips_degrees.push_back(180.0);
      // A slip inside the last frame's own header leaves that header below the signal
      // test, so the frame before it may leave unconfirmed
      if (positions[k] < 13) scoreboard[0].allowed_unconf++;
      case (c)
        0: begin
          // A QPSK frame at F = 2, far enough ahead that no idle frame fits before
          // it. Both commits fall inside one received frame, so the receive half
          // keeps F = 1 and sees the closing header.
          wait_index(index_of_time(first + 9 * slot) + longint'(channel[0].delay) + slot / 4);
          frame = new_frame(0, stream_end + flush_of(MOD_QPSK, 0) + lead_of(MOD_QPSK, 1) + 100);
          frame.log2f = 1;
          write_reg(port_reg(0, PREG_MODE), mode_word(MOD_QPSK, 1));
          write_reg(port_reg(0, PREG_COMMIT), 32'h1);
          queue_frame(frame);
          wait_source_empty(0);
          write_reg(port_reg(0, PREG_MODE), mode_word(MOD_QPSK, 0));
          write_reg(port_reg(0, PREG_COMMIT), 32'h1);
        end
        1: begin
          // After the last frame's arrival, so that every stamp is in the old time base
          wait_index(index_of_time(last_launch) + longint'(channel[0].delay) + 2);
          set_time(tb_time + 1_000_000);
          scoreboard[0].allowed_tset++;
        end
        default: begin
          wait_index(index_of_time(last_launch) + longint'(channel[0].delay) + 2);
          enable_port(0, 1'b0, 1'b1);
          enable_port(0, 1'b1, 1'b1);
        end
      endcase
      wait_index(end_index + 6 * slot);
      // The stream of the F = 2 frame ends here, unseen by the receiver
      if (c == 0) begin
        enable_port(0, 1'b0, 1'b1);
        enable_port(0, 1'b1, 1'b1);
      end

      delivered = scoreboard[0].received - received_before;
      good = scoreboard[0].received_ok - ok_before;
      failing = delivered - good;
      $display("tb_top: slip at symbol %0d of the last frame, stream ended by %s: %0d packets, %0d failing",
               positions[k], causes[c], delivered, failing);
      check(good >= 3, $sformatf("slip at symbol %0d, %s: only %0d good frames, the stream never locked",
                                 positions[k], causes[c], good));
      check(failing <= 1, $sformatf("slip at symbol %0d, %s: %0d packets failing their syndrome", positions[k],
                                    causes[c], failing));
      scoreboard[0].allowed_losses += 3;
      scoreboard[0].expected.delete();
      scoreboard[0].expected_arrival.delete();
    end
  end
  check(tx_queue[0].size() == 0 && tx_current[0] == null, "frames never taken by the transmit port");
  // Two streams end in each mode change case, one in each of the others
  check(dac_monitor[0].closing_headers == 16, $sformatf("%0d of 16 closing headers checked at the DAC",
                                                        dac_monitor[0].closing_headers));
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, 1'b0);
endtask

// A frame of another mode that reaches the head of the queue after the old stream's
// idle frame has begun. QPSK at F = 1 with E the end of the last data frame: a BPSK
// frame at F = 1 launched at E + 596 cuts the closing header that follows the idle
// frame of slot E after 14 samples. QPSK at F = 2: a BPSK frame at F = 1 launched at
// E + 582 cuts the idle frame of slot E itself. The idle frame of slot E, where it is
// not cut, and every data frame must be whole.
task automatic test_stream_end_late_mode();
  /*verilator no_inline_task*/
  int old_log2f[2] = '{0, 1};
  longint launch_after[2] = '{596, 582};
  longint slot, first, stream_end;
  cvt_tb_frame frame, idle;
  int sent_before;
  watchdog_cycles = 6_000_000;
  reset_dut();
  channels_on = 1'b0;
  foreach (old_log2f[n]) begin
    configure_port(0, MOD_QPSK, old_log2f[n]);
    enable_port(0, 1'b1, 1'b0);
    slot = slot_length(MOD_QPSK, old_log2f[n]);
    first = launch_ahead(0, 2);
    queue_stream(0, 2, first);
    wait_source_empty(0);
    stream_end = first + 2 * slot;
    if (n == 0) begin
      idle = new();
      idle.id = -2;
      idle.port = 0;
      idle.launch = stream_end;
      idle.modulation = MOD_QPSK;
      idle.log2f = old_log2f[n];
      idle.idle = 1'b1;
      dac_monitor[0].expect_frame(idle, index_of_time(stream_end));
    end

    // The idle frame of slot E is on the air when the new frame is taken
    wait_index(index_of_time(stream_end) - lead_of(MOD_QPSK, old_log2f[n]) + 20);
    configure_port(0, MOD_BPSK, 0);
    frame = new_frame(0, stream_end + launch_after[n]);
    frame.late_change = 1'b1;
    queue_frame(frame);
    wait_source_empty(0);
    wait_index(index_of_time(frame.launch) + 2 * slot_length(MOD_BPSK, 0));
    check(dac_monitor[0].pending_frames() == 0, $sformatf("QPSK F=%0d: frames not checked at the DAC",
                                                          1 << old_log2f[n]));
    expect_reg(port_reg(0, PREG_TX_REFUSED), 32'(expected_refused[0]),
               $sformatf("TX_REFUSED after the late frame of another mode (QPSK F=%0d)", 1 << old_log2f[n]));
    enable_port(0, 1'b0, 1'b0);
  end
  check(dac_monitor[0].checked_frames == 6, $sformatf("%0d of 6 frames checked at the DAC",
                                                      dac_monitor[0].checked_frames));
  check(dac_monitor[0].idle_frames == 1, $sformatf("%0d of 1 idle frame checked at the DAC",
                                                   dac_monitor[0].idle_frames));
  check_port_counters(0, 1'b0);
endtask

// Transmit disable in a data frame, with the next frame already committed: the frame
// on the air is sent whole with its closing header, so the receiver confirms and
// delivers it, the committed frame is refused, and STATUS bit 2 stays set until the
// tail has passed. Then a re-enable during the tail, with a frame of another mode at
// the limit E + FLUSH + LEAD (sent) or one sample short of it (refused), a disable
// inside a closing header and one just after its tail.
task automatic test_stream_end_disable();
  /*verilator no_inline_task*/
  longint slot, first, stream_end, limit;
  bit [31:0] data;
  cvt_tb_frame frame;
  watchdog_cycles = 8_000_000;
  reset_dut();
  slot = slot_length(MOD_QPSK, 0);
  configure_port(0, MOD_QPSK, 0);
  channel[0].noise_on = 1;
  channel[0].ebn0_db = 10.0;
  channel[0].delay = uniform(20.0, 200.0);
  channel[0].phase = uniform(0.0, 360.0);
  enable_port(0, 1'b1, 1'b1);
  first = launch_ahead(0, 2);
  queue_stream(0, 7, first);
  wait_source_empty(0);
  stream_end = first + 6 * slot;
  wait_index(index_of_time(first + 5 * slot) + slot / 3);

  // The last frame is on the air and the next one committed
  enable_port(0, 1'b0, 1'b1, 1'b0);
  expected_refused[0]++;
  void'(scoreboard[0].expected.pop_back());
  void'(scoreboard[0].expected_arrival.pop_back());
  read_reg(port_reg(0, PREG_STATUS), data);
  check(data[2] == 1'b1, "STATUS stream bit clear while the last frame is on the air after the disable");
  wait_index(index_of_time(stream_end) + flush_of(MOD_QPSK, 0) - 8);
  read_reg(port_reg(0, PREG_STATUS), data);
  check(data[2] == 1'b1, "STATUS stream bit clear before the tail of the closing header has passed");
  wait_index(index_of_time(stream_end) + flush_of(MOD_QPSK, 0) + 3);
  read_reg(port_reg(0, PREG_STATUS), data);
  check(data[2] == 1'b0, "STATUS stream bit still set after E + FLUSH");
  wait_packets(6 * slot);
  check(scoreboard[0].expected.size() == 0,
        $sformatf("%0d frames of the disabled stream not delivered", scoreboard[0].expected.size()));
  check_port_counters(0, 1'b1);

  // Re-enable during the tail, the next stream at the limit or one sample short.
  // The link is off from here, and with it the check of the DAC power against the
  // noise setting, which would average over other modes.
  channels_on = 1'b0;
  channel[0].noise_on = 0;
  for (int early = 1; early >= 0; early--) begin
    configure_port(0, MOD_QPSK, 0);
    enable_port(0, 1'b1, 1'b0);
    first = launch_ahead(0, 2);
    queue_stream(0, 2, first);
    wait_source_empty(0);
    stream_end = first + 2 * slot;
    wait_index(index_of_time(first + slot) + slot / 2);
    enable_port(0, 1'b0, 1'b0, 1'b0);
    enable_port(0, 1'b1, 1'b0);
    configure_port(0, MOD_BPSK, 1);
    limit = stream_end + flush_of(MOD_QPSK, 0) + lead_of(MOD_BPSK, 1);
    if (early) begin
      frame = refused_frame(0);
      frame.launch = limit - 1;
    end else begin
      frame = new_frame(0, limit);
    end
    queue_frame(frame);
    wait_source_empty(0);
    wait_index(index_of_time(limit) + slot_length(MOD_BPSK, 1) + slot_length(MOD_BPSK, 1) / 2);
    expect_reg(port_reg(0, PREG_TX_REFUSED), 32'(expected_refused[0]),
               $sformatf("TX_REFUSED after a frame %0s the limit after a disable and re-enable",
                         early ? "one sample short of" : "at"));
    enable_port(0, 1'b0, 1'b0);
  end

  // Disable inside a closing header, and just after its tail
  for (int after = 0; after <= 1; after++) begin
    configure_port(0, MOD_OQPSK, 1);
    enable_port(0, 1'b1, 1'b0);
    slot = slot_length(MOD_OQPSK, 1);
    first = launch_ahead(0, 2);
    queue_stream(0, 1, first);
    wait_source_empty(0);
    stream_end = index_of_time(first + slot);
    wait_index(index_of_time(first) + slot / 2);
    set_time(tb_time + 50_000);
    wait_index(stream_end + (after ? flush_of(MOD_OQPSK, 1) + 5 : 20));
    enable_port(0, 1'b0, 1'b0);
  end
  check_port_counters(0, 1'b0);
endtask

// Time set in an idle frame with a frame of another mode armed behind it, inside a
// closing header and inside its tail. The armed frame is refused, the idle frame is
// sent whole with the closing header after it, and the closing header and its tail
// stay whole through the later sets.
task automatic test_stream_end_tset();
  /*verilator no_inline_task*/
  longint slot, first, stream_end;
  cvt_tb_frame frame;
  watchdog_cycles = 6_000_000;
  reset_dut();
  channels_on = 1'b0;
  configure_port(0, MOD_QPSK, 0);
  enable_port(0, 1'b1, 1'b0);
  slot = slot_length(MOD_QPSK, 0);
  first = launch_ahead(0, 2);
  queue_stream(0, 1, first);
  wait_source_empty(0);
  stream_end = index_of_time(first + slot);

  // A BPSK frame taken and armed while the idle frame of slot E is on the air
  configure_port(0, MOD_BPSK, 0);
  frame = refused_frame(0);
  frame.launch = first + slot + slot + slot / 2 + lead_of(MOD_BPSK, 0);
  queue_frame(frame);
  wait_source_empty(0);
  wait_index(stream_end + 100);
  set_time(tb_time + 200_000);

  // Sets inside the closing header at E + slot and inside its tail
  wait_index(stream_end + slot + 20);
  set_time(tb_time + 300_000);
  wait_index(stream_end + slot + flush_of(MOD_QPSK, 0) - 10);
  set_time(tb_time + 400_000);
  wait_index(stream_end + 2 * slot + 2 * flush_of(MOD_QPSK, 0));
  check(dac_monitor[0].closing_headers == 1, $sformatf("%0d of 1 closing header checked at the DAC",
                                                       dac_monitor[0].closing_headers));

  // A new stream after the sets
  configure_port(0, MOD_QPSK, 1);
  first = launch_ahead(0, 2);
  queue_stream(0, 2, first);
  wait_source_empty(0);
  wait_index(index_of_time(first) + 3 * slot_length(MOD_QPSK, 1));
  enable_port(0, 1'b0, 1'b0);
  check(dac_monitor[0].checked_frames == 3, $sformatf("%0d of 3 frames checked at the DAC",
                                                      dac_monitor[0].checked_frames));
  check_port_counters(0, 1'b0);
endtask

// A transmit disable after three words of a packet. The three words are discarded
// and counted as refused, and the five words that the host still presents after the
// enable form a packet of their own, counted as malformed. The next packet is sent.
task automatic test_disable_mid_packet();
  /*verilator no_inline_task*/
  cvt_tb_frame whole, head, rest;
  longint first;
  watchdog_cycles = 2_000_000;
  reset_dut();
  channels_on = 1'b0;
  configure_port(0, MOD_QPSK, 0);
  enable_port(0, 1'b1, 1'b0);
  whole = new_frame(0, 0);
  whole.launch = tb_time + 4 * slot_length(MOD_QPSK, 0);
  head = new_frame(0, whole.launch);
  head.info = whole.info;
  head.length = 3;
  head.no_last = 1'b1;
  rest = new_frame(0, whole.launch);
  rest.info = whole.info;
  rest.length = 5;
  rest.word_offset = 3;
  queue_frame(head);
  wait_source_empty(0);
  repeat (20) @(posedge clk);
  enable_port(0, 1'b0, 1'b0);
  expected_refused[0]++;
  repeat (20) @(posedge clk);
  enable_port(0, 1'b1, 1'b0);
  queue_frame(rest);
  expected_malformed[0]++;
  wait_source_empty(0);
  repeat (40) @(posedge clk);
  expect_reg(port_reg(0, PREG_TX_REFUSED), 32'(expected_refused[0]), "TX_REFUSED after the cut packet");
  expect_reg(port_reg(0, PREG_TX_MALFORMED), 32'(expected_malformed[0]), "TX_MALFORMED after the rest of it");
  first = launch_ahead(0, 2);
  queue_stream(0, 2, first);
  wait_source_empty(0);
  wait_index(index_of_time(first) + 3 * slot_length(MOD_QPSK, 0));
  enable_port(0, 1'b0, 1'b0);
  check(dac_monitor[0].checked_frames == 2, $sformatf("%0d of 2 frames checked at the DAC",
                                                      dac_monitor[0].checked_frames));
  check_port_counters(0, 1'b0);
endtask
