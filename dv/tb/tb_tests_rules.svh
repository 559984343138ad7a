// Top-level tests of the receive and register rules that flight software relies on, included in tb_top

task automatic run_rules_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tb_rules_regs": `TB_TEST_FORK(rules_regs())
    "tb_rules_rx_sequence": `TB_TEST_FORK(rules_rx_sequence())
    "tb_rules_missing_header": `TB_TEST_FORK(rules_missing_header())
    "tb_rules_silent_slots": `TB_TEST_FORK(rules_silent_slots())
    "tb_rules_decision_latency": `TB_TEST_FORK(rules_decision_latency())
    "tb_rules_tset_point": `TB_TEST_FORK(rules_tset_point())
    "tb_rules_commit_wait": `TB_TEST_FORK(rules_commit_wait())
    "tb_rules_recovery_start": `TB_TEST_FORK(rules_recovery_start())
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

// Decoded packets per port, with the sample of their first word
int rules_seq[NUM_PORTS][$];
bit rules_tset[NUM_PORTS][$];
bit rules_ok[NUM_PORTS][$];
bit rules_unconf[NUM_PORTS][$];
bit [31:0] rules_status[NUM_PORTS][$];
real rules_stamp[NUM_PORTS][$];
longint rules_out_index[NUM_PORTS][$];
bit [INFO_BITS-1:0] rules_info[NUM_PORTS][$];
bit [31:0] rules_words[RX_WORDS];
int rules_beat = 0;
longint rules_first_word_index = 0;

function automatic void rules_record(int p);
  bit [191:0] payload;
  for (int w = 0; w < 6; w++) payload[w*32+:32] = rules_words[6+w];
  rules_seq[p].push_back(int'(rules_words[0][31:16]));
  rules_tset[p].push_back(rules_words[0][10]);
  rules_ok[p].push_back(rules_words[0][9]);
  rules_unconf[p].push_back(rules_words[0][11]);
  rules_status[p].push_back(rules_words[0]);
  rules_stamp[p].push_back(real'({rules_words[3], rules_words[2]}) + real'(rules_words[1][15:0]) / 65536.0);
  rules_out_index[p].push_back(rules_first_word_index);
  rules_info[p].push_back(payload[INFO_BITS-1:0]);
endfunction

always @(posedge clk) begin
  if (m_axis_rx_tvalid === 1'b1 && m_axis_rx_tready) begin
    if (rules_beat == 0) rules_first_word_index = strobe_index - 1;
    if (rules_beat < RX_WORDS) rules_words[rules_beat] = m_axis_rx_tdata;
    rules_beat++;
    if (m_axis_rx_tlast === 1'b1) begin
      if (rules_beat == RX_WORDS && m_axis_rx_tid < NUM_PORTS) rules_record(int'(m_axis_rx_tid));
      rules_beat = 0;
    end
  end
end

// Frames queued by these tests, with the strobe index at which their reference
// point reaches the ADC of the receiving port
cvt_tb_frame rules_frames[NUM_PORTS][$];
real rules_arrival[NUM_PORTS][$];

function automatic void rules_clear();
  for (int p = 0; p < NUM_PORTS; p++) begin
    rules_seq[p].delete();
    rules_tset[p].delete();
    rules_ok[p].delete();
    rules_unconf[p].delete();
    rules_status[p].delete();
    rules_stamp[p].delete();
    rules_out_index[p].delete();
    rules_info[p].delete();
    rules_frames[p].delete();
    rules_arrival[p].delete();
  end
endfunction

task automatic rules_stream(int port, int receiver, int count, longint first_launch, int slots_apart = 1);
  /*verilator no_inline_task*/
  int start = tx_queue[port].size();
  queue_stream(port, count, first_launch, slots_apart);
  for (int n = start; n < tx_queue[port].size(); n++) begin
    rules_frames[receiver].push_back(tx_queue[port][n]);
    rules_arrival[receiver].push_back(channel[receiver].arrival(index_of_time(tx_queue[port][n].launch)));
  end
endtask

// Frame of a packet, by its payload; -1 if none
function automatic int rules_frame_of(int p, int packet);
  for (int k = 0; k < rules_frames[p].size(); k++) if (rules_frames[p][k].info == rules_info[p][packet]) return k;
  return -1;
endfunction

// Packet of a frame; -1 if it was not delivered
function automatic int rules_packet_of(int p, int k);
  for (int j = 0; j < rules_info[p].size(); j++) if (rules_info[p][j] == rules_frames[p][k].info) return j;
  return -1;
endfunction

task automatic rules_link(int port, int modulation, int log2f, int max_iter = 16, bit et = 1'b1);
  /*verilator no_inline_task*/
  configure_port(port, modulation, log2f, max_iter, et);
  if (!et) begin
    scoreboard[port].change_time = 0.0;
    scoreboard[port].change_iterations = max_iter;
  end
  channel[port].noise_on = 1;
  channel[port].ebn0_db = 10.0;
  channel[port].delay = uniform(20.0, 200.0);
  channel[port].phase = uniform(0.0, 360.0);
endtask

// End of a run with one port in use: its counters against the scoreboard, its first
// good frame, and no packet from the other ports of the large build
task automatic rules_finish(int port, int lock_frames);
  /*verilator no_inline_task*/
  check(tx_queue[port].size() == 0 && tx_current[port] == null,
        $sformatf("port %0d: %0d frames never taken by the transmit port", port,
                  tx_queue[port].size() + (tx_current[port] != null)));
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, p == port);
  check(scoreboard[port].skipped_before_lock <= lock_frames,
        $sformatf("port %0d: first good frame after %0d frames, allowed %0d", port,
                  scoreboard[port].skipped_before_lock, lock_frames));
endtask

// RX_FRAMES counts every number given since reset
task automatic rules_check_count(int port, int rx_frames);
  /*verilator no_inline_task*/
  int last = (rules_seq[port].size() > 0) ? rules_seq[port][$] : -1;
  check(last >= 0 && rx_frames == last + 1, $sformatf("RX_FRAMES %0d, last sequence number %0d", rx_frames, last));
endtask

task automatic rules_lock_state(int port, output int state);
  /*verilator no_inline_task*/
  bit [31:0] data;
  read_reg(port_reg(port, PREG_STATUS), data);
  state = int'(data[1:0]);
endtask

// IRQ_ENABLE holds bits of present ports only. A write without byte strobes to
// COMMIT commits nothing and one to TSET_HI requests no time set, while byte 0 alone
// is enough for either.
task automatic rules_regs();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  bit [31:0] enables, low, high;
  bit [1:0] resp;
  longint at_edge, value;
  watchdog_cycles = 1_500_000;
  reset_dut();
  rules_clear();
  channels_on = 1'b0;

  // IRQ_ENABLE, whole and byte by byte
  enables = 32'h3 << IRQ_PPS;
  for (int p = 0; p < NUM_PORTS; p++) enables |= 32'hF << (4 * p);
  write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  expect_reg(REG_IRQ_ENABLE, enables, "IRQ_ENABLE after writing all ones");
  for (int b = 0; b < 4; b++) begin
    write_reg(REG_IRQ_ENABLE, 32'h0);
    probe_write_strobe(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'(1 << b));
    expect_reg(REG_IRQ_ENABLE, enables & (32'hFF << (8 * b)),
               $sformatf("IRQ_ENABLE after writing ones to byte %0d", b));
  end
  write_reg(REG_IRQ_ENABLE, 32'h0);
  expect_reg(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after writing zero");

  // COMMIT of an invalid pending MODE shows whether a commit was made
  write_reg(port_reg(port, PREG_MODE), 32'h0001_1003);
  probe_write_strobe(port_reg(port, PREG_COMMIT), 32'h1, 4'b0000);
  expect_reg(REG_ERROR, 32'h0, "ERROR after a COMMIT write without byte strobes");
  probe_write_strobe(port_reg(port, PREG_COMMIT), 32'hFFFF_FFFF, 4'b1110);
  expect_reg(REG_ERROR, 32'h0, "ERROR after a COMMIT write without byte 0");
  probe_write_strobe(port_reg(port, PREG_COMMIT), 32'h1, 4'b0001);
  expect_reg(REG_ERROR, 32'h1 << ERR_MODE, "ERROR after a COMMIT write of byte 0 alone");
  write_reg(REG_ERROR, 32'h3);
  write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // A valid MODE pending under a COMMIT without strobes: the next frame leaves in the
  // committed QPSK, which the DAC monitor checks
  configure_port(port, MOD_QPSK, 0);
  write_reg(port_reg(port, PREG_MODE), 32'h0001_1000);
  probe_write_strobe(port_reg(port, PREG_COMMIT), 32'h1, 4'b0000);
  enable_port(port, 1'b1, 1'b0);
  queue_frame(new_frame(port, launch_ahead(port, 1)));
  wait_source_empty(port);
  wait_samples(3 * slot_length(MOD_QPSK, 0));
  check(dac_monitor[port].pending.size() == 0, "frame after a COMMIT without strobes not checked at the DAC");
  enable_port(port, 1'b0, 1'b0);
  write_reg(port_reg(port, PREG_MODE), MODE_RESET);

  // TSET_HI without strobes after a set of 0x5_00000000, with TSET_LO rewritten
  set_time(64'h0000_0005_0000_0000);
  write_reg(REG_TSET_LO, 32'h0000_0100);
  wait_strobe();
  probe_write(REG_TSET_HI, 32'h0000_0077, 4'b0000, at_edge, resp);
  check(resp == RESP_OKAY, "TSET_HI write without byte strobes not answered OKAY");
  wait_samples(20);
  read_reg(REG_TIME_LO, low);
  read_reg(REG_TIME_HI, high);
  check({high, low} >= tb_time - 1 && {high, low} <= tb_time,
        $sformatf("TIME 0x%08x_%08x after a TSET_HI write without byte strobes, time base 0x%016x", high, low,
                  tb_time));
  expect_reg(REG_TSET_HI, 32'h5, "TSET_HI after a write without byte strobes");

  // Byte 0 alone requests the set, of TSET_HI with that byte written and TSET_LO
  value = 64'h0000_0077_0000_0100;
  wait_strobe();
  probe_write(REG_TSET_HI, 32'hAAAA_AA77, 4'b0001, at_edge, resp, 1'b1, value);
  wait_samples(20);
  read_reg(REG_TIME_LO, low);
  read_reg(REG_TIME_HI, high);
  check({high, low} >= tb_time - 1 && {high, low} <= tb_time,
        $sformatf("TIME 0x%08x_%08x after a TSET_HI write of byte 0, expected 0x%016x", high, low, tb_time));
  expect_reg(REG_TSET_HI, 32'h77, "TSET_HI after a write of byte 0");
endtask

// Sequence numbers across receive disables: one in an idle slot, with no data frame
// open or waiting, and one 30 samples after a frame's last payload symbol, which
// abandons that frame. Numbering carries on from the last number given, the first
// packet after reset has number 0, and RX_FRAMES counts every number given.
task automatic rules_rx_sequence();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  int idle_frame = 11, cut_frame = 18, before_packet, after_packet, rx_frames, loss;
  longint slot, first, disable_at;
  watchdog_cycles = 50 * 564 * 15 * 2;
  reset_dut();
  rules_clear();
  rules_link(port, MOD_QPSK, 0);
  slot = slot_length(MOD_QPSK, 0);
  enable_port(port, 1'b1, 1'b1);
  first = launch_ahead(port, 2);

  // Frames in slots 0 to 9, 12 and 15, then 19 to 38
  rules_stream(port, port, 10, first);
  rules_stream(port, port, 2, first + 12 * slot, 3);
  rules_stream(port, port, 20, first + 19 * slot);

  for (int round = 0; round < 2; round++) begin
    // Frame index 11 is the one in slot 15, and its next header is an idle one
    if (round == 0) disable_at = longint'(rules_arrival[port][idle_frame]) + slot + 13 * 4 + 300;
    else disable_at = longint'(rules_arrival[port][cut_frame]) + 140 * 4 + 30;
    wait_samples(disable_at - strobe_index);
    write_reg(port_reg(port, PREG_CTRL), 32'h1);
    wait_samples(slot / 2);
    write_reg(port_reg(port, PREG_CTRL), 32'h3);
    scoreboard[port].started = 1'b0;
    scoreboard[port].sequence_known = 1'b0;
    wait_samples(4 * slot);
  end
  wait_packets(12 * slot);

  check(rules_seq[port].size() > 0 && rules_seq[port][0] == 0,
        $sformatf("first packet after reset has sequence number %0d",
                  (rules_seq[port].size() > 0) ? rules_seq[port][0] : -1));

  // The last number before each disable, and the first packet of a frame after it
  for (int round = 0; round < 2; round++) begin
    int last_before = (round == 0) ? idle_frame : cut_frame - 1;
    int first_after = (round == 0) ? idle_frame + 1 : cut_frame + 1;
    before_packet = rules_packet_of(port, last_before);
    after_packet = -1;
    for (int j = 0; j < rules_info[port].size(); j++)
      if (after_packet < 0 && rules_frame_of(port, j) >= first_after) after_packet = j;
    check(before_packet >= 0, $sformatf("frame %0d, closed before receive disable %0d, not delivered", last_before,
                                        round));
    check(after_packet >= 0, $sformatf("no packet after receive enable %0d", round));
    if (before_packet >= 0 && after_packet >= 0) begin
      $display("tb_top: receive disable %0d: number %0d before it, %0d after the enable", round,
               rules_seq[port][before_packet], rules_seq[port][after_packet]);
      check(rules_seq[port][after_packet] == ((rules_seq[port][before_packet] + 1 + round) & 16'hFFFF),
            $sformatf("first number after receive enable %0d is %0d, last before it %0d, %0d frames abandoned", round,
                      rules_seq[port][after_packet], rules_seq[port][before_packet], round));
    end
  end
  check(rules_packet_of(port, cut_frame) < 0,
        $sformatf("frame %0d, abandoned by a receive disable, was delivered", cut_frame));

  read_counter(port, PREG_RX_FRAMES, rx_frames);
  read_counter(port, PREG_RX_LOSS, loss);
  rules_check_count(port, rx_frames);
  check(loss == 0, $sformatf("RX_LOSS %0d after receive disables", loss));
  check_port_counters(port, 1'b1);
endtask

// Headers taken off the air in lock: one alone, and two in a row. A slot whose header
// is missing starts no frame: its frame is lost, takes no number and is not counted in
// RX_FRAMES, and the frames on either side carry consecutive numbers. The frame before
// the two in a row is handed on at the second of them, unconfirmed.
task automatic rules_missing_header();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  int missing[4] = '{8, 15, 20, 21};
  int unconfirmed_frame = 19;
  int frames = 26, rx_frames, loss, unconfirmed, gap_expected, previous;
  bit is_missing;
  longint slot, first;
  watchdog_cycles = longint'(frames + 10) * 564 * 15 * 2;
  reset_dut();
  rules_clear();
  rules_link(port, MOD_QPSK, 0);
  slot = slot_length(MOD_QPSK, 0);
  enable_port(port, 1'b1, 1'b1);
  first = launch_ahead(port, 2);
  rules_stream(port, port, frames, first);
  foreach (missing[j]) begin
    channel[port].gap_at.push_back(longint'(rules_arrival[port][missing[j]]) - 16);
    channel[port].gap_length.push_back(12 * 4 + 32);
  end
  scoreboard[port].allowed_losses = $size(missing);
  scoreboard[port].allowed_unconf = 1;
  wait_packets(longint'(frames + 6) * slot);

  foreach (missing[j])
    check(rules_packet_of(port, missing[j]) < 0, $sformatf("frame %0d, whose header was missing, was delivered",
                                                         missing[j]));
  for (int k = 7; k < frames; k++) begin
    is_missing = 1'b0;
    foreach (missing[j]) if (missing[j] == k) is_missing = 1'b1;
    if (!is_missing)
      check(rules_packet_of(port, k) >= 0 && rules_ok[port][rules_packet_of(port, k)],
            $sformatf("frame %0d, whose header was found in lock, not delivered with SYN_OK", k));
  end
  for (int j = 0; j < rules_info[port].size(); j++) begin
    int k = rules_frame_of(port, j);
    if (k < 0) continue;
    check(rules_unconf[port][j] == (k == unconfirmed_frame),
          $sformatf("frame %0d delivered with UNCONF %0d", k, rules_unconf[port][j]));
  end

  // Numbers of consecutive packets differ by the frames between them with a header
  previous = -1;
  for (int j = 0; j < rules_info[port].size(); j++) begin
    int k = rules_frame_of(port, j);
    if (k < 0) continue;
    if (previous >= 0) begin
      gap_expected = k - rules_frame_of(port, previous);
      foreach (missing[m]) if (missing[m] > rules_frame_of(port, previous) && missing[m] < k) gap_expected--;
      check(rules_seq[port][j] == ((rules_seq[port][previous] + gap_expected) & 16'hFFFF),
            $sformatf("frame %0d has number %0d, frame %0d before it %0d, expected a step of %0d", k,
                      rules_seq[port][j], rules_frame_of(port, previous), rules_seq[port][previous], gap_expected));
    end
    previous = j;
  end
  read_counter(port, PREG_RX_FRAMES, rx_frames);
  read_counter(port, PREG_RX_LOSS, loss);
  read_counter(port, PREG_RX_UNCONFIRMED, unconfirmed);
  rules_check_count(port, rx_frames);
  check(loss == 0, $sformatf("RX_LOSS %0d with no more than two missing headers in a row", loss));
  check(unconfirmed == 1, $sformatf("RX_UNCONFIRMED %0d, expected 1", unconfirmed));
  check(scoreboard[port].lost == $size(missing), $sformatf("%0d frames lost without a number, expected %0d",
                                                           scoreboard[port].lost, $size(missing)));
  check_port_counters(port, 1'b1);
endtask

// The silent slot after a stream that a time set ends is a missing header in lock as
// well. Time sets come from half a symbol before to 25 symbols after the arrival of
// the last frame of a stream, forward by 1,000,000 and back by 40 or 100,000 samples,
// and each next stream follows on the old grid after one silent slot. No packet may
// come from a silent slot, and every frame after the first good one must decode.
task automatic rules_silent_slots();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  real offsets[15] = '{-0.5, -0.25, 0.0, 0.25, 0.5, 8.0, 16.9, 19.1, 25.0, 4.0, 8.0, 15.0, 2.0, 8.0, 15.0};
  longint steps[15] = '{1000000, 1000000, 1000000, 1000000, 1000000, 1000000, 1000000, 1000000, 1000000, -40, -40, -40,
                        -100000, -100000, -100000};
  int last, first_good, rx_frames, loss;
  longint slot, set_index, last_index, value, old_offset, at_edge;
  bit [1:0] resp;
  watchdog_cycles = longint'($size(offsets) + 12) * 5 * 564 * 15;
  reset_dut();
  fresh_models();
  rules_clear();
  rules_link(port, MOD_QPSK, 0);
  channel[port].delay = uniform(25.0, 35.0);
  slot = slot_length(MOD_QPSK, 0);

  // The time base of each stamp is the subject of tb_rules_tset_point and the
  // accuracy of the first stamp after a silent slot that of tb_probe_silent_slots,
  // so the scoreboard checks frames and numbers here
  scoreboard[port].stamp_bound = 1.0e6;
  scoreboard[port].allowed_tset = $size(offsets);
  enable_port(port, 1'b1, 1'b1);
  rules_stream(port, port, 6, launch_ahead(port, 2));
  foreach (offsets[j]) begin
    last = rules_frames[port].size() - 1;
    last_index = index_of_time(rules_frames[port][last].launch);
    set_index = longint'($floor(rules_arrival[port][last])) + longint'($floor(offsets[j] * 4.0));
    value = tb_time + (set_index - strobe_index + 1) + steps[j];
    write_reg(REG_TSET_LO, value[31:0]);
    wait_samples(set_index - strobe_index);
    old_offset = time_offset;
    probe_write(REG_TSET_HI, value[63:32], 4'hF, at_edge, resp, 1'b1, value);
    wait_strobe();
    if (set_index <= longint'($floor(rules_arrival[port][last]))) begin
      int position = scoreboard[port].expected.size() - 1;
      if (position >= 0) scoreboard[port].expected_arrival[position] += real'(time_offset - old_offset);
    end
    probe_after_edge(strobe_cycle + 3);
    rules_stream(port, port, 4, last_index + 2 * slot + time_offset);
    wait_samples(3 * slot);
  end
  wait_packets(8 * slot);

  for (int j = 0; j < rules_info[port].size(); j++)
    check(rules_frame_of(port, j) >= 0,
          $sformatf("packet seq %0d (SYN_OK %0d, arrival %.2f) carries no frame that was sent", rules_seq[port][j],
                    rules_ok[port][j], rules_stamp[port][j]));
  first_good = -1;
  for (int j = 0; j < rules_info[port].size(); j++)
    if (first_good < 0 && rules_ok[port][j]) first_good = rules_frame_of(port, j);
  check(first_good >= 0, "no good packet across the silent slots");
  for (int k = (first_good < 0) ? rules_frames[port].size() : first_good; k < rules_frames[port].size(); k++)
    check(rules_packet_of(port, k) >= 0 && rules_ok[port][rules_packet_of(port, k)],
          $sformatf("frame %0d (arrival at sample %.2f) not delivered with SYN_OK across the silent slots", k,
                    rules_arrival[port][k]));
  read_counter(port, PREG_RX_FRAMES, rx_frames);
  read_counter(port, PREG_RX_LOSS, loss);
  rules_check_count(port, rx_frames);
  check(loss == 0, $sformatf("RX_LOSS %0d across single silent slots", loss));
  rules_finish(port, 6);
endtask

// Packet out against the last symbol of the header position that decides its frame:
// the next header found, the closing header after the last frame of a stream, or the
// one after a missing header. The first word must come after that point and, with the
// host ready, no later than one slot after it.
task automatic rules_decision_out(int port, longint slot, real symbol, int missing[$]);
  /*verilator no_inline_task*/
  int k, slots_on;
  real decided, latency, worst = -1e9, least = 1e9;
  for (int j = 0; j < rules_info[port].size(); j++) begin
    k = rules_frame_of(port, j);
    if (k < 0) continue;
    slots_on = 1;
    foreach (missing[m]) if (missing[m] == k + 1) slots_on = 2;
    decided = rules_arrival[port][k] + real'(slots_on * slot) + 12.0 * symbol;
    latency = real'(rules_out_index[port][j]) - decided;
    if (latency > worst) worst = latency;
    if (latency < least) least = latency;
    if (slots_on == 2 || verbose)
      $display("tb_top: port %0d frame %0d, decided %0d slots on: out %.1f samples after the deciding header", port,
               k, slots_on, latency);
    check(latency > 0.0, $sformatf("port %0d frame %0d out %.1f samples before the end of the header %0d slots on",
                                   port, k, -latency, slots_on));
    check(latency <= real'(slot),
          $sformatf("port %0d frame %0d out %.1f samples after the end of the header %0d slots on", port, k, latency,
                    slots_on));
  end
  $display("tb_top: port %0d: packets out %.1f to %.1f samples after their deciding header (%.3f to %.3f slots)", port,
           least, worst, least / real'(slot), worst / real'(slot));
endtask

task automatic rules_decision_latency();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  int configs[4][3] = '{'{MOD_QPSK, 0, 1}, '{MOD_QPSK, 0, 0}, '{MOD_BPSK, 0, 0}, '{MOD_OQPSK, 4, 0}};
  int frames = 10, missing[$], last;
  longint slot, first;
  watchdog_cycles = 60_000_000;
  foreach (configs[c]) begin
    reset_dut();
    fresh_models();
    rules_clear();
    rules_link(port, configs[c][0], configs[c][1], 16, 1'(configs[c][2]));
    slot = slot_length(configs[c][0], configs[c][1]);
    enable_port(port, 1'b1, 1'b1);
    first = launch_ahead(port, 2);
    rules_stream(port, port, frames, first);
    missing = '{6};
    channel[port].gap_at.push_back(longint'(rules_arrival[port][6]) - 16);
    channel[port].gap_length.push_back(12 * (4 << configs[c][1]) + 32 * (1 << configs[c][1]));
    scoreboard[port].allowed_losses = 1;

    // A time set well after the last header ends the stream after its frame, so
    // silence follows
    last = frames - 1;
    wait_samples(longint'(rules_arrival[port][last]) + slot / 2 - strobe_index);
    set_time(tb_time + 1000);
    wait_packets(6 * slot);
    rules_decision_out(port, slot, real'(4 << configs[c][1]), missing);
    check(rules_packet_of(port, last) >= 0, "last frame of the stream not delivered");
    rules_finish(port, 4);
  end

  // Large build: every port at 16 iterations, so frames wait behind three others
  if (NUM_PORTS > 1) begin
    reset_dut();
    fresh_models();
    rules_clear();
    slot = slot_length(MOD_QPSK, 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      rules_link(p, MOD_QPSK, 0, 16, 1'b0);
      enable_port(p, 1'b1, 1'b1);
    end
    first = launch_ahead(0, 2);
    for (int p = 0; p < NUM_PORTS; p++) rules_stream(p, p, 16, first);
    wait_packets(20 * slot);
    missing = {};
    for (int p = 0; p < NUM_PORTS; p++) rules_decision_out(p, slot, 4.0, missing);
    finish_loopback(4);
  end
endtask

// A time set counts against the frame's arrival time T. With S the sample that takes
// the set value: S at or before floor(T) stamps the frame in the new time base without
// TSET; S later than that and up to 17 symbols after T sets TSET; S more than 19
// symbols after T stamps it in the old time base without TSET. Between 17 and 19
// symbols either may happen, and a backward set anywhere after floor(T) may leave TSET
// clear, in both cases only with the arrival time exact in the old time base. Each
// set comes during the last frame of a stream after a lock of its own, so that no
// silent slot disturbs the frame, and the plant's arrival stands in for T, with a
// sample either side of it where T decides.
task automatic rules_tset_round(int modulation, int log2f, real offset_symbols, longint step);
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  longint slot, set_index, value, old_offset, at_edge;
  int last, packet;
  real arrival, symbol, expected, offset, tolerance;
  bit new_base;
  bit [1:0] resp;
  reset_dut();
  fresh_models();
  rules_clear();
  rules_link(port, modulation, log2f);
  channel[port].delay = uniform(25.0, 35.0);
  slot = slot_length(modulation, log2f);
  symbol = real'(4 << log2f);
  tolerance = 0.5 * symbol;
  scoreboard[port].allowed_tset = 1;
  enable_port(port, 1'b1, 1'b1);
  rules_stream(port, port, 7, launch_ahead(port, 2));
  last = rules_frames[port].size() - 1;
  arrival = rules_arrival[port][last];
  set_index = longint'($floor(arrival)) + longint'($floor(offset_symbols * symbol));
  offset = real'(set_index) - arrival;

  // Within a sample of the arrival the frame's own stamp decides the time base, so
  // the scoreboard leaves the stamps of this run to the check below
  if (magnitude(offset) < 1.0) scoreboard[port].stamp_bound = 1.0e6;
  wait_samples(set_index - longint'(4.0 * symbol) - strobe_index);
  value = tb_time + (set_index - strobe_index + 1) + step;
  write_reg(REG_TSET_LO, value[31:0]);
  wait_samples(set_index - strobe_index);
  old_offset = time_offset;
  probe_write(REG_TSET_HI, value[63:32], 4'hF, at_edge, resp, 1'b1, value);
  wait_strobe();
  check(strobe_index - 1 == set_index, $sformatf("time set at sample %0d, meant for %0d", strobe_index - 1, set_index));
  new_base = (offset <= 0.0);
  if (new_base) begin
    int position = scoreboard[port].expected.size() - 1;
    if (position >= 0) scoreboard[port].expected_arrival[position] += real'(time_offset - old_offset);
  end
  wait_packets(4 * slot);
  packet = rules_packet_of(port, last);
  check(packet >= 0, $sformatf("%s F %0d: frame with a time set %.1f samples after its arrival not delivered",
                               mod_name(modulation), 1 << log2f, offset));
  if (packet >= 0) begin
    expected = arrival + real'(new_base ? time_offset : old_offset);
    $display("tb_top: %s F %0d, set %.2f symbols after the arrival, step %0d: TSET %0d, stamp %.2f, %s time base %.2f",
             mod_name(modulation), 1 << log2f, offset / symbol, step, rules_tset[port][packet],
             rules_stamp[port][packet], new_base ? "new" : "old", expected);
    if (offset <= -1.0 || offset > 19.0 * symbol)
      check(!rules_tset[port][packet], $sformatf("%s F %0d: TSET with a time set %.2f symbols after the arrival",
                                                 mod_name(modulation), 1 << log2f, offset / symbol));
    if (offset > 1.0 && offset <= 17.0 * symbol && step > 0)
      check(rules_tset[port][packet], $sformatf("%s F %0d: no TSET with a time set %.2f symbols after the arrival",
                                                mod_name(modulation), 1 << log2f, offset / symbol));

    // Without TSET the stamp is in the time base that counted floor(T)
    if (!rules_tset[port][packet] && magnitude(offset) < 1.0) begin
      expected = arrival + real'(time_offset);
      check(magnitude(rules_stamp[port][packet] - expected) < tolerance &&
            real'(set_index) <= $floor(rules_stamp[port][packet]) - real'(time_offset),
            $sformatf("%s F %0d: stamp %.2f without TSET, time set %.2f samples after the arrival, new time base %.2f",
                      mod_name(modulation), 1 << log2f, rules_stamp[port][packet], offset, expected));
    end else if (!rules_tset[port][packet]) begin
      check(magnitude(rules_stamp[port][packet] - expected) < tolerance,
            $sformatf("%s F %0d: stamp %.2f without TSET, time set %.2f symbols after the arrival, %s time base %.2f",
                      mod_name(modulation), 1 << log2f, rules_stamp[port][packet], offset / symbol,
                      new_base ? "new" : "old", expected));
    end
  end
  rules_finish(port, 6);
endtask

task automatic rules_tset_point();
  /*verilator no_inline_task*/
  real forward[9] = '{-0.5, -0.25, 0.0, 0.25, 0.5, 8.0, 16.9, 19.1, 25.0};
  real backward[3] = '{2.0, 8.0, 15.0};
  real edges[4] = '{-0.25, 0.5, 16.9, 19.1};
  int modes[3][2] = '{'{MOD_BPSK, 0}, '{MOD_OQPSK, 2}, '{MOD_QPSK, 4}};
  watchdog_cycles = 200_000_000;
  foreach (forward[j]) rules_tset_round(MOD_QPSK, 0, forward[j], 1_000_000);
  foreach (backward[j]) begin
    rules_tset_round(MOD_QPSK, 0, backward[j], -40);
    rules_tset_round(MOD_QPSK, 0, backward[j], -100_000);
  end
  foreach (modes[m]) foreach (edges[j]) rules_tset_round(modes[m][0], modes[m][1], edges[j], 1_000_000);
endtask

// A commit taken at once by a port that is not locked. One that changes the rate
// restarts the 512-symbol wait from the commit, in symbols of the new rate, and one
// that keeps MOD and LOG2F leaves the wait alone. The signal stays on the air across
// the commit, so no signal step restarts the wait instead: the port's own stream of
// QPSK F = 1 goes on with idle frames while the receive half searches at F = 2.
task automatic rules_commit_wait();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  int state;
  longint slot, enable_index, commit_index, lock_index;
  bit [31:0] mode_f1 = 32'h0001_1001, mode_f2 = 32'h0001_1011;
  watchdog_cycles = 20_000_000;
  slot = slot_length(MOD_QPSK, 0);

  for (int trial = 0; trial < 2; trial++) begin
    reset_dut();
    fresh_models();
    rules_clear();
    rules_link(port, MOD_QPSK, 0);
    enable_port(port, 1'b1, 1'b0);
    rules_stream(port, port, 2, launch_ahead(port, 1));
    wait_source_empty(port);
    if (trial == 0) begin
      write_reg(port_reg(port, PREG_MODE), mode_f2);
      write_reg(port_reg(port, PREG_COMMIT), 32'h1);
    end
    wait_samples(index_of_time(rules_frames[port][0].launch) + 2 * slot - strobe_index);
    write_reg(port_reg(port, PREG_CTRL), 32'h3);
    rx_listening[port] = 1'b1;
    enable_index = strobe_index;
    scoreboard[port].started = 1'b0;

    // At F = 2 the wait is 4,096 samples; at F = 1 it is 2,048, and the port then
    // verifies a header of the idle frames
    wait_samples((trial == 0) ? 4096 + 600 : 2200);
    rules_lock_state(port, state);
    check(state != 2, $sformatf("trial %0d: port locked before the commit", trial));
    write_reg(port_reg(port, PREG_MODE), (trial == 0) ? mode_f1 : (mode_f1 & ~32'h1F00) | 32'h0C00);
    write_reg(port_reg(port, PREG_COMMIT), 32'h1);
    commit_index = strobe_index;
    queue_stream(port, 14, launch_ahead(port, 1));
    lock_index = -1;
    while (lock_index < 0 && strobe_index < commit_index + 10 * slot) begin
      rules_lock_state(port, state);
      if (state == 2) lock_index = strobe_index;
      wait_samples(4);
    end
    $display("tb_top: %s commit %0d samples after the receive enable: lock %0d samples after it",
             (trial == 0) ? "rate" : "same-rate", commit_index - enable_index, lock_index - commit_index);
    check(lock_index >= 0, $sformatf("trial %0d: no lock within 10 slots of the commit", trial));
    if (trial == 0)
      check(lock_index >= commit_index + 512 * 4,
            $sformatf("locked %0d samples after a commit from F = 2 to F = 1, within 512 symbols",
                      lock_index - commit_index));
    else
      check(lock_index < commit_index + 512 * 4,
            $sformatf("locked %0d samples after a commit that kept MOD and LOG2F, the wait restarted",
                      lock_index - commit_index));
    wait_packets(16 * slot);
    rules_finish(port, 8);
  end
endtask

// The recovery bound from its exact start, and the plant delay's reference point.
// A stream starts while the receive half searches noise (at +1 or -1% of the symbol
// rate), or the receive half is enabled in a running stream. The count starts at the
// arrival of the reference point of the first frame of the stream, or of the first one
// that reaches the ADC after the enable. Then over plants of 40, 40.5 and 41.25 samples
// the arrival times have a mean error within 1% of a symbol.
task automatic rules_recovery_start();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  int trials[5][3] = '{'{MOD_QPSK, 1, 0}, '{MOD_QPSK, -1, 0}, '{MOD_BPSK, -1, 0}, '{MOD_OQPSK, 1, 0},
                        '{MOD_QPSK, 0, 1}};
  real delays[3] = '{40.0, 40.5, 41.25};
  longint slot, enable_index;
  real start, deadline;
  int first_clean, good;
  watchdog_cycles = 60_000_000;
  foreach (trials[t]) begin
    reset_dut();
    fresh_models();
    rules_clear();
    rules_link(port, trials[t][0], 0);
    channel[port].freq = 0.01 * real'(trials[t][1]) / 4.0;

    // As in the recovery tests, frames before the first good one may fail
    scoreboard[port].require_syn_ok = 1'b0;
    scoreboard[port].check_failed_stamps = 1'b0;
    slot = slot_length(trials[t][0], 0);
    if (trials[t][2] == 0) begin
      enable_port(port, 1'b1, 1'b1);
      wait_samples($urandom_range(5000, 1000));
      rules_stream(port, port, 16, launch_ahead(port, 1));
      first_clean = 0;
    end else begin
      // The scoreboard awaits every frame, and those before the lock are skipped
      enable_port(port, 1'b1, 1'b0);
      rx_listening[port] = 1'b1;
      rules_stream(port, port, 20, launch_ahead(port, 1));
      wait_samples(index_of_time(rules_frames[port][0].launch) + 2 * slot + $urandom_range(slot, 0) - strobe_index);
      write_reg(port_reg(port, PREG_CTRL), 32'h3);
      enable_index = strobe_index;
      first_clean = 0;
      while (first_clean < rules_arrival[port].size() && rules_arrival[port][first_clean] < real'(enable_index))
        first_clean++;
    end
    wait_packets(20 * slot);
    start = rules_arrival[port][first_clean];
    deadline = start + 12.0 * real'(slot);
    good = -1;
    for (int j = 0; j < rules_info[port].size(); j++)
      if (good < 0 && rules_ok[port][j] && rules_frame_of(port, j) >= first_clean) good = j;
    check(good >= 0, $sformatf("trial %0d: no good packet", t));
    if (good >= 0) begin
      $display("tb_top: recovery of %s at %0d%% (%s): first good packet out %.2f slots after the first slot",
               mod_name(trials[t][0]), trials[t][1], (trials[t][2] == 0) ? "stream start" : "receive enable",
               (real'(rules_out_index[port][good]) - start) / real'(slot));
      check(real'(rules_out_index[port][good]) <= deadline,
            $sformatf("trial %0d: first good packet out at sample %0d, after the end of the 12th slot at %.1f", t,
                      rules_out_index[port][good], deadline));
      for (int k = rules_frame_of(port, good) + 1; k < rules_frames[port].size(); k++)
        check(rules_packet_of(port, k) >= 0 && rules_ok[port][rules_packet_of(port, k)],
              $sformatf("trial %0d: frame %0d after the first good one not delivered with SYN_OK", t, k));
    end
    rules_finish(port, 12);
  end

  foreach (delays[d]) begin
    reset_dut();
    fresh_models();
    rules_clear();
    rules_link(port, MOD_QPSK, 0);
    channel[port].delay = delays[d];
    enable_port(port, 1'b1, 1'b1);
    rules_stream(port, port, 20, launch_ahead(port, 2));
    wait_packets(24 * slot_length(MOD_QPSK, 0));
    $display("tb_top: plant of %.2f samples: arrival bias %.4f symbols over %0d frames", delays[d],
             scoreboard[port].stamp_bias(), scoreboard[port].stamp_errors.size());
    check(scoreboard[port].stamp_errors.size() >= 12, $sformatf("plant of %.2f samples: %0d arrival times", delays[d],
                                                                 scoreboard[port].stamp_errors.size()));
    check(magnitude(scoreboard[port].stamp_bias()) <= 0.01,
          $sformatf("plant of %.2f samples: arrival bias %.4f symbols", delays[d], scoreboard[port].stamp_bias()));
    rules_finish(port, 4);
  end
endtask
