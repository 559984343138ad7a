// Recovery, acquisition and frame error rate tests, included in tb_top

// Recovery bound of the interface specification, in frame slots
localparam int RECOVERY_SLOTS = 12;

// Fixed lock wait of the interface specification after a reset, receive enable or
// loss of lock
localparam int LOCK_WAIT_SYMBOLS = 512;

cvt_tb_frame recovery_frames[$];
int recovery_first_clean[$];
int recovery_last_clean[$];
string recovery_names[$];
bit recovery_busy = 1'b0;
longint recovery_lead = 0;
real recovery_slots = 0.0;
longint recovery_false_lock = -1;
longint recovery_search = -1;
longint recovery_true_lock = -1;
longint recovery_settled = -1;
int recovery_clean_from = -1;

// Samples ahead of a true header at which its cut is decided
localparam longint HEADER_CUT_LEAD = 16 * 4;

// Port 0 in loopback at Eb/N0 10 dB, with a stream of frames held for the recovery checks
task automatic recovery_start(int modulation, int frames, real foff = 0.0);
  /*verilator no_inline_task*/
  reset_dut();
  fresh_models();
  recovery_frames.delete();
  recovery_first_clean.delete();
  recovery_last_clean.delete();
  recovery_names.delete();
  loopback(0, modulation, 0, frames, 10.0);
  channel[0].freq = foff / 4.0;
  for (int n = 0; n < tx_queue[0].size(); n++) recovery_frames.push_back(tx_queue[0][n]);
  scoreboard[0].require_syn_ok = 1'b0;
  scoreboard[0].check_failed_stamps = 1'b0;
  watchdog_cycles = longint'(frames + 12) * slot_length(modulation, 0) * 15 * 2;
  recovery_load(modulation, frames);
endtask

// With recovery_busy the other ports carry clean streams of their own at 16 iterations
// with early termination off. Each is launched a few samples ahead of port 0 over the
// same delay, so every frame of port 0 reaches the decoder just behind three others.
// recovery_lead launches them that many samples earlier still (later when negative).
task automatic recovery_load(int modulation, int frames);
  /*verilator no_inline_task*/
  if (!recovery_busy) return;
  if (NUM_PORTS < 2) begin
    fail("a recovery test with the decoder busy needs the large build");
    return;
  end
  for (int p = 1; p < NUM_PORTS; p++) begin
    configure_port(p, modulation, 0, 16, 1'b0);
    channel[p].noise_on = 1;
    channel[p].ebn0_db = 10.0;
    channel[p].delay = channel[0].delay;
    channel[p].phase = uniform(0.0, 360.0);
    enable_port(p, 1'b1, 1'b1);
    queue_stream(p, frames + 2, recovery_frames[0].launch - 12 * p - recovery_lead);
  end
endtask

// A recovery test with the decoder kept busy by the other ports
task automatic test_rec_busy(string name);
  /*verilator no_inline_task*/
  recovery_busy = 1'b1;
  case (name)
    "barker_payload": fork test_rec_barker_payload(); join
    "freq_far": fork test_rec_freq_far(); join
    "missing_headers": fork test_rec_missing_headers(); join
    default: fail($sformatf("no recovery test %s", name));
  endcase
endtask

// Samples from a receive enable or loss of lock to the end of the lock wait
function automatic longint lock_wait_samples(int modulation, int log2f);
  return longint'(LOCK_WAIT_SYMBOLS) * slot_length(modulation, log2f) / frame_symbols(modulation);
endfunction

// Strobe index at which the reference point of frame n of the stream reaches the ADC
function automatic real recovery_arrival(int n);
  return channel[0].arrival(index_of_time(recovery_frames[n].launch));
endfunction

function automatic longint recovery_at(int n, longint offset);
  return longint'(recovery_arrival(n)) + offset;
endfunction

// A clean signal runs from frame first to frame last of the stream
function automatic void recovery_segment(string name, int first, int last);
  recovery_names.push_back(name);
  recovery_first_clean.push_back(first);
  recovery_last_clean.push_back(last);
  scoreboard[0].allowed_losses += RECOVERY_SLOTS;
endfunction

// Wait for the stream, then judge every clean segment: its first good packet must
// leave by the end of its 12th slot, and every later frame of it must decode.
task automatic recovery_finish(int lock_frames = RECOVERY_SLOTS);
  /*verilator no_inline_task*/
  longint slot = slot_length(tx_mode[0], tx_log2f[0]);
  wait_packets(longint'(recovery_frames.size() + 6) * slot);
  foreach (recovery_names[s]) begin
    int first_id = recovery_frames[recovery_first_clean[s]].id;
    int last_id = recovery_frames[recovery_last_clean[s]].id;
    real deadline = recovery_arrival(recovery_first_clean[s]) + real'(RECOVERY_SLOTS * slot);
    int found = -1;
    int later = 0;
    foreach (scoreboard[0].good_ids[j])
      if (found < 0 && scoreboard[0].good_ids[j] >= first_id && scoreboard[0].good_ids[j] <= last_id) found = j;
    if (found < 0) begin
      fail($sformatf("recovery, %s: no good packet from the %0d frames of the clean signal", recovery_names[s],
                     last_id - first_id + 1));
      continue;
    end
    recovery_slots = (real'(scoreboard[0].good_index[found]) - recovery_arrival(recovery_first_clean[s])) / real'(slot);
    $display("recovery: %s: first good packet is frame %0d of the clean signal, out %.2f slots after its first slot (bound %0d)",
             recovery_names[s], scoreboard[0].good_ids[found] - first_id + 1, recovery_slots, RECOVERY_SLOTS);
    check(real'(scoreboard[0].good_index[found]) <= deadline,
          $sformatf("recovery, %s: first good packet out at sample %0d, after the end of the 12th slot at %.1f",
                    recovery_names[s], scoreboard[0].good_index[found], deadline));
    foreach (scoreboard[0].good_ids[j])
      if (j > found && scoreboard[0].good_ids[j] > scoreboard[0].good_ids[found] && scoreboard[0].good_ids[j] <= last_id)
        later++;
    check(later == last_id - scoreboard[0].good_ids[found],
          $sformatf("recovery, %s: %0d of the %0d frames after the first good one decoded", recovery_names[s], later,
                    last_id - scoreboard[0].good_ids[found]));
  end

  // Only port 0 carries traffic, and the other ports of the large build must stay
  // silent unless they keep the decoder busy, when they must decode every frame
  check(tx_queue[0].size() == 0 && tx_current[0] == null, "frames never taken by the transmit port");
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, p == 0 || recovery_busy);
  check(scoreboard[0].skipped_before_lock <= lock_frames,
        $sformatf("first good frame after %0d frames, allowed %0d", scoreboard[0].skipped_before_lock, lock_frames));
endtask

// Three disturbances of one kind in three places, each followed by 16 clean frames:
// in the middle of a payload, just after a header and inside a header
function automatic longint recovery_offset(int place, int modulation);
  case (place)
    0: return slot_length(modulation, 0) / 2;
    1: return 15 * 4;
    default: return 6 * 4;
  endcase
endfunction

function automatic string recovery_place(int place);
  case (place)
    0: return "in a payload";
    1: return "just after a header";
    default: return "inside a header";
  endcase
endfunction

// A Barker header inside a repeated payload. The search does not verify a header with
// no codeword behind it while a true header is on the air, so we cut the true headers
// until the port has locked on the false one, which repeats in every slot.
// The clean signal starts with the first frame whose header is let through. With an
// idle header in the payload (tb_rec_idle_payload) the false lock starts no frame, and
// only the true headers at another phase can end it.
task automatic test_rec_barker_payload();
  /*verilator no_inline_task*/
  string file_name;
  int fd, false_symbol, repeated, total, loss, synfail;
  bit [31:0] words[6];
  bit [191:0] padded;
  longint slot, enable_at;
  repeated = 20;
  total = repeated + 14;
  slot = slot_length(MOD_QPSK, 0);
  if (!$value$plusargs("barker_payload=%s", file_name)) begin
    fail("no +barker_payload file given");
    return;
  end
  fd = $fopen(file_name, "r");
  if (fd == 0 || $fscanf(fd, "%d\n", false_symbol) != 1 ||
      $fscanf(fd, "%h %h %h %h %h %h\n", words[0], words[1], words[2], words[3], words[4], words[5]) != 6) begin
    fail($sformatf("cannot read the payload file %s", file_name));
    return;
  end
  $fclose(fd);
  foreach (words[w]) padded[w*32+:32] = words[w];

  reset_dut();
  fresh_models();
  recovery_frames.delete();
  recovery_first_clean.delete();
  recovery_last_clean.delete();
  recovery_names.delete();
  watchdog_cycles = cycle + longint'(total + 12) * slot * 15 * 2;
  configure_port(0, MOD_QPSK, 0);
  channel[0].noise_on = 1;
  channel[0].ebn0_db = 10.0;
  channel[0].delay = uniform(20.0, 200.0);
  channel[0].phase = uniform(0.0, 360.0);

  // The transmit half runs alone, but the scoreboard already expects every frame
  write_reg(port_reg(0, PREG_CTRL), 32'h1);
  tx_enabled[0] = 1'b1;
  rx_listening[0] = 1'b1;
  queue_stream(0, total, launch_ahead(0, 2));
  for (int n = 0; n < tx_queue[0].size(); n++) begin
    if (n < repeated) tx_queue[0][n].info = padded[INFO_BITS-1:0];
    recovery_frames.push_back(tx_queue[0][n]);
  end
  recovery_load(MOD_QPSK, total);
  scoreboard[0].require_syn_ok = 1'b0;
  scoreboard[0].check_failed_stamps = 1'b0;

  // The lock wait after the enable ends about 30 symbols after the true header of
  // frame 3, so the false header of frame 3 comes first
  enable_at = recovery_at(3, 30 * 4) - lock_wait_samples(MOD_QPSK, 0);
  wait_samples(enable_at - strobe_index);
  write_reg(port_reg(0, PREG_CTRL), 32'h3);
  $display("tb_top: receive half enabled at sample %0d, false header at payload symbol %0d", strobe_index,
           false_symbol - 13);
  recovery_poll_lock(20 * slot, 1'b1);
  if (recovery_clean_from < 0) begin
    fail("the port never locked while the true headers were cut");
    recovery_clean_from = total - 1;
  end
  $display("tb_top: true headers cut up to frame %0d, clean signal from frame %0d", recovery_clean_from - 1,
           recovery_clean_from);
  recovery_segment("repeated payload with a false header in it", recovery_clean_from, total - 1);
  scoreboard[0].allowed_losses += recovery_clean_from;
  recovery_finish(total);
  read_counter(0, PREG_RX_LOSS, loss);
  read_counter(0, PREG_DEC_SYNFAIL, synfail);
  $display("tb_top: %0d losses of lock and %0d failed packets on the way", loss, synfail);

  // The case itself: a lock on the false header, a loss of it, and a lock on the
  // true header after that. The two locks are told apart by their phase in the
  // slot, which must differ by the false header's offset, within two symbols.
  check(loss >= 1, "no loss of lock, so the port never locked on the false header");
  if (recovery_false_lock < 0 || recovery_search < 0 || recovery_true_lock < 0) begin
    fail($sformatf("lock %0d, search %0d, lock %0d: no false lock, return to search and true lock seen",
                   recovery_false_lock, recovery_search, recovery_true_lock));
  end else begin
    longint apart = ((recovery_false_lock - recovery_true_lock) % slot + slot) % slot;
    $display("tb_top: false lock at %0d, search at %0d, wait over at %0d, true lock at %0d, %.2f slots after the wait",
             recovery_false_lock, recovery_search, recovery_settled, recovery_true_lock,
             real'(recovery_true_lock - recovery_settled) / real'(slot));
    $display("tb_top: the two locks lie %0d samples apart in the slot", apart);
    check(apart >= 4 * (false_symbol - 2) && apart <= 4 * (false_symbol + 2),
          $sformatf("the two locks lie %0d samples apart in the slot, the false header %0d", apart, 4 * false_symbol));
  end
endtask

// Port 0's lock state from its STATUS register, read back to back from the receive
// enable until the lock that follows the first return to search. The end of the
// settling wait after that return is an internal measure, so it is taken from the
// frame synchronizer itself.
//
// With cut_headers the signal of every true header is cut until the first lock shows,
// from a symbol before its reference point to 13 symbols after. We keep each cut
// under 16 symbols because a longer one out of lock restarts the loops when the
// signal returns. recovery_clean_from is the first frame let through whole.
task automatic recovery_poll_lock(longint limit_samples, bit cut_headers = 1'b0);
  /*verilator no_inline_task*/
  bit [31:0] data;
  int last = 0;
  int next_cut = 0;
  longint stop = strobe_index + limit_samples;
  recovery_false_lock = -1;
  recovery_search = -1;
  recovery_true_lock = -1;
  recovery_settled = -1;
  recovery_clean_from = cut_headers ? -1 : 0;
  while (strobe_index < stop && recovery_true_lock < 0) begin
    read_reg(port_reg(0, PREG_STATUS), data);
    if (data[1:0] == 2 && last != 2) begin
      if (recovery_search < 0) recovery_false_lock = strobe_index;
      else recovery_true_lock = strobe_index;
    end
    if (data[1:0] != 2 && last == 2 && recovery_search < 0) recovery_search = strobe_index;
    if (recovery_search >= 0 && recovery_settled < 0 && u_dut.g_port[0].u_rx.u_fsync.u_settle.settled === 1'b1)
      recovery_settled = strobe_index;
    last = int'(data[1:0]);

    // Next true header
    while (recovery_clean_from < 0 && next_cut < recovery_frames.size() &&
           strobe_index >= recovery_at(next_cut, -HEADER_CUT_LEAD)) begin
      if (recovery_false_lock >= 0) begin
        recovery_clean_from = next_cut;
      end else begin
        channel[0].gap_at.push_back(recovery_at(next_cut, -4));
        channel[0].gap_length.push_back(14 * 4);
        next_cut++;
      end
    end
  end
endtask

// The false-header case of the recovery bound with the true header late: the fourth
// failed frame is decoded so that the lock wait after the loss ends just after a true
// header, and the port locks only at the next one, almost a slot later. The three
// other ports keep the decoder busy. Their frames are launched 162 to 206 samples
// ahead of port 0's, so their jobs come just before port 0's true frames close and
// delay them. Port 0's false frames, with the false header at payload symbol 19,
// close after those jobs and decode at once. A false frame kept waiting would move
// the end of the wait past the true header, so these leads put the decoder lag on
// the true frames. The lock is read from STATUS, so a change of the decoding time or
// of the lock wait that moves the end of the wait off the true header fails the test.
task automatic test_rec_barker_late_true();
  /*verilator no_inline_task*/
  longint slot = slot_length(MOD_QPSK, 0);
  longint leads[] = '{150, 170};
  real late, latest = 0.0, slowest = 0.0;
  if (NUM_PORTS < 2) begin
    fail("the late true header needs the large build");
    return;
  end
  recovery_busy = 1'b1;
  foreach (leads[n]) begin
    recovery_lead = leads[n];
    test_rec_barker_payload();
    if (recovery_search < 0 || recovery_true_lock < 0 || recovery_settled < 0) begin
      fail($sformatf("lead %0d: no return to search, end of the wait and lock seen", leads[n]));
      continue;
    end
    late = real'(recovery_true_lock - recovery_settled) / real'(slot);
    $display("tb_top: lead %0d: false lock at %0d, search at %0d, wait over at %0d, lock %.2f slots after the wait, recovery %.2f slots",
             leads[n], recovery_false_lock, recovery_search, recovery_settled, late, recovery_slots);
    if (late > latest) latest = late;
    if (recovery_slots > slowest) slowest = recovery_slots;
  end
  $display("tb_top: latest lock after the wait %.2f slots, slowest recovery %.2f slots (bound %0d)", latest, slowest,
           RECOVERY_SLOTS);
  check(latest >= 0.85, $sformatf("no run put the first true header after the wait, latest %.2f slots", latest));
endtask

task automatic test_rec_rotation();
  /*verilator no_inline_task*/
  int frames = 6 + 3 * 16;
  recovery_start(MOD_QPSK, frames);
  recovery_segment("acquisition", 0, 5);
  for (int place = 0; place < 3; place++) begin
    int hit = 6 + 16 * place;
    channel[0].slips_at.push_back(recovery_at(hit, recovery_offset(place, MOD_QPSK)));
    channel[0].slips_degrees.push_back((place == 1) ? -90.0 : 90.0);
    // The header after the rotation lies a quarter turn from the held one, so it
    // counts as missing for the frame before it, which may leave unconfirmed
    scoreboard[0].allowed_unconf++;
    recovery_segment($sformatf("90 degree rotation %s", recovery_place(place)), hit + 1, hit + 15);
  end
  recovery_finish();
endtask

// OQPSK with the delay jumping by half a symbol, which swaps the rail pairing
task automatic test_rec_oqpsk_pairing();
  /*verilator no_inline_task*/
  int frames = 6 + 3 * 16;
  recovery_start(MOD_OQPSK, frames);
  recovery_segment("acquisition", 0, 5);
  for (int place = 0; place < 3; place++) begin
    int hit = 6 + 16 * place;
    channel[0].jump_at.push_back(recovery_at(hit, recovery_offset(place, MOD_OQPSK)));
    channel[0].jump_size.push_back((place == 1) ? -2 : 2);
    recovery_segment($sformatf("half-symbol delay jump %s", recovery_place(place)), hit + 1, hit + 15);
  end
  recovery_finish();
endtask

// Locked at -1% of the symbol rate, the carrier steps to +1% and back
task automatic test_rec_freq_far();
  /*verilator no_inline_task*/
  int frames = 8 + 2 * 16;
  recovery_start(MOD_OQPSK, frames, -0.01);
  recovery_segment("acquisition at -1%", 0, 7);
  // The frames that the steps fail may leave unconfirmed, since the headers next to
  // them correlate too little at the held rotation while the carrier turns. A failed
  // packet claims no payload, so any number may; a good one may not.
  scoreboard[0].allowed_unconf_failed = frames;
  for (int step = 0; step < 2; step++) begin
    int hit = 8 + 16 * step;
    channel[0].freq_step_at.push_back(recovery_at(hit, recovery_offset(0, MOD_OQPSK)));
    channel[0].freq_step.push_back((step == 0 ? 0.02 : -0.02) / 4.0);
    recovery_segment(step == 0 ? "step from -1% to +1%" : "step from +1% to -1%", hit + 1, hit + 15);
  end
  recovery_finish();
endtask

// Locked at -1%, the carrier visits -5% for two slots to pull the coarse estimate
// far off, and comes back to -1%
task automatic test_rec_freq_transient();
  /*verilator no_inline_task*/
  int frames = 8 + 3 + 16;
  recovery_start(MOD_OQPSK, frames, -0.01);
  recovery_segment("acquisition at -1%", 0, 7);
  channel[0].freq_step_at.push_back(recovery_at(8, recovery_offset(0, MOD_OQPSK)));
  channel[0].freq_step.push_back(-0.04 / 4.0);
  channel[0].freq_step_at.push_back(recovery_at(10, recovery_offset(0, MOD_OQPSK)));
  channel[0].freq_step.push_back(0.04 / 4.0);
  scoreboard[0].allowed_losses += 3;
  // A failed packet of the transient may leave unconfirmed, as in test_rec_freq_far
  scoreboard[0].allowed_unconf_failed = frames;
  recovery_segment("back to -1% after two slots at -5%", 11, frames - 1);
  recovery_finish();
endtask

task automatic test_rec_slip180();
  /*verilator no_inline_task*/
  int frames = 6 + 3 * 16;
  recovery_start(MOD_QPSK, frames);
  recovery_segment("acquisition", 0, 5);
  for (int place = 0; place < 3; place++) begin
    int hit = 6 + 16 * place;
    channel[0].slips_at.push_back(recovery_at(hit, recovery_offset(place, MOD_QPSK)));
    channel[0].slips_degrees.push_back(180.0);
    recovery_segment($sformatf("180 degree slip %s", recovery_place(place)), hit + 1, hit + 15);
  end
  recovery_finish();
endtask

// A 180 degree slip just after a header, and the next header taken off the air, so
// the inverted payload is not judged by the header after it
task automatic test_rec_slip_missing_header();
  /*verilator no_inline_task*/
  int frames = 6 + 2 * 16;
  recovery_start(MOD_QPSK, frames);
  recovery_segment("acquisition", 0, 5);
  for (int round = 0; round < 2; round++) begin
    int hit = 6 + 16 * round;
    channel[0].slips_at.push_back(recovery_at(hit, recovery_offset(1, MOD_QPSK)));
    channel[0].slips_degrees.push_back(180.0);
    channel[0].gap_at.push_back(recovery_at(hit + 1, -16));
    channel[0].gap_length.push_back(12 * 4 + 32);
    scoreboard[0].allowed_losses += 2;
    recovery_segment($sformatf("180 degree slip just after a header, next header missing (%0d)", round + 1), hit + 2,
                     hit + 15);
  end
  recovery_finish();
endtask

// A 180 degree slip just after a header, and the next two headers taken off the air.
// The slipped frame is handed on unconfirmed at the second missing header, so it
// can leave with its complement payload and SYN_OK, and must carry UNCONF.
task automatic test_rec_slip_two_missing();
  /*verilator no_inline_task*/
  int frames = 6 + 2 * 16;
  int unconfirmed;
  recovery_start(MOD_QPSK, frames);
  recovery_segment("acquisition", 0, 5);
  scoreboard[0].unconf_complement_ok = 1'b1;
  for (int round = 0; round < 2; round++) begin
    int hit = 6 + 16 * round;
    channel[0].slips_at.push_back(recovery_at(hit, recovery_offset(1, MOD_QPSK)));
    channel[0].slips_degrees.push_back(180.0);
    for (int gap = 1; gap <= 2; gap++) begin
      channel[0].gap_at.push_back(recovery_at(hit + gap, -16));
      channel[0].gap_length.push_back(12 * 4 + 32);
    end
    scoreboard[0].allowed_losses += 2;
    scoreboard[0].allowed_unconf += 1;
    recovery_segment($sformatf("180 degree slip just after a header, next two headers missing (%0d)", round + 1),
                     hit + 3, hit + 15);
  end
  recovery_finish();
  read_counter(0, PREG_RX_UNCONFIRMED, unconfirmed);
  $display("tb_top: %0d packets with UNCONF, %0d of them the complement of a frame sent, RX_UNCONFIRMED %0d",
           scoreboard[0].unconf_seen, scoreboard[0].unconf_complements, unconfirmed);
  // A slipped frame may also fail its syndrome, where the slip leaves bit errors
  check(scoreboard[0].unconf_seen == 2,
        $sformatf("%0d packets with UNCONF for the 2 slipped frames", scoreboard[0].unconf_seen));
  check(unconfirmed == 2, $sformatf("RX_UNCONFIRMED %0d, expected 2", unconfirmed));
endtask

// A 180 degree slip just after the header of the last frame of a stream. The time
// set after that header ends the stream, so only the closing header follows the
// frame. It shows the half turn, so the frame is discarded and its inverted
// payload never leaves with SYN_OK. RX_LOSS counts the discard and then the loss
// of lock after the closing header.
task automatic test_rec_slip_last_frame();
  /*verilator no_inline_task*/
  longint slot, last_launch;
  watchdog_cycles = 4_000_000;
  reset_dut();
  slot = slot_length(MOD_QPSK, 0);
  loopback(0, MOD_QPSK, 0, 8, 10.0);
  last_launch = tx_queue[0][$].launch;
  channel[0].slips_at.push_back(longint'(channel[0].arrival(index_of_time(last_launch))) +
                                recovery_offset(1, MOD_QPSK));
  channel[0].slips_degrees.push_back(180.0);
  wait_samples(index_of_time(last_launch) + longint'(channel[0].delay) + 2 - strobe_index);
  set_time(tb_time + 1_000_000);
  scoreboard[0].allowed_tset = 1;
  scoreboard[0].allowed_losses = 2;
  // A new stream in the new time base, whose frames must decode
  wait_samples(4 * slot);
  scoreboard[0].started = 1'b0;
  queue_stream(0, 6, launch_ahead(0, 2));
  wait_packets(10 * slot);

  // Only port 0 carries traffic, and the other ports of the large build must stay silent
  check(tx_queue[0].size() == 0 && tx_current[0] == null, "frames never taken by the transmit port");
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, p == 0);
  check(scoreboard[0].skipped_before_lock <= 4,
        $sformatf("first good frame after %0d frames, allowed 4", scoreboard[0].skipped_before_lock));
endtask

// The noise is set for 10 dB at the low level, so both levels are clean
task automatic test_rec_step20();
  /*verilator no_inline_task*/
  int frames = 6 + 2 * 16;
  recovery_start(MOD_QPSK, frames);
  channel[0].gain = 0.1;
  recovery_segment("acquisition", 0, 5);
  // A failed packet claims no payload, so it may carry UNCONF in any number
  scoreboard[0].allowed_unconf_failed = frames;
  for (int step = 0; step < 2; step++) begin
    int hit = 6 + 16 * step;
    channel[0].step_at.push_back(recovery_at(hit, recovery_offset(step == 0 ? 0 : 2, MOD_QPSK)));
    channel[0].step_db.push_back(step == 0 ? 20.0 : -20.0);
    // A header 20 dB below its frame's payload has no signal by the receive rules, and
    // after the step up the loops may take the next header a quarter turn off, so the
    // frame before either header may be handed on unconfirmed
    scoreboard[0].allowed_unconf += 1;
    recovery_segment(step == 0 ? "20 dB step up in a payload" : "20 dB step down inside a header", hit + 1, hit + 15);
  end
  recovery_finish();
endtask

// The signal leaves the ADC for 6 slots and later for 20, with the noise still there
task automatic test_rec_midstream_loss();
  /*verilator no_inline_task*/
  int gaps[2] = '{6, 20};
  int hit = 6;
  int frames = 6 + 6 + 16 + 20 + 16 + 2;
  longint slot = slot_length(MOD_QPSK, 0);
  recovery_start(MOD_QPSK, frames);
  recovery_segment("acquisition", 0, 5);
  foreach (gaps[g]) begin
    channel[0].gap_at.push_back(recovery_at(hit, slot / 2));
    channel[0].gap_length.push_back(longint'(gaps[g]) * slot);
    scoreboard[0].allowed_losses += gaps[g] + 1;
    // The frame before the gap is handed on unconfirmed at its second missing header
    scoreboard[0].allowed_unconf += 1;
    recovery_segment($sformatf("signal back after %0d slots", gaps[g]), hit + gaps[g] + 1, hit + gaps[g] + 16);
    hit += gaps[g] + 17;
  end
  recovery_finish();
  check(scoreboard[0].unconf_seen == 2, $sformatf("%0d packets with UNCONF, expected 2", scoreboard[0].unconf_seen));
endtask

// Signal A at +2% of the symbol rate is on the air when the receive half is enabled and
// stops at the end of the 512-symbol lock wait, so the coarse loop holds A but the port
// never locks to it. A gap then runs to the next frame, from which signal B at -1% goes
// on at the same power. The port has to restart its loops by itself, which is not a
// loss of lock.
task automatic test_rec_unlocked_far();
  /*verilator no_inline_task*/
  int frames = 34;
  int first_b = 0;
  int losses, synfail;
  longint slot = slot_length(MOD_OQPSK, 0);
  longint cut;
  reset_dut();
  fresh_models();
  recovery_frames.delete();
  recovery_first_clean.delete();
  recovery_last_clean.delete();
  recovery_names.delete();
  watchdog_cycles = longint'(frames + 12) * slot * 15 * 2;
  configure_port(0, MOD_OQPSK, 0);
  channel[0].noise_on = 1;
  channel[0].ebn0_db = 10.0;
  channel[0].delay = uniform(20.0, 200.0);
  channel[0].phase = uniform(0.0, 360.0);
  channel[0].freq = 0.02 / 4.0;

  // The transmit half runs alone for a slot of signal A, with the scoreboard listening
  write_reg(port_reg(0, PREG_CTRL), 32'h1);
  tx_enabled[0] = 1'b1;
  rx_listening[0] = 1'b1;
  queue_stream(0, frames, launch_ahead(0, 2));
  for (int n = 0; n < tx_queue[0].size(); n++) recovery_frames.push_back(tx_queue[0][n]);
  scoreboard[0].require_syn_ok = 1'b0;
  scoreboard[0].check_failed_stamps = 1'b0;
  wait_samples(recovery_at(1, 0) - strobe_index);
  write_reg(port_reg(0, PREG_CTRL), 32'h3);

  // Signal A ends with the lock wait, signal B starts with the next whole frame
  cut = strobe_index + 512 * 4;
  while (recovery_at(first_b, -8) <= cut) first_b++;
  channel[0].gap_at.push_back(cut);
  channel[0].gap_length.push_back(recovery_at(first_b, -8) - cut);
  channel[0].freq_step_at.push_back(cut);
  channel[0].freq_step.push_back(-0.03 / 4.0);
  $display("tb_top: receive half enabled at sample %0d, signal A cut at sample %0d, signal B from frame %0d",
           strobe_index, cut, first_b);
  recovery_segment("signal B at -1% after an unlocked port held signal A at +2%", first_b, frames - 1);
  scoreboard[0].allowed_losses += first_b;
  recovery_finish(first_b + RECOVERY_SLOTS);

  // A lock to signal B before the restart may end after four failed frames, which
  // counts. A restart counted as a loss would show without the failures.
  read_counter(0, PREG_RX_LOSS, losses);
  read_counter(0, PREG_DEC_SYNFAIL, synfail);
  check(losses * 4 <= synfail, $sformatf("RX_LOSS %0d with DEC_SYNFAIL %0d: a loss without four failed frames",
                                         losses, synfail));
endtask

// Frames whose payload is turned by 180 degrees over symbols 30 to 69, which the
// phase and timing loops do not see. Three failures with a good frame after them,
// three times, keep the lock. Four in a row end it exactly once.
task automatic test_rec_failure_count();
  /*verilator no_inline_task*/
  int failing[$] = '{8, 9, 10, 12, 13, 14, 16, 17, 18, 28, 29, 30, 31};
  int frames = 48;
  int loss;
  int wrong = 0;
  bit [FRAME_BITS-1:0] pattern;
  bit [31:0] data;
  longint slot = slot_length(MOD_QPSK, 0);

  // The flipped bits must not form a codeword
  pattern = '0;
  for (int m = 30; m < 70; m++) pattern[2*m+:2] = 2'b11;
  check(cvt_tb_code::syndrome_weight(pattern[CODE_BITS-1:0], CODE_BITS) > 0,
        "the payload turn leaves a codeword, so it cannot make a frame fail");

  recovery_start(MOD_QPSK, frames);
  recovery_segment("acquisition", 0, 7);
  foreach (failing[n]) begin
    channel[0].slips_at.push_back(recovery_at(failing[n], (13 + 30) * 4 - 2));
    channel[0].slips_degrees.push_back(180.0);
    channel[0].slips_at.push_back(recovery_at(failing[n], (13 + 70) * 4 - 2));
    channel[0].slips_degrees.push_back(-180.0);
  end
  scoreboard[0].allowed_losses += failing.size();
  recovery_segment("after four failures in a row", 32, frames - 1);

  // Before the results of the four in a row: the lock held
  wait_samples(recovery_at(28, slot / 2) - strobe_index);
  read_counter(0, PREG_RX_LOSS, loss);
  check(loss == 0, $sformatf("%0d losses of lock from failures with good frames between them", loss));
  read_reg(port_reg(0, PREG_STATUS), data);
  check(data[1:0] == 2'd2, $sformatf("lock state %0d after failures with good frames between them", data[1:0]));
  foreach (recovery_frames[n]) begin
    int seen = 0;
    if (n != 11 && n != 15 && (n < 19 || n > 27)) continue;
    foreach (scoreboard[0].good_ids[j]) if (scoreboard[0].good_ids[j] == recovery_frames[n].id) seen++;
    check(seen == 1, $sformatf("good frame %0d between failures decoded good %0d times", n, seen));
  end

  recovery_finish();
  read_counter(0, PREG_RX_LOSS, loss);
  check(loss == 1, $sformatf("%0d losses of lock after four failures in a row, expected 1", loss));
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_LOSS], "IRQ_STATUS LOSS not set after four failures in a row");
  foreach (scoreboard[0].good_ids[j])
    foreach (failing[n]) if (scoreboard[0].good_ids[j] == recovery_frames[failing[n]].id) wrong++;
  check(wrong == 0, $sformatf("%0d turned frames decoded good, so they did not fail", wrong));
endtask

// Headers taken off the air, with the noise kept: two in a row keep the lock, three
// in a row end it once
task automatic test_rec_missing_headers();
  /*verilator no_inline_task*/
  int blanked[$] = '{8, 9, 20, 21, 22};
  int frames = 40;
  int loss;
  bit [31:0] data;
  longint slot = slot_length(MOD_QPSK, 0);
  recovery_start(MOD_QPSK, frames);
  recovery_segment("acquisition", 0, 7);
  foreach (blanked[n]) begin
    channel[0].gap_at.push_back(recovery_at(blanked[n], -16));
    channel[0].gap_length.push_back(12 * 4 + 32);
  end
  scoreboard[0].allowed_losses += blanked.size();
  // Frames 7 and 19 are handed on unconfirmed at their second missing header
  scoreboard[0].allowed_unconf = 2;
  recovery_segment("after two missing headers", 10, 19);
  recovery_segment("after three missing headers", 23, frames - 1);

  wait_samples(recovery_at(11, slot / 2) - strobe_index);
  read_counter(0, PREG_RX_LOSS, loss);
  check(loss == 0, $sformatf("%0d losses of lock after two missing headers", loss));
  read_reg(port_reg(0, PREG_STATUS), data);
  check(data[1:0] == 2'd2, $sformatf("lock state %0d after two missing headers", data[1:0]));

  recovery_finish();
  read_counter(0, PREG_RX_LOSS, loss);
  check(loss == 1, $sformatf("%0d losses of lock after three missing headers in a row, expected 1", loss));
  check(scoreboard[0].unconf_seen == 2, $sformatf("%0d packets with UNCONF, expected 2", scoreboard[0].unconf_seen));
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_LOSS], "IRQ_STATUS LOSS not set after three missing headers");
endtask

// Port 0 counters and lock state, printed to help find the cause of a miss
task automatic recovery_counters(string prefix);
  /*verilator no_inline_task*/
  int rx_frames, decoded, synfail, losses;
  bit [31:0] status;
  read_counter(0, PREG_RX_FRAMES, rx_frames);
  read_counter(0, PREG_DEC_FRAMES, decoded);
  read_counter(0, PREG_DEC_SYNFAIL, synfail);
  read_counter(0, PREG_RX_LOSS, losses);
  read_reg(port_reg(0, PREG_STATUS), status);
  $display("%s: packets %0d, RX_FRAMES %0d, DEC_FRAMES %0d, DEC_SYNFAIL %0d, RX_LOSS %0d, lock state %0d", prefix,
           scoreboard[0].received, rx_frames, decoded, synfail, losses, status[1:0]);
endtask

// Acquisition at 6 dB, OQPSK F = 1, 20 trials at one carrier offset. A trial counts
// when its first good frame is one of the first eight frames sent.
task automatic test_acquisition_short(real foff);
  /*verilator no_inline_task*/
  int trials = 20;
  int in_target = 0;
  longint slot = slot_length(MOD_OQPSK, 0);
  void'($value$plusargs("trials=%d", trials));
  watchdog_cycles = longint'(trials) * 14 * slot * 15;
  sim_modulation = MOD_OQPSK;
  sim_phase = -1.0;
  for (int trial = 0; trial < trials; trial++) begin
    real eighth;
    int frame_number;
    string link_text;
    reset_dut();
    fresh_models();
    sim_link(0, 10, 6.0, -1.0, 0.0, foff, link_text);
    scoreboard[0].require_syn_ok = 1'b0;
    scoreboard[0].check_failed_stamps = 1'b0;
    scoreboard[0].stamp_bound = 1e9;
    scoreboard[0].allowed_losses = 10;
    // At 6 dB noise can hide two headers in a row, and the failed frame before them
    // then leaves unconfirmed, as the receive rules give; a good frame may not
    scoreboard[0].allowed_unconf_failed = 10;
    eighth = channel[0].arrival(index_of_time(tx_queue[0][7].launch));
    while (!scoreboard[0].started && real'(strobe_index) < eighth + real'(3 * slot)) wait_samples(64);
    frame_number = scoreboard[0].started ? scoreboard[0].skipped_before_lock + 1 : -1;
    if (frame_number < 0 || frame_number > 8) recovery_counters("acq");
    if (frame_number > 0 && frame_number <= 8) in_target++;
    $display("acq: trial %0d: %s: %s", trial, link_text,
             frame_number > 0 ? $sformatf("first good frame is frame %0d", frame_number) :
                                "no good frame within eight frames");
    enable_port(0, 1'b0, 1'b0);
  end
  $display("acq: %0d of %0d trials decoded within eight frames, target at least 95%%", in_target, trials);
  check(in_target * 100 >= 95 * trials, $sformatf("acquisition: %0d of %0d trials within eight frames", in_target,
                                                     trials));
endtask

// Frame error rate of OQPSK F = 1 at the model's 1e-2 point plus 0.3 dB
task automatic test_fer_short();
  /*verilator no_inline_task*/
  real ebn0 = 4.15;
  int frames = 300;
  int frames_seen, errors_seen;
  string link_text;
  void'($value$plusargs("fer_frames=%d", frames));
  watchdog_cycles = longint'(frames + 16) * slot_length(MOD_OQPSK, 0) * 15 * 2;
  sim_modulation = MOD_OQPSK;
  sim_phase = -1.0;
  reset_dut();
  fresh_models();
  sim_link(0, frames + 4, ebn0, -1.0, 0.0, 0.0, link_text);
  scoreboard[0].require_syn_ok = 1'b0;
  scoreboard[0].stamp_bound = 1e9;
  scoreboard[0].allowed_losses = frames;
  wait_packets(longint'(frames + 8) * slot_length(MOD_OQPSK, 0));
  recovery_counters("fer");
  frames_seen = frames + 4 - scoreboard[0].skipped_before_lock;
  errors_seen = frames_seen - scoreboard[0].received_ok;
  $display("fer: %s: %0d frame errors in %0d frames after the first good one, FER %.4g (limit 0.01)", link_text,
           errors_seen, frames_seen, real'(errors_seen) / frames_seen);
  check(scoreboard[0].started, "fer: no good frame at all");
  check(scoreboard[0].skipped_before_lock <= 8,
        $sformatf("fer: first good frame after %0d frames", scoreboard[0].skipped_before_lock));
  check(real'(errors_seen) <= 0.01 * real'(frames_seen),
        $sformatf("fer: %0d errors in %0d frames, above 1e-2", errors_seen, frames_seen));
endtask
