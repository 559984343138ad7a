// Top-level tests of the data on good frames, included in tb_top

// Time base offset (count minus strobe index) from each strobe index on
longint delivery_offset_from[$];
longint delivery_offset[$];

always @(strobe_event) begin
  if (delivery_offset.size() == 0 || delivery_offset[$] != time_offset) begin
    delivery_offset_from.push_back(strobe_index - 1);
    delivery_offset.push_back(time_offset);
  end
end

// Frames of each receiving port, kept with the rules tests' lists: the plant's Eb/N0
// for the frame, the part of the test it belongs to, and the packet placed on it
real delivery_ebn0[NUM_PORTS][$];
int delivery_group[NUM_PORTS][$];
int delivery_packet[NUM_PORTS][$];

// Strobe indices that took a time set value
longint delivery_sets[$];

// Header positions of a lock on which another signal was on the air, as strobe indices
// at the converter. A frame opened there is no frame sent but is no silent slot either.
real delivery_foreign[NUM_PORTS][$];
// Samples at which a test cut, disabled or reset a port's link: each starts a recovery
// in which the port may hold a false lock again until its next good packet
longint delivery_restarts[NUM_PORTS][$];

function automatic void delivery_clear();
  rules_clear();
  delivery_sets.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    delivery_ebn0[p].delete();
    delivery_group[p].delete();
    delivery_packet[p].delete();
    delivery_foreign[p].delete();
    delivery_restarts[p].delete();
  end
endfunction

task automatic delivery_stream(int port, int count, longint first_launch, int group);
  /*verilator no_inline_task*/
  int start = rules_frames[port].size();
  rules_stream(port, port, count, first_launch);
  for (int n = start; n < rules_frames[port].size(); n++) begin
    delivery_ebn0[port].push_back(channel[port].ebn0_db);
    delivery_group[port].push_back(group);
  end
endtask

// The stream sim_link has just queued, taken into the lists before the source moves it
function automatic void delivery_take_queue(int port, int group);
  foreach (tx_queue[port][n]) begin
    rules_frames[port].push_back(tx_queue[port][n]);
    rules_arrival[port].push_back(channel[port].arrival(index_of_time(tx_queue[port][n].launch)));
    delivery_ebn0[port].push_back(channel[port].ebn0_db);
    delivery_group[port].push_back(group);
  end
endfunction

// These tests judge every packet themselves, so the scoreboard only keeps its order
// and counter checks
function automatic void delivery_scoreboard(int port, int frames);
  scoreboard[port].require_syn_ok = 1'b0;
  scoreboard[port].check_failed_stamps = 1'b0;
  scoreboard[port].stamp_bound = 1.0e9;
  scoreboard[port].allowed_losses = frames;
  scoreboard[port].allowed_unconf = frames;
  scoreboard[port].unconf_complement_ok = 1'b1;
endfunction

function automatic longint delivery_offset_at(longint index);
  for (int j = delivery_offset.size() - 1; j >= 0; j--) if (delivery_offset_from[j] <= index) return delivery_offset[j];
  return 0;
endfunction

// Arrival of frame k in the time base that counted the sample it falls in
function automatic real delivery_plant_time(int p, int k);
  return rules_arrival[p][k] + real'(delivery_offset_at(longint'($floor(rules_arrival[p][k]))));
endfunction

function automatic real delivery_samples(int p, int k);
  return real'(4 << rules_frames[p][k].log2f);
endfunction

// TSET that the packet of frame k must carry: 0 clear, 1 set, 2 either. Either covers
// the specification's open window from 17 to 19 symbols and a sample around each edge,
// where the stamp's own error decides.
function automatic int delivery_tset(int p, int k);
  real samples = delivery_samples(p, k);
  int expected = 0;
  foreach (delivery_sets[j]) begin
    real set_after = real'(delivery_sets[j]) - rules_arrival[p][k];
    if (set_after > -1.0 && set_after <= 1.0) expected = 2;
    else if (set_after > 1.0 && set_after <= 17.0 * samples - 1.0 && expected == 0) expected = 1;
    else if (set_after > 17.0 * samples - 1.0 && set_after <= 19.0 * samples + 1.0) expected = 2;
  end
  return expected;
endfunction

// Frame with this payload, the one nearest the stamp if several; -1 if none
function automatic int delivery_find(int p, bit [INFO_BITS-1:0] info, real stamp);
  int best = -1;
  foreach (rules_frames[p][k])
    if (rules_frames[p][k].info == info &&
        (best < 0 || magnitude(stamp - delivery_plant_time(p, k)) < magnitude(stamp - delivery_plant_time(p, best))))
      best = k;
  return best;
endfunction

// Foreign header positions from after one arrival index up to another
function automatic int delivery_foreign_between(int p, real from, real to);
  int count = 0;
  foreach (delivery_foreign[p][j]) if (delivery_foreign[p][j] > from && delivery_foreign[p][j] < to) count++;
  return count;
endfunction

function automatic bit delivery_on_foreign(int p, real stamp, real samples);
  foreach (delivery_foreign[p][j]) begin
    real position = delivery_foreign[p][j];
    if (magnitude(stamp - position - real'(delivery_offset_at(longint'($floor(position))))) <= 2.0 * samples) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit delivery_restarted(int p, longint start, longint stop);
  foreach (delivery_restarts[p][r]) if (delivery_restarts[p][r] > start && delivery_restarts[p][r] < stop) return 1'b1;
  return 1'b0;
endfunction

function automatic int delivery_nearest(int p, real stamp);
  int best = -1;
  foreach (rules_frames[p][k])
    if (best < 0 || magnitude(stamp - delivery_plant_time(p, k)) < magnitude(stamp - delivery_plant_time(p, best)))
      best = k;
  return best;
endfunction

// A failed packet with TDRIFT and TSET clear has its stamp in one time base, and a header
// found off the lock point is still far nearer its own position than half a slot. It goes
// to the frame sent within half a slot of the stamp (returned), or to a foreign header
// position (-2), and otherwise by its number (-1). By number alone, a frame opened on a
// foreign position would take the next frame sent.
function automatic int delivery_drift_place(int p, real stamp);
  int frame = delivery_nearest(p, stamp);
  real half;
  if (frame < 0) return -1;
  half = 0.5 * real'(slot_length(rules_frames[p][frame].modulation, rules_frames[p][frame].log2f));
  if (magnitude(stamp - delivery_plant_time(p, frame)) < half) return frame;
  if (delivery_on_foreign(p, stamp, half / 2.0)) return -2;
  return -1;
endfunction

// Every packet of port p is placed on a data frame sent on its link. One with SYN_OK must
// carry that frame's payload (with UNCONF also its complement), the TSET the set rules
// give, and, unless a STAMP_EXEMPT bit is set, the frame's arrival within the bound for
// the plant's Eb/N0. One without SYN_OK must stamp within two symbols of a frame sent
// or of a foreign header position, or come before the port's first good packet or its
// first after a restart of the link (a false lock), or, with TSET or with a TDRIFT stamp
// that places it nowhere, is placed by its number.
// Frames come out in order, and each number is at least one more than the last and at
// most one more per frame sent and per foreign header position in between.
function automatic void delivery_check(int p, string name);
  /*verilator no_inline_task*/
  int previous_frame = -1, previous_seq = -1, frame, step, seq_number, good = 0, complements = 0, by_number = 0;
  int over_bound = 0, stamps = 0, foreign = 0, false_start = 0;
  longint last_good_out = -1;
  real stamp, error, worst = 0.0;
  bit [31:0] status;
  bit complement;
  delivery_packet[p].delete();
  foreach (rules_frames[p][k]) delivery_packet[p].push_back(-1);
  for (int j = 0; j < rules_status[p].size(); j++) begin
    status = rules_status[p][j];
    stamp = rules_stamp[p][j];
    seq_number = rules_seq[p][j];
    complement = 1'b0;

    // Frame of the packet
    if (status[9]) begin
      frame = delivery_find(p, rules_info[p][j], stamp);
      if (frame < 0 && status[11]) begin
        frame = delivery_find(p, ~rules_info[p][j], stamp);
        complement = (frame >= 0);
      end
      if (frame < 0) begin
        fail($sformatf("%s: port %0d packet seq %0d with SYN_OK carries no payload sent on the link (arrival %.3f, data corruption)",
                       name, p, seq_number, stamp));
        continue;
      end
    end else if (!stamp_exempt(status)) begin
      frame = delivery_nearest(p, stamp);
      if ((frame < 0 || magnitude(stamp - delivery_plant_time(p, frame)) > 2.0 * delivery_samples(p, frame)) &&
          delivery_on_foreign(p, stamp, delivery_samples(p, 0))) begin
        foreign++;
        $display("tb_top: %s: port %0d packet seq %0d without SYN_OK stamped %.3f, on a foreign header position", name,
                 p, seq_number, stamp);
        previous_seq = seq_number;
        continue;
      end
      // Before its first good packet, and again after each restart of the link until
      // the next good one, a port may hold a false lock, which the receive rules allow
      // as a starting state of recovery
      if ((frame < 0 || magnitude(stamp - delivery_plant_time(p, frame)) > 2.0 * delivery_samples(p, frame)) &&
          (good == 0 || delivery_restarted(p, last_good_out, rules_out_index[p][j]))) begin
        false_start++;
        $display("tb_top: %s: port %0d packet seq %0d without SYN_OK stamped %.3f, before the first good packet of a recovery and off the frames sent",
                 name, p, seq_number, stamp);
        previous_seq = seq_number;
        continue;
      end
      if (frame < 0 || magnitude(stamp - delivery_plant_time(p, frame)) > 2.0 * delivery_samples(p, frame)) begin
        fail($sformatf("%s: port %0d packet seq %0d without SYN_OK stamped %.3f, not within two symbols of a frame sent%s",
                       name, p, seq_number, stamp, (frame < 0) ? "" :
                       $sformatf(" (nearest frame %0d at %.3f)", frame, delivery_plant_time(p, frame))));
        continue;
      end
    end else begin
      frame = status[10] ? -1 : delivery_drift_place(p, stamp);
      if (frame == -2) begin
        foreign++;
        $display("tb_top: %s: port %0d packet seq %0d without SYN_OK and with TDRIFT stamped %.3f, on a foreign header position",
                 name, p, seq_number, stamp);
        previous_seq = seq_number;
        continue;
      end
      if (frame < 0) begin
        frame = (previous_seq < 0) ? seq_number : previous_frame + ((seq_number - previous_seq) & 16'hFFFF);
        by_number++;
      end
      if (frame >= rules_frames[p].size()) begin
        fail($sformatf("%s: port %0d packet seq %0d without SYN_OK and with its stamp exempt lies past the frames sent",
                       name, p, seq_number));
        continue;
      end
    end

    // Order and numbers
    step = (previous_seq < 0) ? seq_number + 1 : ((seq_number - previous_seq) & 16'hFFFF);
    if (frame <= previous_frame)
      fail($sformatf("%s: port %0d packet seq %0d carries frame %0d after frame %0d: repeated or out of order", name, p,
                     seq_number, frame, previous_frame));
    else
      check(step >= 1 && step <= frame - previous_frame +
                delivery_foreign_between(p, (previous_frame < 0) ? -1.0 : rules_arrival[p][previous_frame],
                                         rules_arrival[p][frame]),
            $sformatf("%s: port %0d packet seq %0d of frame %0d follows seq %0d of frame %0d: %0d numbers for %0d frames sent",
                      name, p, seq_number, frame, previous_seq, previous_frame, step, frame - previous_frame));
    if (frame > previous_frame) delivery_packet[p][frame] = j;
    previous_frame = (frame > previous_frame) ? frame : previous_frame;
    previous_seq = seq_number;
    if (!status[9]) continue;

    // Status and arrival of a good packet
    good++;
    last_good_out = rules_out_index[p][j];
    if (complement) begin
      complements++;
      $display("tb_top: %s: port %0d packet seq %0d with UNCONF carries the complement of frame %0d", name, p,
               seq_number, frame);
    end
    if (delivery_tset(p, frame) != 2)
      check(status[10] == delivery_tset(p, frame),
            $sformatf("%s: port %0d packet seq %0d of frame %0d (arrival %.2f): TSET %0d, expected %0d", name, p,
                      seq_number, frame, rules_arrival[p][frame], status[10], delivery_tset(p, frame)));
    if (stamp_exempt(status)) continue;
    stamps++;
    error = (stamp - delivery_plant_time(p, frame)) / delivery_samples(p, frame);
    if (magnitude(error) > magnitude(worst)) worst = error;
    if (magnitude(error) > ARRIVAL_BOUND) over_bound++;
    check(magnitude(error) <= arrival_bound(delivery_ebn0[p][frame]),
          $sformatf("%s: port %0d packet seq %0d with SYN_OK, frame %0d at %.1f dB: arrival %.4f, plant %.4f, error %.3f symbols, bound %.2f (data corruption)",
                    name, p, seq_number, frame, delivery_ebn0[p][frame], stamp, delivery_plant_time(p, frame), error,
                    arrival_bound(delivery_ebn0[p][frame])));
  end
  foreach (rules_frames[p][k]) begin
    int j = delivery_packet[p][k];
    $display("tb_top: %s: port %0d frame %0d part %0d at %.2f dB, arrival %.2f: %s", name, p, k, delivery_group[p][k],
             delivery_ebn0[p][k], rules_arrival[p][k], (j < 0) ? "no packet" :
             $sformatf("seq %0d status %03x, arrival error %.3f symbols", rules_seq[p][j], rules_status[p][j][11:0],
                       (rules_stamp[p][j] - delivery_plant_time(p, k)) / delivery_samples(p, k)));
  end
  $display("tb_top: %s: port %0d: %0d frames sent, %0d packets, %0d with SYN_OK (%0d complements with UNCONF), %0d placed by number, %0d on foreign header positions, %0d before the first good packet off the frames sent; %0d arrivals checked, worst error %.4f symbols, %0d beyond %.2f",
           name, p, rules_frames[p].size(), rules_status[p].size(), good, complements, by_number, foreign, false_start, stamps,
           worst, over_bound, ARRIVAL_BOUND);
endfunction

// BPSK streams of one to three frames that end by a time set, a transmit disable or a
// frame of another mode, each followed on the same grid by the next stream after one,
// two or three slots. A gap of one slot holds the closing header alone. At a mode change
// the gap carries a QPSK stream instead of silence, and a frame that the receive half in
// BPSK opens on it may fail but never pass as a frame sent. The first stretch runs at
// Ec/N0 3 to 4 dB per coded bit, the second at Eb/N0 8 dB, where the lock must hold
// across every silent gap. Each port has its own plant.
localparam int GAP_TSET = 0;
localparam int GAP_DISABLE = 1;
localparam int GAP_MODE = 2;
localparam int GAP_EVENTS_LOW = 63;
localparam int GAP_EVENTS_HIGH = 18;
localparam int GAP_FIRST_FRAMES = 10;

// Eb/N0 per information bit for an Ec/N0 per coded bit, with 175 of 256 bits carrying data
function automatic real coded_to_info_db(real coded_db);
  return coded_db + 10.0 * $log10(256.0 / 175.0);
endfunction

task automatic test_bpsk_gaps();
  /*verilator no_inline_task*/
  string cause_names[3] = '{"time set", "transmit disable", "mode change"};
  int events = GAP_EVENTS_LOW + GAP_EVENTS_HIGH;
  int plan_gap[$], plan_cause[$], first_of[$], last_of[$];
  int frames, other, rx_frames;
  longint slot, lead, grid, last, stream_end, next, restore_at, quiet, set_at;
  real saved_power[NUM_PORTS];
  longint saved_count[NUM_PORTS];
  string link_text;
  bit usable;
  slot = slot_length(MOD_BPSK, 0);
  lead = lead_of(MOD_BPSK, 0);
  watchdog_cycles = longint'(events * 7 + 20) * slot * 15;

  // Plan: every gap length with every cause equally often in each stretch, shuffled,
  // and a transmit disable last so that no other stream is left running
  for (int stretch = 0; stretch < 2; stretch++) begin
    int start = plan_gap.size();
    int count = (stretch == 0) ? GAP_EVENTS_LOW : GAP_EVENTS_HIGH;
    for (int n = 0; n < count; n++) begin
      plan_gap.push_back(1 + (n % 3));
      plan_cause.push_back((n / 3) % 3);
    end
    for (int j = plan_gap.size() - 1; j > start; j--) begin
      int swap_gap, swap_cause;
      other = start + $urandom_range(j - start, 0);
      swap_gap = plan_gap[j];
      swap_cause = plan_cause[j];
      plan_gap[j] = plan_gap[other];
      plan_cause[j] = plan_cause[other];
      plan_gap[other] = swap_gap;
      plan_cause[other] = swap_cause;
    end
  end
  for (int j = events - 1; plan_cause[events-1] != GAP_DISABLE; j--)
    if (plan_cause[j] == GAP_DISABLE) begin
      other = plan_gap[j];
      plan_gap[j] = plan_gap[events-1];
      plan_cause[j] = plan_cause[events-1];
      plan_gap[events-1] = other;
      plan_cause[events-1] = GAP_DISABLE;
    end

  // Links
  reset_dut();
  fresh_models();
  delivery_clear();
  sim_modulation = MOD_BPSK;
  sim_phase = -1.0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    sim_link(p, 0, coded_to_info_db(3.5), -1.0, 0.0, uniform(-0.002, 0.002), link_text);
    $display("tb_top: bpsk gaps port %0d: %s", p, link_text);
    delivery_scoreboard(p, 4 * events + GAP_FIRST_FRAMES);
    scoreboard[p].allowed_tset = events;
  end

  grid = index_of_time(launch_ahead(0, 2));
  restore_at = -1;
  for (int e = 0; e < events; e++) begin
    frames = (e == 0) ? GAP_FIRST_FRAMES : $urandom_range(3, 1);
    last = grid + longint'(frames - 1) * slot;
    stream_end = last + slot;
    next = last + longint'(plan_gap[e] + 1) * slot;
    for (int p = 0; p < NUM_PORTS; p++) begin
      channel[p].ebn0_db = (e < GAP_EVENTS_LOW) ? coded_to_info_db(uniform(3.0, 4.0)) : 8.0;
      delivery_stream(p, frames, grid + time_offset, e);
    end
    first_of.push_back(rules_frames[0].size() - frames);
    last_of.push_back(rules_frames[0].size() - 1);

    // The QPSK stream of the last mode change is left out of the DAC power check, whose
    // nominal power is that of BPSK
    if (restore_at >= 0) begin
      wait_index(restore_at);
      for (int p = 0; p < NUM_PORTS; p++) begin
        channel[p].power_sum = saved_power[p];
        channel[p].power_count = saved_count[p];
      end
      restore_at = -1;
    end

    $display("tb_top: bpsk gaps: stream %0d of %0d frames from sample %0d at Eb/N0 %.2f dB, then a %s and %0d slots to the next",
             e, frames, grid, channel[0].ebn0_db, cause_names[plan_cause[e]], plan_gap[e]);
    case (plan_cause[e])
      GAP_TSET: begin
        // After the last frame's start strobe and before the next slot's, clear of the
        // stamp rule's edges at each port's arrival of that frame
        do begin
          set_at = longint'($urandom_range(int'(last + slot - lead - 3), int'(last - lead + 3)));
          usable = 1'b1;
          for (int p = 0; p < NUM_PORTS; p++) begin
            real arrival = rules_arrival[p][rules_frames[p].size()-1];
            if (real'(set_at) > arrival - 3.0 && real'(set_at) < arrival + 3.0) usable = 1'b0;
            if (real'(set_at) > arrival + 16.0 * 4.0 - 2.0 && real'(set_at) < arrival + 20.0 * 4.0 + 2.0) usable = 1'b0;
          end
        end while (!usable);
        wait_index(set_at - 1);
        set_time(tb_time + 1_000_000 + longint'($urandom_range(100_000, 0)));
        delivery_sets.push_back(strobe_index - 1);
        probe_after_edge(strobe_cycle + 3);
      end
      GAP_DISABLE: begin
        wait_index(longint'($urandom_range(int'(last + slot - 80), int'(last - lead + 4))));
        for (int p = 0; p < NUM_PORTS; p++) enable_port(p, 1'b0, 1'b1, 1'b0);
        quiet = 0;
        for (int p = 0; p < NUM_PORTS; p++) if (model_quiet[p] > quiet) quiet = model_quiet[p];
        wait_index(quiet + 2);
        if (e < events - 1) for (int p = 0; p < NUM_PORTS; p++) enable_port(p, 1'b1, 1'b1);
      end
      default: begin
        // Both commits fall inside the last frame as every port receives it, so the
        // receive half keeps BPSK. The QPSK frame leaves no room for an idle frame of
        // the old stream, and its header stays off the BPSK header positions.
        longint offset;
        wait_index(last + 520);
        for (int p = 0; p < NUM_PORTS; p++) begin
          saved_power[p] = channel[p].power_sum;
          saved_count[p] = channel[p].power_count;
        end
        do offset = longint'($urandom_range((plan_gap[e] == 1) ? 430 : 1157, 82));
        while (offset > slot - 16 && offset < slot + 16);
        $display("tb_top: bpsk gaps: QPSK frame at sample %0d", stream_end + offset);
        for (int p = 0; p < NUM_PORTS; p++) begin
          write_reg(port_reg(p, PREG_MODE), mode_word(MOD_QPSK, 0));
          write_reg(port_reg(p, PREG_COMMIT), 32'h1);
          tx_mode[p] = MOD_QPSK;
          queue_frame(new_frame(p, stream_end + offset + time_offset));
        end
        for (int p = 0; p < NUM_PORTS; p++) wait_source_empty(p);
        for (int p = 0; p < NUM_PORTS; p++) begin
          write_reg(port_reg(p, PREG_MODE), mode_word(MOD_BPSK, 0));
          write_reg(port_reg(p, PREG_COMMIT), 32'h1);
          tx_mode[p] = MOD_BPSK;
        end
        restore_at = next - lead - 4;
        for (int p = 0; p < NUM_PORTS; p++)
          for (int m = 1; m < plan_gap[e]; m++) delivery_foreign[p].push_back(channel[p].arrival(stream_end + m * slot));
      end
    endcase
    grid = next;
  end

  // Decisions of the last frames, then silence in which no frame may start
  wait_packets(4 * slot);
  wait_samples(4 * slot);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int low_frames = 0, low_good = 0, held = 0, crossed = 0;
    int crossed_by[3][3];
    check_port_counters(p, 1'b0);
    delivery_check(p, "bpsk gaps");

    // A frame started in the final silence would take a number
    read_counter(p, PREG_RX_FRAMES, rx_frames);
    if (rules_seq[p].size() > 0 && delivery_packet[p][rules_frames[p].size()-1] >= 0)
      check(rx_frames == rules_seq[p][$] + 1,
            $sformatf("bpsk gaps: port %0d RX_FRAMES %0d after the last packet's seq %0d and four silent slots", p,
                      rx_frames, rules_seq[p][$]));
    foreach (rules_frames[p][k])
      if (delivery_group[p][k] < GAP_EVENTS_LOW) begin
        low_frames++;
        if (delivery_packet[p][k] >= 0 && rules_ok[p][delivery_packet[p][k]]) low_good++;
      end
    $display("tb_top: bpsk gaps: port %0d at Ec/N0 3 to 4 dB: %0d of %0d frames delivered with SYN_OK", p, low_good,
             low_frames);

    // A gap counts as seen in lock when the frame before it was delivered, so the closing
    // header was found. At 8 dB the lock then holds across one or two missing headers of a
    // silent gap, and every frame of the next stream must decode. A QPSK stream in the gap
    // is no silence, so the stream after it is only checked for its data.
    for (int g = 0; g < 3; g++) for (int c = 0; c < 3; c++) crossed_by[g][c] = 0;
    for (int e = 1; e < events; e++) begin
      int packet_before = delivery_packet[p][last_of[e-1]], packet_after = delivery_packet[p][first_of[e]];
      if (packet_before < 0) continue;
      held++;
      if (packet_after >= 0 && ((rules_seq[p][packet_after] - rules_seq[p][packet_before]) & 16'hFFFF) == 1) begin
        crossed++;
        crossed_by[plan_gap[e-1]-1][plan_cause[e-1]]++;
      end
      if (e > GAP_EVENTS_LOW && plan_cause[e-1] != GAP_MODE)
        for (int k = first_of[e]; k <= last_of[e]; k++)
          check(delivery_packet[p][k] >= 0 && rules_ok[p][delivery_packet[p][k]] && !rules_unconf[p][delivery_packet[p][k]],
                $sformatf("bpsk gaps: port %0d frame %0d of stream %0d at 8 dB (arrival %.2f), after a %s and %0d slots in lock, %s",
                          p, k, e, rules_arrival[p][k], cause_names[plan_cause[e-1]], plan_gap[e-1],
                          (delivery_packet[p][k] < 0) ? "not delivered" : rules_ok[p][delivery_packet[p][k]] ?
                          "delivered with UNCONF" : "failed its syndrome"));
    end
    for (int g = 0; g < 3; g++)
      $display("tb_top: bpsk gaps: port %0d gaps of %0d slots crossed with consecutive numbers: %0d after a %s, %0d after a %s, %0d after a %s",
               p, g + 1, crossed_by[g][0], cause_names[0], crossed_by[g][1], cause_names[1], crossed_by[g][2],
               cause_names[2]);
    $display("tb_top: bpsk gaps: port %0d: %0d of %0d gaps entered in lock, %0d crossed with consecutive numbers", p,
             held, events - 1, crossed);
    check(held >= 50, $sformatf("bpsk gaps: port %0d entered %0d of %0d gaps in lock, at least 50 needed", p, held,
                                events - 1));
  end
endtask

// First frames of each modulation at 6 and 8 dB, carrier offsets of 0 and +-1 % of the
// symbol rate: a link from reset, then one from a receive enable inside a running
// stream with a new plant delay and phase. The large build runs every port at once, each
// with another offset. Every good packet is checked against the plant, and the first
// good frame must come within eight frames in 95 % of the links.
localparam int FIRST_FRAMES = 12;
localparam int FIRST_WITHIN = 8;

real first_offset[NUM_PORTS];
int first_links = 0;
int first_in_bound = 0;

task automatic test_first_frames();
  /*verilator no_inline_task*/
  int modes[3] = '{MOD_BPSK, MOD_QPSK, MOD_OQPSK};
  real levels[2] = '{6.0, 8.0};
  real offsets[3] = '{0.0, 0.01, -0.01};
  int rounds = (NUM_PORTS < 3) ? 3 : 1;
  watchdog_cycles = longint'(rounds) * 6 * (2 * FIRST_FRAMES + 12) * slot_length(MOD_BPSK, 0) * 15;
  foreach (modes[m])
    foreach (levels[l])
      for (int r = 0; r < rounds; r++) begin
        for (int p = 0; p < NUM_PORTS; p++)
          first_offset[p] = (rounds > 1) ? offsets[r] : (p < 3) ? offsets[p] : uniform(-0.01, 0.01);
        first_frames_round(modes[m], levels[l]);
      end
  $display("tb_top: first frames: first good frame within %0d frames in %0d of %0d links", FIRST_WITHIN,
           first_in_bound, first_links);
  check(first_in_bound * 100 >= 95 * first_links,
        $sformatf("first frames: first good frame within %0d frames in %0d of %0d links, at least 95%% needed",
                  FIRST_WITHIN, first_in_bound, first_links));
endtask

task automatic first_frames_round(int modulation, real ebn0_db);
  /*verilator no_inline_task*/
  longint slot = slot_length(modulation, 0);
  longint enabled[2][NUM_PORTS];
  real latest, earliest;
  string link_text;
  reset_dut();
  fresh_models();
  delivery_clear();
  sim_modulation = modulation;
  sim_phase = -1.0;

  // Link from reset
  for (int p = 0; p < NUM_PORTS; p++) begin
    sim_link(p, FIRST_FRAMES, ebn0_db, -1.0, 0.0, first_offset[p], link_text);
    delivery_take_queue(p, 0);
    enabled[0][p] = strobe_index;
    $display("tb_top: first frames: port %0d from reset: %s", p, link_text);
    delivery_scoreboard(p, 3 * FIRST_FRAMES);
  end

  // Link from a receive enable. The receive half is disabled among idle frames, so that
  // it abandons no frame, and enabled inside the next stream.
  latest = 0.0;
  for (int p = 0; p < NUM_PORTS; p++)
    if (rules_arrival[p][FIRST_FRAMES-1] > latest) latest = rules_arrival[p][FIRST_FRAMES-1];
  wait_index(longint'(latest) + slot + slot / 2);
  for (int p = 0; p < NUM_PORTS; p++) enable_port(p, 1'b1, 1'b0);
  earliest = 1.0e18;
  for (int p = 0; p < NUM_PORTS; p++) begin
    channel[p].delay = uniform(20.0, 200.0);
    channel[p].phase = uniform(0.0, 360.0);
    rx_listening[p] = 1'b1;
    delivery_stream(p, FIRST_FRAMES + 2, rules_frames[p][FIRST_FRAMES-1].launch + 4 * slot, 1);
    if (rules_arrival[p][FIRST_FRAMES] < earliest) earliest = rules_arrival[p][FIRST_FRAMES];
  end
  wait_index(longint'(earliest) + longint'($urandom_range(int'(slot + slot / 2), 0)));
  for (int p = 0; p < NUM_PORTS; p++) begin
    enable_port(p, 1'b1, 1'b1);
    enabled[1][p] = strobe_index;
    $display("tb_top: first frames: port %0d enabled at sample %0d, delay %.3f samples, phase %.2f degrees", p,
             enabled[1][p], channel[p].delay, channel[p].phase);
  end
  latest = 0.0;
  for (int p = 0; p < NUM_PORTS; p++) if (rules_arrival[p][$] > latest) latest = rules_arrival[p][$];
  wait_index(longint'(latest) + 3 * slot);
  wait_packets(2 * slot);

  // Each link's first good frame, counted from the first frame that reaches the
  // converter after the enable. The DAC power is judged per round, as its nominal
  // value follows the modulation.
  for (int p = 0; p < NUM_PORTS; p++) begin
    check_port_counters(p, 1'b0);
    check(magnitude(channel[p].measured_power() / channel[p].nominal_power - 1.0) < 0.1,
          $sformatf("first frames: port %0d %s DAC power %.0f differs from the nominal %.0f by more than 10%%", p,
                    mod_name(modulation), channel[p].measured_power(), channel[p].nominal_power));
    channel[p].power_sum = 0.0;
    channel[p].power_count = 0;
    delivery_check(p, $sformatf("first frames %s %.0f dB offset %.2f%%", mod_name(modulation), ebn0_db,
                                100.0 * first_offset[p]));
    for (int link = 0; link < 2; link++) begin
      int number = 0, found = -1, later_missing = 0;
      foreach (rules_frames[p][k])
        if (delivery_group[p][k] == link && rules_arrival[p][k] > real'(enabled[link][p])) begin
          number++;
          if (found < 0 && delivery_packet[p][k] >= 0 && rules_ok[p][delivery_packet[p][k]]) found = number;
          else if (found >= 0 && (delivery_packet[p][k] < 0 || !rules_ok[p][delivery_packet[p][k]])) later_missing++;
        end
      first_links++;
      if (found > 0 && found <= FIRST_WITHIN) first_in_bound++;
      $display("tb_top: first frames: %s %.0f dB offset %.2f%% port %0d %s: first good frame %0d of %0d, %0d later frames without a good packet",
               mod_name(modulation), ebn0_db, 100.0 * first_offset[p], p, (link == 0) ? "from reset" : "from receive enable",
               found, number, later_missing);
    end
  end
endtask

// A 180 degree slip at payload symbol 1, 2 or 10 of a frame in lock, and the link cut
// from that frame's last payload symbol (cut point -1), from its next header (0) or from
// 1 to 12 symbols into that header, for two slots while the transmitter keeps sending.
// Two thirds of the trials cut at -1 or 0, where the next header position holds noise
// alone.
// Every modulation runs at 8 and at 4 dB, and the large build runs each port on a plant
// of its own with its own trials.
localparam int SLIP_CUT_TRIALS = 63;
localparam int SLIP_CUT_WAIT_SLOTS = 40;

// Outcomes of the slipped frame
localparam int SLIP_SENT = 0;
localparam int SLIP_COMPLEMENT = 1;
localparam int SLIP_UNCONF = 2;
localparam int SLIP_FAILED = 3;
localparam int SLIP_NONE = 4;
localparam int SLIP_OUTCOMES = 5;

int slip_cut_serial = 0;
int slip_cut_counts[3][2][SLIP_OUTCOMES];
int slip_cut_symbols[3] = '{1, 2, 10};
string slip_cut_outcome_names[SLIP_OUTCOMES] = '{"with SYN_OK and UNCONF clear as sent",
                                                  "with SYN_OK and UNCONF clear as the complement",
                                                  "with UNCONF", "with SYN_OK clear", "not at all"};

// Three trials in a row share a cut point, which runs -1, 0, 1, -1, 0, 2 and so on
function automatic int slip_cut_point(int serial);
  int block = serial / 3;
  if (block % 3 < 2) return block % 3 - 1;
  return (block / 3) % 12 + 1;
endfunction

task automatic test_rec_slip_cut();
  /*verilator no_inline_task*/
  int modes[3] = '{MOD_BPSK, MOD_QPSK, MOD_OQPSK};
  real levels[2] = '{8.0, 4.0};
  int trials = SLIP_CUT_TRIALS;
  int corrupt = 0;
  void'($value$plusargs("trials=%d", trials));
  foreach (slip_cut_counts[m, l, o]) slip_cut_counts[m][l][o] = 0;
  foreach (modes[m]) foreach (levels[l]) slip_cut_round(modes[m], m, levels[l], l, trials);

  foreach (modes[m]) begin
    int total = 0;
    for (int l = 0; l < 2; l++) for (int o = 0; o < SLIP_OUTCOMES; o++) total += slip_cut_counts[m][l][o];
    $display("tb_top: slip and cut: %s, %0d trials:", mod_name(modes[m]), total);
    for (int o = 0; o < SLIP_OUTCOMES; o++)
      $display("tb_top: slip and cut: %s   slipped frame %-48s %3d at 8 dB, %3d at 4 dB", mod_name(modes[m]),
               slip_cut_outcome_names[o], slip_cut_counts[m][0][o], slip_cut_counts[m][1][o]);
    corrupt += slip_cut_counts[m][0][SLIP_COMPLEMENT] + slip_cut_counts[m][1][SLIP_COMPLEMENT];
  end
  check(corrupt == 0, $sformatf("slip and cut: %0d slipped frames delivered as the complement of their payload with SYN_OK and UNCONF clear (data corruption)",
                                corrupt));
endtask

task automatic slip_cut_round(int modulation, int mode_row, real ebn0_db, int level_row, int trials);
  /*verilator no_inline_task*/
  longint slot = slot_length(modulation, 0);
  longint first, stop;
  longint next_launch[NUM_PORTS], free_from[NUM_PORTS], last_lock[NUM_PORTS];
  int quota = (trials + NUM_PORTS - 1) / NUM_PORTS;
  int done[NUM_PORTS];
  int trial_port[$], trial_frame[$], trial_symbol[$], trial_point[$];
  longint trial_slip[$], trial_cut[$];
  string link_text, name;
  bit busy;
  bit [31:0] status;
  name = $sformatf("slip and cut %s %.0f dB", mod_name(modulation), ebn0_db);
  watchdog_cycles = cycle + longint'(quota) * 16 * slot * 15 + 40 * slot * 15;

  // Links, each with a plant of its own
  reset_dut();
  fresh_models();
  delivery_clear();
  sim_modulation = modulation;
  sim_phase = -1.0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    channel[p].slips_at.delete();
    channel[p].slips_degrees.delete();
    channel[p].gap_at.delete();
    channel[p].gap_length.delete();
    sim_link(p, 0, ebn0_db, -1.0, 0.0, 0.0, link_text);
    $display("tb_top: %s: port %0d: %s", name, p, link_text);
    delivery_scoreboard(p, 20 * quota + 40);
    done[p] = 0;
    free_from[p] = 0;
    last_lock[p] = strobe_index;
  end
  first = launch_ahead(0, 2);
  for (int p = 0; p < NUM_PORTS; p++) next_launch[p] = first;

  // Trials. A port takes its next trial once it is locked again after its last cut,
  // on the first frame that reaches the converter at least a quarter slot later.
  do begin
    busy = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (next_launch[p] < tb_time + 6 * slot) begin
        delivery_stream(p, 1, next_launch[p], 0);
        next_launch[p] += slot;
      end
      if (done[p] >= quota) continue;
      busy = 1'b1;
      if (strobe_index < free_from[p]) continue;
      read_reg(port_reg(p, PREG_STATUS), status);
      if (status[1:0] != 2) begin
        if (strobe_index - last_lock[p] > SLIP_CUT_WAIT_SLOTS * slot) begin
          fail($sformatf("%s: port %0d not locked within %0d slots for trial %0d", name, p, SLIP_CUT_WAIT_SLOTS,
                         done[p]));
          done[p] = quota;
        end
        continue;
      end
      begin
        int k = 0, symbol = slip_cut_symbols[slip_cut_serial % 3], point = slip_cut_point(slip_cut_serial);
        longint slip, cut;
        while (rules_arrival[p][k] < real'(strobe_index + slot / 4)) k++;
        slip = longint'($floor(rules_arrival[p][k])) + (13 + symbol) * 4 - 1;
        cut = longint'($floor(rules_arrival[p][k+1])) + point * 4 - 1;
        channel[p].slips_at.push_back(slip);
        channel[p].slips_degrees.push_back(180.0);
        channel[p].gap_at.push_back(cut);
        channel[p].gap_length.push_back(2 * slot);
        trial_port.push_back(p);
        trial_frame.push_back(k);
        trial_symbol.push_back(symbol);
        trial_point.push_back(point);
        trial_slip.push_back(slip);
        trial_cut.push_back(cut);
        slip_cut_serial++;
        done[p]++;
        free_from[p] = cut + 3 * slot;
        last_lock[p] = free_from[p];
      end
    end
    if (busy) wait_samples(slot / 8);
  end while (busy);

  // Decisions of the last trials, with the streams still running
  stop = 0;
  for (int p = 0; p < NUM_PORTS; p++) if (free_from[p] > stop) stop = free_from[p];
  wait_index(stop + 3 * slot);
  for (int p = 0; p < NUM_PORTS; p++) begin
    check_port_counters(p, 1'b0);
    check(magnitude(channel[p].measured_power() / channel[p].nominal_power - 1.0) < 0.1,
          $sformatf("%s: port %0d DAC power %.0f differs from the nominal %.0f by more than 10%%", name, p,
                    channel[p].measured_power(), channel[p].nominal_power));
    channel[p].power_sum = 0.0;
    channel[p].power_count = 0;
    delivery_check(p, name);
  end

  // Outcome of each slipped frame. A complement with UNCONF clear is placed by its
  // payload, since the delivery check has refused it.
  foreach (trial_port[t]) begin
    int p = trial_port[t], k = trial_frame[t], j = delivery_packet[p][trial_frame[t]], outcome;
    string seen;
    outcome = SLIP_NONE;
    seen = "no packet";
    for (int n = 0; n < rules_info[p].size(); n++)
      if (rules_ok[p][n] && !rules_unconf[p][n] && rules_info[p][n] == ~rules_frames[p][k].info) j = n;
    if (j >= 0) begin
      seen = $sformatf("seq %0d status %04x arrival %.3f", rules_seq[p][j], rules_status[p][j][15:0],
                       rules_stamp[p][j]);
      if (rules_unconf[p][j]) outcome = SLIP_UNCONF;
      else if (!rules_ok[p][j]) outcome = SLIP_FAILED;
      else if (rules_info[p][j] == rules_frames[p][k].info) outcome = SLIP_SENT;
      else outcome = SLIP_COMPLEMENT;
      if (rules_ok[p][j] && rules_info[p][j] == ~rules_frames[p][k].info) seen = {seen, ", the complement"};
    end
    slip_cut_counts[mode_row][level_row][outcome]++;
    $display("tb_top: %s: port %0d frame %0d (arrival %.3f): slip at symbol %0d (strobe %0d), cut point %0d (strobe %0d): %s",
             name, p, k, delivery_plant_time(p, k), trial_symbol[t], trial_slip[t], trial_point[t], trial_cut[t], seen);
    if (outcome == SLIP_COMPLEMENT)
      fail($sformatf("%s: port %0d (delay %.3f, phase %.2f) frame %0d arriving at %.3f, slipped by 180 degrees at payload symbol %0d and cut for two slots from cut point %0d, is delivered as %s with SYN_OK and UNCONF clear (data corruption)",
                     name, p, channel[p].delay, channel[p].phase, k, delivery_plant_time(p, k), trial_symbol[t],
                     trial_point[t], seen));
  end
endtask
