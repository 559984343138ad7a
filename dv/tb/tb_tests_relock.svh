// Arrival times of the first frames in lock after each way into lock, included in tb_top

localparam int RELOCK_LOSS = 0;
localparam int RELOCK_RESTART = 1;
localparam int RELOCK_ENABLE = 2;
localparam int RELOCK_RESET = 3;
localparam int RELOCK_PATHS = 4;
localparam real RELOCK_EBN0 = 20.0;
localparam int RELOCK_WAIT_SLOTS = 24;

// Trial states of a port in a stream round
localparam int RELOCK_HOLD = 0;
localparam int RELOCK_CUT = 1;
localparam int RELOCK_BEFORE_DISABLE = 2;
localparam int RELOCK_DISABLED = 3;

// A cut changes the plant in every trial, every Nth, or never with 0. A trial starts
// that many slots into the lock.
int relock_change_every = 1;
int relock_hold_slots = 2;
// In every second trial, or in all with relock_fixed_cut, the signal returns 14 symbols
// after the reference point of the fourth frame cut. In the others it returns at a
// random point from the end of the third missing header to two slots later.
bit relock_fixed_cut = 1'b0;
// With relock_offset_high above zero, each plant's carrier offset has a magnitude from
// relock_offset_low to relock_offset_high (fractions of the symbol rate) and either sign.
// With relock_phase_here, the plant's random phase is that of the carrier at the sample
// that sets it.
real relock_offset_low = 0.0;
real relock_offset_high = 0.0;
bit relock_phase_here = 1'b0;
// Added to the name of a stream round in its messages
string relock_round_label = "";
// With relock_last_waits, a stream round ends only once the last trial of each port has
// its first good packet or the recovery bound has passed, not already at its lock
bit relock_last_waits = 1'b0;
// Eb/N0 of every trial, and with relock_offset_range the magnitude of the carrier
// offset drawn between two bounds in percent of the symbol rate
real relock_ebn0 = RELOCK_EBN0;
bit relock_offset_range = 1'b0;
real relock_offset_min = 0.0;
real relock_offset_max = 1.0;

// The coarse word held after the first acquisition of each trial must lie within the
// phase loop's lock-in range in its first gear (0.21 % of the symbol rate, from the
// synchronization design). A bound module records every acquisition into these queues.
localparam real RELOCK_WORD_BOUND = 0.0021;
bit relock_check_word = 1'b0;
longint relock_acquired_index[NUM_PORTS][$];
longint relock_acquired_word[NUM_PORTS][$];

string relock_path_names[RELOCK_PATHS] = '{"loss of lock", "restart of the loops", "receive enable", "reset"};

// Results per path, modulation and LOG2F
int relock_trials_run[RELOCK_PATHS][3][5];
int relock_judged[RELOCK_PATHS][3][5];
int relock_drift_first[RELOCK_PATHS][3][5];
int relock_over_first[RELOCK_PATHS][3][5];
real relock_worst[RELOCK_PATHS][3][5];
real relock_second_worst[RELOCK_PATHS][3][5];
real relock_slots_sum[RELOCK_PATHS][3][5];
real relock_slots_max[RELOCK_PATHS][3][5];
int relock_frames_max[RELOCK_PATHS][3][5];
real relock_bound_max[RELOCK_PATHS][3][5];
int relock_over_total = 0;

// Trials of the current round per port: the first sample of the disturbance, the
// sample from which the signal is back (or the receive half enabled), and the plant
longint relock_disturb[NUM_PORTS][$];
longint relock_return[NUM_PORTS][$];
int relock_path[NUM_PORTS][$];
string relock_plant_text[NUM_PORTS][$];
real relock_offset_of[NUM_PORTS][$];

function automatic void relock_clear_trials();
  for (int p = 0; p < NUM_PORTS; p++) begin
    relock_disturb[p].delete();
    relock_return[p].delete();
    relock_path[p].delete();
    relock_plant_text[p].delete();
    relock_offset_of[p].delete();
    relock_acquired_index[p].delete();
    relock_acquired_word[p].delete();
  end
endfunction

function automatic real relock_edge_offset();
  real size = uniform(relock_offset_low, relock_offset_high);
  return $urandom_range(1, 0) ? size : -size;
endfunction

// A fresh clock error, carrier offset and phase from now on. The delay stays
// continuous, so no part of a frame already sent reaches the converter again, and the
// clock error steers it back when it nears the ends of 20 to 400 samples.
function automatic string relock_plant(int p, int log2f);
  real delay_now = channel[p].delay_at(strobe_index);
  real offset = (relock_offset_high > 0.0) ? relock_edge_offset() : uniform(-0.01, 0.01);
  real ppm = uniform(-200.0, 200.0);
  real turns;
  if (relock_offset_range)
    offset = ((offset < 0.0) ? -0.01 : 0.01) *
        (relock_offset_min + (relock_offset_max - relock_offset_min) * magnitude(offset) / 0.01);
  if (delay_now < 60.0) ppm = magnitude(ppm);
  if (delay_now > 360.0) ppm = -magnitude(ppm);
  channel[p].delay = delay_now;
  channel[p].origin = strobe_index;
  channel[p].ppm = ppm;
  channel[p].freq = offset / real'(4 << log2f);
  channel[p].phase = uniform(0.0, 360.0);
  if (relock_phase_here) begin
    turns = channel[p].freq * real'(strobe_index - channel[p].index_origin);
    channel[p].phase -= 360.0 * (turns - $floor(turns));
  end
  return $sformatf("offset %.3f%% of the symbol rate, %.1f ppm, delay %.3f samples at sample %0d", 100.0 * offset,
                   ppm, delay_now, strobe_index);
endfunction

// Frames that reach the converter after a plant change get their new arrival
function automatic void relock_arrivals_from(int p, longint index);
  foreach (rules_frames[p][k])
    if (rules_arrival[p][k] > real'(index))
      rules_arrival[p][k] = channel[p].arrival(index_of_time(rules_frames[p][k].launch));
endfunction

task automatic relock_link(int p, int modulation, int log2f);
  /*verilator no_inline_task*/
  configure_port(p, modulation, log2f);
  channel[p].gap_at.delete();
  channel[p].gap_length.delete();
  channel[p].power_sum = 0.0;
  channel[p].power_count = 0;
  channel[p].noise_on = 1;
  channel[p].ebn0_db = relock_ebn0;
  channel[p].ppm = 0.0;
  channel[p].origin = strobe_index;
  channel[p].delay = uniform(20.0, 200.0);
  relock_plant_text[p].push_back(relock_plant(p, log2f));
  relock_offset_of[p].push_back(channel[p].freq * real'(4 << log2f));
  channel[p].gain = 512.0 / $sqrt(channel[p].signal_power() / 2.0 + channel[p].noise_sigma() ** 2);
  enable_port(p, 1'b1, 1'b1);
endtask

// Every trial of the round on port p. Its first good packet (SYN_OK) must leave within
// the recovery bound, and every frame after it up to the next trial must decode. The
// first frame of a trial is the first whose header pulses are whole after the return,
// so its reference point comes 4 symbols or more after it. The frame just before the
// next disturbance is left out, because noise at its closing header can discard it.
// The
// delivery check has already judged the arrival time of every good packet against the
// bound, and here we collect the first one of each trial.
function automatic void relock_judge(int p, int modulation, int log2f, string name);
  /*verilator no_inline_task*/
  longint slot = slot_length(modulation, log2f);
  real samples = real'(4 << log2f);
  foreach (relock_return[p][t]) begin
    int path = relock_path[p][t];
    longint back = relock_return[p][t];
    longint limit = (t + 1 < relock_disturb[p].size()) ? relock_disturb[p][t+1] - slot :
                    longint'(rules_arrival[p][rules_arrival[p].size()-1]);
    int first = -1, found = -1, packet = -1, missing = 0;
    real error, slots, arrived;
    bit [31:0] status;
    string text;
    foreach (rules_frames[p][k]) if (first < 0 && rules_arrival[p][k] > real'(back) + 4.0 * samples) first = k;
    if (first < 0) begin
      fail($sformatf("%s: port %0d trial %0d: no frame sent after sample %0d", name, p, t, back));
      continue;
    end
    for (int k = first; k < rules_frames[p].size() && rules_arrival[p][k] < real'(limit); k++) begin
      int j = delivery_packet[p][k];
      if (found < 0 && j >= 0 && rules_ok[p][j]) begin
        found = k;
        packet = j;
      end else if (found >= 0 && (j < 0 || !rules_ok[p][j])) begin
        missing++;
      end
    end
    relock_trials_run[path][modulation][log2f]++;
    if (found < 0) begin
      fail($sformatf("%s: port %0d trial %0d, %s (%s): no good packet from the frames sent after sample %0d", name, p,
                     t, relock_path_names[path], relock_plant_text[p][t], back));
      continue;
    end
    status = rules_status[p][packet];
    error = (rules_stamp[p][packet] - delivery_plant_time(p, found)) / samples;
    slots = real'(rules_out_index[p][packet] - back) / real'(slot);
    arrived = (real'(rules_out_index[p][packet]) - rules_arrival[p][first]) / real'(slot);
    text = $sformatf("%s: port %0d trial %0d, %s (%s): back at sample %0d, first good frame is frame %0d after it (seq %0d, status %04x), arrival %.4f, plant %.4f, error %.4f symbols (%.3f samples), out %.2f slots after the return and %.2f after the first frame's arrival",
                     name, p, t, relock_path_names[path], relock_plant_text[p][t], back, found - first + 1, rules_seq[p][packet],
                     status[15:0], rules_stamp[p][packet], delivery_plant_time(p, found), error, error * samples, slots,
                     arrived);
    $display("relock: %s", text);
    if (!stamp_exempt(status)) begin
      relock_judged[path][modulation][log2f]++;
      if (magnitude(error) > relock_worst[path][modulation][log2f]) begin
        relock_second_worst[path][modulation][log2f] = relock_worst[path][modulation][log2f];
        relock_worst[path][modulation][log2f] = magnitude(error);
      end else if (magnitude(error) > relock_second_worst[path][modulation][log2f]) begin
        relock_second_worst[path][modulation][log2f] = magnitude(error);
      end
      if (magnitude(error) > ARRIVAL_BOUND) begin
        relock_over_first[path][modulation][log2f]++;
        relock_over_total++;
      end
    end else if (status[12]) begin
      relock_drift_first[path][modulation][log2f]++;
    end
    relock_slots_sum[path][modulation][log2f] += slots;
    if (arrived > relock_bound_max[path][modulation][log2f]) relock_bound_max[path][modulation][log2f] = arrived;
    if (slots > relock_slots_max[path][modulation][log2f]) relock_slots_max[path][modulation][log2f] = slots;
    if (found - first + 1 > relock_frames_max[path][modulation][log2f])
      relock_frames_max[path][modulation][log2f] = found - first + 1;
    check(rules_out_index[p][packet] <= longint'(rules_arrival[p][first]) + RECOVERY_SLOTS * slot,
          $sformatf("%s: port %0d trial %0d: first good packet out at sample %0d, after the recovery bound of %0d slots from the first frame's arrival %.1f",
                    name, p, t, rules_out_index[p][packet], RECOVERY_SLOTS, rules_arrival[p][first]));
    check(missing == 0, $sformatf("%s: port %0d trial %0d: %0d frames after the first good one without a good packet",
                                  name, p, t, missing));
    if (relock_check_word) relock_judge_word(p, t, back, limit, name);
  end
endfunction

// The first acquisition after the return of trial t, in cycles per symbol, against
// the plant's carrier offset
function automatic void relock_judge_word(int p, int t, longint back, longint limit, string name);
  /*verilator no_inline_task*/
  int found = -1;
  real word, error;
  foreach (relock_acquired_index[p][j])
    if (found < 0 && relock_acquired_index[p][j] > back && relock_acquired_index[p][j] < limit) found = j;
  if (found < 0) begin
    fail($sformatf("%s: port %0d trial %0d: no acquisition of the coarse loop recorded after sample %0d", name, p, t,
                   back));
    return;
  end
  word = real'(relock_acquired_word[p][found]) / 4294967296.0 * 4.0;
  error = word - relock_offset_of[p][t];
  $display("relock: %s: port %0d trial %0d: coarse word %.4f%% at sample %0d, plant %.4f%%, error %.4f%%", name, p, t,
           100.0 * word, relock_acquired_index[p][found], 100.0 * relock_offset_of[p][t], 100.0 * error);
  check(magnitude(error) <= RELOCK_WORD_BOUND,
        $sformatf("%s: port %0d trial %0d: coarse word %.4f%% of the symbol rate held after the return, %.4f%% from the plant's offset, beyond %.2f%%",
                  name, p, t, 100.0 * word, 100.0 * error, 100.0 * RELOCK_WORD_BOUND));
endfunction

function automatic bit relock_good_since(int p, longint back);
  foreach (rules_ok[p][j]) if (rules_ok[p][j] && rules_out_index[p][j] > back) return 1'b1;
  return 1'b0;
endfunction

// Polls port p's lock state, and fails the trial once the port has been out of lock too long
task automatic relock_locked(int p, longint since, longint slot, string name, output bit locked, output bit expired);
  /*verilator no_inline_task*/
  bit [31:0] status;
  read_reg(port_reg(p, PREG_STATUS), status);
  locked = (status[1:0] == 2'd2);
  expired = !locked && strobe_index - since > RELOCK_WAIT_SLOTS * slot;
  if (expired)
    fail($sformatf("%s: port %0d not locked within %0d slots after sample %0d", name, p, RELOCK_WAIT_SLOTS, since));
endtask

// One running stream per port with trials of the paths in the mask (bit per path), taken
// in turn.
// A loss cuts the signal, noise kept, from 2 symbols before the reference point of a
// frame to 14 symbols after that of the third frame after it, so four headers are
// missing. A restart cuts it for as long again as the fixed wait and three slots, so
// that the port also restarts its loops on its own before the signal returns. A
// receive enable trial sends an idle slot, disables the receive half after its header
// and enables it again up to one and a half slots later. The plant changes in the
// middle of each cut and at each disable.
task automatic relock_stream_round(int paths, int modulation, int log2f, int trials);
  /*verilator no_inline_task*/
  longint slot = slot_length(modulation, log2f);
  longint symbol = longint'(4 << log2f);
  longint first;
  longint next_launch[NUM_PORTS], free_from[NUM_PORTS], since[NUM_PORTS];
  longint change_at[NUM_PORTS], disable_at[NUM_PORTS], enable_at[NUM_PORTS], hold_until[NUM_PORTS];
  int state[NUM_PORTS], done[NUM_PORTS];
  bit gave_up[NUM_PORTS];
  int quota = (trials + NUM_PORTS - 1) / NUM_PORTS;
  int restart_frames = 3, path, turn[NUM_PORTS];
  bit busy, locked, expired;
  string name;
  name = $sformatf("relock stream, %s F = %0d", mod_name(modulation), 1 << log2f);
  if (relock_round_label != "") name = {name, ", ", relock_round_label};
  while (real'(restart_frames - 2) * real'(frame_symbols(modulation)) <
         real'(LOCK_WAIT_SYMBOLS + 3 * frame_symbols(modulation) + 100))
    restart_frames++;
  watchdog_cycles = cycle + longint'(quota + 2) * (RELOCK_WAIT_SLOTS + relock_hold_slots + restart_frames + 4) * slot * 15;

  reset_dut();
  fresh_models();
  delivery_clear();
  relock_clear_trials();
  for (int p = 0; p < NUM_PORTS; p++) begin
    relock_plant_text[p].delete();
    relock_link(p, modulation, log2f);
    $display("relock: %s: port %0d: %s", name, p, relock_plant_text[p][0]);
    relock_plant_text[p].delete();
    relock_offset_of[p].delete();
    delivery_scoreboard(p, 40 * quota + 40);
    state[p] = RELOCK_HOLD;
    done[p] = 0;
    gave_up[p] = 1'b0;
    free_from[p] = 0;
    since[p] = strobe_index;
    change_at[p] = -1;
    hold_until[p] = -1;
    turn[p] = 0;
  end
  first = launch_ahead(0, 2);
  for (int p = 0; p < NUM_PORTS; p++) next_launch[p] = first;

  do begin
    busy = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (next_launch[p] < tb_time + 6 * slot) begin
        delivery_stream(p, 1, next_launch[p], 0);
        next_launch[p] += slot;
      end

      // Plant change inside a cut
      if (change_at[p] >= 0 && strobe_index >= change_at[p]) begin
        relock_plant_text[p].push_back(relock_plant(p, log2f));
        relock_offset_of[p].push_back(channel[p].freq * real'(4 << log2f));
        relock_arrivals_from(p, strobe_index);
        change_at[p] = -1;
      end

      // Receive disable with a plant change, and the enable after it
      if (state[p] == RELOCK_BEFORE_DISABLE && strobe_index >= disable_at[p]) begin
        enable_port(p, 1'b1, 1'b0);
        rx_listening[p] = 1'b1;
        relock_disturb[p].push_back(strobe_index);
        relock_plant_text[p].push_back(relock_plant(p, log2f));
        relock_offset_of[p].push_back(channel[p].freq * real'(4 << log2f));
        relock_arrivals_from(p, strobe_index);
        enable_at[p] = strobe_index + 1 + longint'($urandom_range(int'(slot + slot / 2), 0));
        state[p] = RELOCK_DISABLED;
      end
      if (state[p] == RELOCK_DISABLED && strobe_index >= enable_at[p]) begin
        enable_port(p, 1'b1, 1'b1);
        relock_return[p].push_back(strobe_index);
        since[p] = strobe_index;
        free_from[p] = strobe_index + slot;
        state[p] = RELOCK_HOLD;
      end
      if (state[p] == RELOCK_BEFORE_DISABLE || state[p] == RELOCK_DISABLED) begin
        busy = 1'b1;
        continue;
      end

      if (done[p] >= quota && strobe_index >= free_from[p] && change_at[p] < 0) begin
        // The last trial needs its lock back before the round ends. A wrong lock would
        // otherwise end the stream before the recovery bound.
        if (since[p] >= 0) begin
          relock_locked(p, since[p], slot, name, locked, expired);
          if (locked || expired) since[p] = -1;
          else busy = 1'b1;
          if (expired) gave_up[p] = 1'b1;
        end
        if (since[p] < 0 && relock_last_waits && !gave_up[p] && relock_return[p].size() > 0 &&
            !relock_good_since(p, relock_return[p][$]) &&
            strobe_index < relock_return[p][$] + longint'(RECOVERY_SLOTS + 2) * slot)
          busy = 1'b1;
        continue;
      end
      busy = 1'b1;
      if (strobe_index < free_from[p]) continue;
      relock_locked(p, since[p], slot, name, locked, expired);
      if (expired) begin
        done[p] = quota;
        since[p] = -1;
        continue;
      end
      if (!locked) continue;
      // A lock can outlive the cut, as noise at a silent position may pass for a header,
      // and then comes before any good packet, so the next trial also waits for the
      // first good packet after the return, or for the recovery bound to pass
      if (relock_return[p].size() > 0 && !relock_good_since(p, relock_return[p][$]) &&
          strobe_index < relock_return[p][$] + longint'(RECOVERY_SLOTS + 2) * slot)
        continue;
      if (hold_until[p] < 0) begin
        hold_until[p] = strobe_index + longint'(relock_hold_slots - 1) * slot;
        continue;
      end
      if (strobe_index < hold_until[p]) continue;
      hold_until[p] = -1;

      // Next trial, some slots into the lock
      do begin
        path = turn[p] % RELOCK_RESET;
        turn[p]++;
      end while (!paths[path]);
      relock_path[p].push_back(path);
      if (path == RELOCK_ENABLE) begin
        longint idle_launch = next_launch[p];
        next_launch[p] += slot;
        disable_at[p] = longint'($floor(channel[p].arrival(index_of_time(idle_launch)))) + 20 * symbol;
        state[p] = RELOCK_BEFORE_DISABLE;
      end else begin
        int k = 0;
        longint cut, back;
        while (rules_arrival[p][k] < real'(strobe_index + slot)) k++;
        cut = longint'($floor(rules_arrival[p][k])) - 2 * symbol;
        if (relock_fixed_cut || done[p] % 2 == 0)
          back = longint'($floor(rules_arrival[p][k])) + longint'((path == RELOCK_RESTART) ? restart_frames : 3) * slot +
              14 * symbol;
        else
          back = longint'($floor(rules_arrival[p][k])) + longint'((path == RELOCK_RESTART) ? restart_frames - 1 : 2) * slot +
              13 * symbol + longint'($urandom_range(int'(2 * slot), 0));
        channel[p].gap_at.push_back(cut);
        channel[p].gap_length.push_back(back - cut);
        if (relock_change_every > 0 && done[p] % relock_change_every == 0) change_at[p] = cut + (back - cut) / 2;
        else begin
          relock_plant_text[p].push_back("plant kept");
          relock_offset_of[p].push_back(channel[p].freq * real'(4 << log2f));
        end
        relock_disturb[p].push_back(cut);
        relock_return[p].push_back(back);
        $display("relock: %s: port %0d trial %0d, %s: signal cut from sample %0d (frame %0d at %.3f) to %0d", name, p,
                 done[p], relock_path_names[path], cut, k, rules_arrival[p][k], back);
        free_from[p] = back + slot;
        since[p] = back;
      end
      done[p]++;
    end
    if (busy) wait_samples(slot / 8);
  end while (busy);

  // Every frame decided, then the checks
  for (int p = 0; p < NUM_PORTS; p++) wait_index(longint'(rules_arrival[p][rules_arrival[p].size()-1]) + 3 * slot);
  for (int p = 0; p < NUM_PORTS; p++) begin
    check_port_counters(p, 1'b0);
    delivery_restarts[p] = relock_disturb[p];
    delivery_check(p, name);
    relock_judge(p, modulation, log2f, name);
  end
endtask

// Trials from reset: each resets the design, sets up fresh plants and enables the
// ports, and runs the stream until a few frames after the lock
task automatic relock_reset_round(int modulation, int log2f, int trials);
  /*verilator no_inline_task*/
  longint slot = slot_length(modulation, log2f);
  longint next_launch, stop;
  bit done[NUM_PORTS];
  bit busy, locked, expired;
  int quota = (trials + NUM_PORTS - 1) / NUM_PORTS;
  string name;
  name = $sformatf("relock after a reset, %s F = %0d", mod_name(modulation), 1 << log2f);
  for (int trial = 0; trial < quota; trial++) begin
    watchdog_cycles = cycle + longint'(RELOCK_WAIT_SLOTS + 16) * slot * 15;
    reset_dut();
    fresh_models();
    delivery_clear();
    relock_clear_trials();
    for (int p = 0; p < NUM_PORTS; p++) begin
      relock_link(p, modulation, log2f);
      relock_disturb[p].push_back(strobe_index);
      relock_return[p].push_back(strobe_index);
      relock_path[p].push_back(RELOCK_RESET);
      delivery_scoreboard(p, 40);
      done[p] = 1'b0;
    end
    next_launch = launch_ahead(0, 2);
    stop = -1;
    do begin
      busy = 1'b0;
      while (next_launch < tb_time + 6 * slot && (stop < 0 || next_launch < stop)) begin
        for (int p = 0; p < NUM_PORTS; p++) delivery_stream(p, 1, next_launch, 0);
        next_launch += slot;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (done[p]) continue;
        relock_locked(p, relock_return[p][0], slot, name, locked, expired);
        done[p] = locked || expired;
        if (!done[p]) busy = 1'b1;
      end
      if (busy) wait_samples(slot / 8);
    end while (busy);

    // Four frames after the last lock, then every frame decided
    stop = next_launch + 4 * slot;
    while (next_launch < stop) begin
      for (int p = 0; p < NUM_PORTS; p++) delivery_stream(p, 1, next_launch, 0);
      next_launch += slot;
    end
    for (int p = 0; p < NUM_PORTS; p++) wait_index(longint'(rules_arrival[p][rules_arrival[p].size()-1]) + 3 * slot);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check_port_counters(p, 1'b0);
      delivery_restarts[p] = relock_disturb[p];
      delivery_check(p, name);
      relock_judge(p, modulation, log2f, name);
    end
  end
endtask

function automatic void relock_clear_results();
  foreach (relock_trials_run[a, m, f]) begin
    relock_trials_run[a][m][f] = 0;
    relock_judged[a][m][f] = 0;
    relock_drift_first[a][m][f] = 0;
    relock_over_first[a][m][f] = 0;
    relock_worst[a][m][f] = 0.0;
    relock_second_worst[a][m][f] = 0.0;
    relock_slots_sum[a][m][f] = 0.0;
    relock_slots_max[a][m][f] = 0.0;
    relock_frames_max[a][m][f] = 0;
    relock_bound_max[a][m][f] = 0.0;
  end
endfunction

// Test sets: the cut of four headers at QPSK F = 1 over many trials, every path at each
// modulation, at F = 1 and 2, at F = 4, and over F = 1 to 16 in the long run, and the
// restart path at OQPSK F = 1 with the signal back 30 dB above the noise at 0.9 to 1 %
// offset, where the coarse word held after the return is judged too
task automatic test_relock(string name);
  /*verilator no_inline_task*/
  int modes[3] = '{MOD_BPSK, MOD_QPSK, MOD_OQPSK};
  int trials, min_log2f, max_log2f;
  relock_clear_results();
  void'($value$plusargs("relock_change_every=%d", relock_change_every));
  void'($value$plusargs("relock_hold=%d", relock_hold_slots));
  relock_fixed_cut = $test$plusargs("relock_fixed_cut");
  // A strong return at the edge of the clean offset range
  if (name == "tb_relock_strong_return") begin
    relock_check_word = 1'b1;
    relock_offset_range = 1'b1;
    relock_offset_min = 0.9;
    relock_offset_max = 1.0;
    relock_ebn0 = 30.0;
  end
  void'($value$plusargs("relock_ebn0=%f", relock_ebn0));
  if ($value$plusargs("relock_offset_min=%f", relock_offset_min)) relock_offset_range = 1'b1;
  if ($value$plusargs("relock_offset_max=%f", relock_offset_max)) relock_offset_range = 1'b1;
  if (name == "tb_relock_loss") begin
    int rounds = 1;
    trials = 120;
    void'($value$plusargs("trials=%d", trials));
    void'($value$plusargs("rounds=%d", rounds));
    for (int round = 0; round < rounds; round++) relock_stream_round(1 << RELOCK_LOSS, MOD_QPSK, 0, trials);
  end else begin
    // Paths as a mask of bits (the reset bit runs the reset rounds), modulations as
    // a mask of MOD values
    int paths = (1 << RELOCK_LOSS) | (1 << RELOCK_RESTART) | (1 << RELOCK_ENABLE) | (1 << RELOCK_RESET);
    int modulations = (1 << MOD_BPSK) | (1 << MOD_QPSK) | (1 << MOD_OQPSK);
    if (name == "tb_relock_strong_return") begin
      paths = 1 << RELOCK_RESTART;
      modulations = 1 << MOD_OQPSK;
    end
    void'($value$plusargs("relock_paths=%d", paths));
    void'($value$plusargs("relock_mods=%d", modulations));
    trials = (name == "tb_relock_long") ? 8 : (name == "tb_relock_paths") ? 2 :
        (name == "tb_relock_strong_return") ? 8 : 1;
    min_log2f = (name == "tb_relock_paths_f4") ? 2 : 0;
    max_log2f = (name == "tb_relock_long") ? 4 : (name == "tb_relock_paths_f4") ? 2 :
        (name == "tb_relock_strong_return") ? 0 : 1;
    void'($value$plusargs("trials=%d", trials));
    void'($value$plusargs("min_log2f=%d", min_log2f));
    void'($value$plusargs("max_log2f=%d", max_log2f));
    for (int log2f = min_log2f; log2f <= max_log2f; log2f++)
      foreach (modes[m]) begin
        if (!modulations[modes[m]]) continue;
        if ((paths & ~(1 << RELOCK_RESET)) != 0)
          relock_stream_round(paths & ~(1 << RELOCK_RESET), modes[m], log2f, 3 * trials);
        if (paths[RELOCK_RESET]) relock_reset_round(modes[m], log2f, trials);
      end
  end
  relock_report();
endtask

function automatic void relock_report();
  /*verilator no_inline_task*/
  int total = 0;
  $display("relock: first good frame in lock per path, modulation and F: trials, judged (TDRIFT and TSET clear), TDRIFT set, worst and second worst |error| in symbols, beyond 0.1, mean and worst slots from the return to its packet, worst slots from the first frame's arrival to it (bound 12), worst frame number");
  for (int a = 0; a < RELOCK_PATHS; a++)
    for (int m = 0; m < 3; m++)
      for (int f = 0; f < 5; f++) begin
        int run = relock_trials_run[a][m][f];
        if (run == 0) continue;
        total += run;
        $display("relock: %-20s %-5s F = %2d: %3d trials, %3d judged, %2d TDRIFT, worst %.4f, second %.4f, %2d beyond, slots mean %.2f max %.2f, from arrival max %.2f, frame max %0d",
                 relock_path_names[a], mod_name(m), 1 << f, run, relock_judged[a][m][f], relock_drift_first[a][m][f],
                 relock_worst[a][m][f], relock_second_worst[a][m][f], relock_over_first[a][m][f],
                 relock_slots_sum[a][m][f] / real'(run), relock_slots_max[a][m][f], relock_bound_max[a][m][f],
                 relock_frames_max[a][m][f]);
      end
  check(total > 0, "relock: no trial ran");
  $display("relock: %0d trials, %0d first good frames beyond %.2f of a symbol with TDRIFT and TSET clear", total,
           relock_over_total, ARRIVAL_BOUND);
endfunction
