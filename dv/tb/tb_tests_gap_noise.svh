// Top-level tests of noise at header positions in short gaps of BPSK streams, included in tb_top

// In a gap shorter than the presence rule's, noise opens a BPSK frame one symbol off
// the slot at this share of the silent positions, and passes the lock threshold at the
// slot itself at up to the second share (interface specification, "Silent slots and
// gaps"). Each rate test fails when its count is one that the binomial distribution at
// its rate exceeds with a probability of at most GAP_NOISE_ALPHA.
localparam real GAP_NOISE_LOCK_RATE = 1.4e-4;
localparam real GAP_NOISE_SLOT_RATE = 6.0e-2;
localparam real GAP_NOISE_ALPHA = 1.0e-3;
localparam int GAP_NOISE_WAIT_SLOTS = 40;

// Counters are read this many symbols before a gapped header position and after it,
// well clear of the positions on either side
localparam int GAP_NOISE_READ_BEFORE = 120;
localparam int GAP_NOISE_READ_AFTER = 100;
localparam int GAP_NOISE_CLEAR_AFTER = 60;

// Cut from 2 to 12 symbols before the reference point to 14 to 28 after it, so that
// every symbol of the three windows of the position (one symbol early to one late) is
// cut at the pins
localparam real GAP_NOISE_BEFORE_LOW = 2.0;
localparam real GAP_NOISE_BEFORE_HIGH = 12.0;
localparam real GAP_NOISE_AFTER_LOW = 14.0;
localparam real GAP_NOISE_AFTER_HIGH = 28.0;

localparam int GAP_WINDOW_EARLY = 0;
localparam int GAP_WINDOW_NOMINAL = 1;
localparam int GAP_WINDOW_LATE = 2;
localparam int GAP_INSTANTS = 15;

typedef struct {
  int port;
  int frame;
  real cut_before;
  real cut_after;
  int frames_before;
  int loss_before;
  int frames_after;
  int loss_after;
  int state_after;
  // Model decisions on the noise: agreement of each window with the data header at the
  // frame's rotation, and whether any window could match a header in full
  int agree_data[3];
  bit full_match;
  bit history_kept;
  // Window given chosen noise in a directed trial, or -1
  int target;
} gap_trial_t;

gap_trial_t gap_trials[$];

function automatic int gap_header(int kind, int k);
  return (kind == 0) ? barker(k) : ((k % 2 == 0) ? barker(k) : -barker(k));
endfunction

// Smallest count c with P(X > c) <= alpha for X ~ Binomial(n, p)
function automatic int binomial_bound(int n, real p, real alpha);
  real term = $pow(1.0 - p, real'(n));
  real cumulative = term;
  int c = 0;
  while (1.0 - cumulative > alpha && c < n) begin
    term = term * real'(n - c) / real'(c + 1) * p / (1.0 - p);
    c++;
    cumulative += term;
  end
  return c;
endfunction

// Receive matched filter (33 taps at F = 1) on the ADC samples that the channel of port
// p kept, at strobe index t, derotated by the plant's carrier so that a header at the
// frame's rotation reads with its own signs on the I rail
function automatic void gap_filter(int p, real t, output real value_i, output real value_q, output bit kept);
  real angle, weight, sum_i = 0.0, sum_q = 0.0;
  longint first = longint'($ceil(t - 16.0)), last = longint'($floor(t + 16.0));
  int place;
  kept = 1'b1;
  for (longint n = first; n <= last; n++) begin
    place = int'(n % channel[p].HISTORY);
    if (channel[p].adc_history_index[place] != n) kept = 1'b0;
    weight = rrc((t - real'(n)) / 4.0, 0.35);
    sum_i += weight * real'(channel[p].adc_history_i[place]);
    sum_q += weight * real'(channel[p].adc_history_q[place]);
  end
  angle = channel[p].phase * PI / 180.0 + 2.0 * PI * channel[p].freq * t;
  value_i = sum_i * $cos(angle) + sum_q * $sin(angle);
  value_q = -sum_i * $sin(angle) + sum_q * $cos(angle);
endfunction

// Signs at the 15 symbol instants from one symbol before a header position to one after
// its last symbol. A value near zero, against the spread of the 15, is marginal: the
// receiver's small timing and carrier errors can turn its sign.
function automatic void gap_decide(real value_i[GAP_INSTANTS], real value_q[GAP_INSTANTS],
                                   output int sign_of[GAP_INSTANTS], output bit marginal[GAP_INSTANTS]);
  real power = 0.0, spread;
  for (int j = 0; j < GAP_INSTANTS; j++) power += value_i[j] * value_i[j] + value_q[j] * value_q[j];
  spread = $sqrt(power / real'(2 * GAP_INSTANTS));
  for (int j = 0; j < GAP_INSTANTS; j++) begin
    sign_of[j] = (value_i[j] < 0.0) ? -1 : 1;
    marginal[j] = magnitude(value_i[j]) < 0.25 * spread + 0.2 * magnitude(value_q[j]);
  end
endfunction

function automatic bit gap_signs(int p, real arrival, output int sign_of[GAP_INSTANTS],
                                 output bit marginal[GAP_INSTANTS]);
  real value_i[GAP_INSTANTS], value_q[GAP_INSTANTS];
  bit kept, all_kept = 1'b1;
  for (int j = 0; j < GAP_INSTANTS; j++) begin
    gap_filter(p, arrival + 4.0 * real'(j - 1), value_i[j], value_q[j], kept);
    all_kept &= kept;
  end
  gap_decide(value_i, value_q, sign_of, marginal);
  return all_kept;
endfunction

// Window w starts at instant w, so instant w + k holds header symbol k
function automatic int gap_agreement(int sign_of[GAP_INSTANTS], int w, int kind, int rotation);
  int count = 0;
  for (int k = 0; k < 13; k++) if (sign_of[w+k] == rotation * gap_header(kind, k)) count++;
  return count;
endfunction

// A full match (the search threshold) at some window, header kind and rotation, allowing
// every marginal symbol to go either way
function automatic bit gap_full_match(int sign_of[GAP_INSTANTS], bit marginal[GAP_INSTANTS]);
  for (int w = 0; w < 3; w++)
    for (int kind = 0; kind < 2; kind++)
      for (int rotation = -1; rotation <= 1; rotation += 2) begin
        int firm_against = 0;
        for (int k = 0; k < 13; k++)
          if (!marginal[w+k] && sign_of[w+k] != rotation * gap_header(kind, k)) firm_against++;
        if (firm_against == 0) return 1'b1;
      end
  return 1'b0;
endfunction

// Noise for the samples of a gap, in sigma units per rail, with the matched filter at
// the 13 instants of the target window set to the data header at the frame's rotation in
// 12 symbols and against it in the other. Each instant's projection on its pulse is
// reflected to the wanted sign, which keeps the noise white and Gaussian, because the
// pulses of distinct instants are orthogonal and the other instants keep their own
// noise. The one symbol against the header is drawn clear of zero, so that the
// receiver's small errors cannot make a full match of it. A draw is kept when no other
// window, kind or rotation comes near a threshold (every agreement lies within 4 to 9 of
// 13) and no window can match a header in full.
task automatic gap_script_noise(int p, real arrival, longint start, longint stop, int target);
  /*verilator no_inline_task*/
  real noise_i[$], noise_q[$], angle, value, norm, want, projection_i, projection_q;
  real value_i[GAP_INSTANTS], value_q[GAP_INSTANTS];
  int sign_of[GAP_INSTANTS], odd, agreement;
  bit marginal[GAP_INSTANTS];
  bit accepted = 1'b0;
  angle = channel[p].phase * PI / 180.0;
  for (int attempt = 0; attempt < 1000 && !accepted; attempt++) begin
    noise_i.delete();
    noise_q.delete();
    for (longint n = start; n < stop; n++) begin
      noise_i.push_back(gauss());
      noise_q.push_back(gauss());
    end
    odd = $urandom_range(12, 0);
    for (int pass = 0; pass < 2; pass++)
      for (int k = 0; k < 13; k++) begin
        real t = arrival + 4.0 * real'(target - 1 + k);
        projection_i = 0.0;
        projection_q = 0.0;
        norm = 0.0;
        for (longint n = start; n < stop; n++)
          if (magnitude(t - real'(n)) <= 16.0) begin
            value = rrc((t - real'(n)) / 4.0, 0.35);
            projection_i += value * noise_i[n-start];
            projection_q += value * noise_q[n-start];
            norm += value * value;
          end
        norm = $sqrt(norm);
        projection_i /= norm;
        projection_q /= norm;
        want = real'(gap_header(0, k) * ((k == odd) ? -1 : 1));
        value = magnitude(projection_i);
        if (pass == 0 && k == odd) while (value < 0.5 + 0.3 * magnitude(projection_q)) value = magnitude(gauss());
        want *= value;
        for (longint n = start; n < stop; n++)
          if (magnitude(t - real'(n)) <= 16.0)
            noise_i[n-start] += (want - projection_i) * rrc((t - real'(n)) / 4.0, 0.35) / norm;
      end

    // Decisions the receiver's filter will see, with the samples outside the gap taken as zero
    for (int j = 0; j < GAP_INSTANTS; j++) begin
      real t = arrival + 4.0 * real'(j - 1);
      value_i[j] = 0.0;
      value_q[j] = 0.0;
      for (longint n = start; n < stop; n++)
        if (magnitude(t - real'(n)) <= 16.0) begin
          value = rrc((t - real'(n)) / 4.0, 0.35);
          value_i[j] += value * noise_i[n-start];
          value_q[j] += value * noise_q[n-start];
        end
    end
    gap_decide(value_i, value_q, sign_of, marginal);
    accepted = (gap_agreement(sign_of, target, 0, 1) == 12) && !gap_full_match(sign_of, marginal);
    for (int w = 0; w < 3; w++)
      for (int kind = 0; kind < 2; kind++)
        for (int rotation = -1; rotation <= 1; rotation += 2) begin
          if (w == target && kind == 0) continue;
          agreement = gap_agreement(sign_of, w, kind, rotation);
          if (agreement < 4 || agreement > 9) accepted = 1'b0;
        end
  end
  check(accepted, $sformatf("port %0d: no noise draw for the %s window of the header position at %.2f", p,
                            gap_window_name(target), arrival));

  // Back to the plant's carrier
  for (longint n = start; n < stop; n++) begin
    channel[p].script_i[n] = noise_i[n-start] * $cos(angle) - noise_q[n-start] * $sin(angle);
    channel[p].script_q[n] = noise_i[n-start] * $sin(angle) + noise_q[n-start] * $cos(angle);
  end
endtask

function automatic string gap_window_name(int w);
  case (w)
    GAP_WINDOW_EARLY: return "early";
    GAP_WINDOW_NOMINAL: return "nominal";
    GAP_WINDOW_LATE: return "late";
    default: return "none";
  endcase
endfunction

// Gaps in the streams of the given ports at Eb/N0 ebn0_db, one every spacing slots of
// each port while it is locked, up to gaps in all. The stream runs on with data
// frames in every slot. RX_FRAMES, RX_LOSS and STATUS are read before and after each gapped
// position, and the model's hard decisions on the noise the receiver saw are kept. In a
// directed run, targets gives the window whose noise each gap is given.
task automatic gap_noise_run(string name, int gaps, int spacing, real ebn0_db, int ports[$], int targets[$]);
  /*verilator no_inline_task*/
  longint slot = slot_length(MOD_BPSK, 0);
  longint next_launch[NUM_PORTS], free_from[NUM_PORTS], last_lock[NUM_PORTS], first, stop;
  int quota = (gaps + ports.size() - 1) / ports.size();
  int done[NUM_PORTS], open_trial[NUM_PORTS], serial = 0;
  bit was_locked[NUM_PORTS];
  string link_text;
  bit busy;
  bit [31:0] status;
  longint last_start;

  // Losses of lock by the failure rule cost a relock each, which at 3 dB adds up to more
  // than the gaps themselves. No gap starts in the last stretch of the budget, so that
  // the gaps done are judged and a shortfall shows in the count.
  watchdog_cycles = cycle + longint'(3 * quota * spacing + 3 * GAP_NOISE_WAIT_SLOTS) * slot * 15;
  last_start = watchdog_cycles - longint'(2 * GAP_NOISE_WAIT_SLOTS) * slot * 15;

  reset_dut();
  fresh_models();
  delivery_clear();
  gap_trials.delete();
  sim_modulation = MOD_BPSK;
  sim_phase = -1.0;
  foreach (ports[i]) begin
    int p = ports[i];
    channel[p].gap_at.delete();
    channel[p].gap_length.delete();
    channel[p].script_i.delete();
    channel[p].script_q.delete();
    sim_link(p, 0, ebn0_db, -1.0, 0.0, 0.0, link_text);
    $display("tb_top: %s: port %0d: %s", name, p, link_text);
    delivery_scoreboard(p, 4 * quota + 40);
    done[p] = 0;
    free_from[p] = 0;
    last_lock[p] = strobe_index;
    open_trial[p] = -1;
    was_locked[p] = 1'b0;
    delivery_restarts[p].push_back(strobe_index);
  end
  first = launch_ahead(ports[0], 2);
  foreach (ports[i]) next_launch[ports[i]] = first;

  do begin
    busy = 1'b0;
    foreach (ports[i]) begin
      int p = ports[i];
      while (next_launch[p] < tb_time + 6 * slot) begin
        delivery_stream(p, 1, next_launch[p], 0);
        next_launch[p] += slot;
      end

      // Every loss of lock starts a recovery, in which the port may lock on a false grid
      read_reg(port_reg(p, PREG_STATUS), status);
      if (was_locked[p] && status[1:0] != 2) delivery_restarts[p].push_back(strobe_index);
      was_locked[p] = (status[1:0] == 2);

      // Counters after the gapped position, and the model's view of its noise
      if (open_trial[p] >= 0) begin
        int t = open_trial[p], sign_of[GAP_INSTANTS], frames, loss;
        real arrival = rules_arrival[p][gap_trials[t].frame];
        bit marginal[GAP_INSTANTS];
        gap_trial_t trial;
        busy = 1'b1;
        if (real'(strobe_index) < arrival + 4.0 * GAP_NOISE_READ_AFTER) continue;
        read_counter(p, PREG_RX_FRAMES, frames);
        read_counter(p, PREG_RX_LOSS, loss);
        trial = gap_trials[t];
        trial.frames_after = frames;
        trial.loss_after = loss;
        trial.state_after = int'(status[1:0]);
        trial.history_kept = gap_signs(p, arrival, sign_of, marginal);
        for (int w = 0; w < 3; w++) trial.agree_data[w] = gap_agreement(sign_of, w, 0, 1);
        trial.full_match = gap_full_match(sign_of, marginal);
        gap_trials[t] = trial;
        channel[p].gap_at.pop_front();
        channel[p].gap_length.pop_front();
        channel[p].script_i.delete();
        channel[p].script_q.delete();
        open_trial[p] = -1;
        free_from[p] = longint'(arrival) + longint'(spacing - 1) * slot + 4 * GAP_NOISE_CLEAR_AFTER;
        last_lock[p] = strobe_index;
        continue;
      end
      if (done[p] >= quota) continue;
      if (cycle > last_start) begin
        $display("tb_top: %s: port %0d: no time left for more than %0d of %0d gaps", name, p, done[p], quota);
        done[p] = quota;
        continue;
      end
      busy = 1'b1;
      if (strobe_index < free_from[p]) continue;
      if (status[1:0] != 2) begin
        if (strobe_index - last_lock[p] > GAP_NOISE_WAIT_SLOTS * slot) begin
          fail($sformatf("%s: port %0d not locked within %0d slots for gap %0d", name, p, GAP_NOISE_WAIT_SLOTS,
                         done[p]));
          done[p] = quota;
        end
        continue;
      end

      // The next position far enough ahead, once the one before it is over
      begin
        int k = 0, frames, loss;
        gap_trial_t trial;
        longint start, finish;
        while (k < rules_arrival[p].size() && rules_arrival[p][k] < real'(strobe_index) + 4.0 * GAP_NOISE_READ_BEFORE)
          k++;
        if (k == 0 || k >= rules_arrival[p].size() - 1 ||
            rules_arrival[p][k-1] + 4.0 * GAP_NOISE_CLEAR_AFTER > real'(strobe_index))
          continue;
        trial.port = p;
        trial.frame = k;
        trial.target = (targets.size() > 0) ? targets[serial % targets.size()] : -1;
        if (trial.target >= 0) begin
          // The stimulus of the reported case: 4 symbols before the position to 16 after
          trial.cut_before = 4.0;
          trial.cut_after = 16.0;
        end else begin
          trial.cut_before = uniform(GAP_NOISE_BEFORE_LOW, GAP_NOISE_BEFORE_HIGH);
          trial.cut_after = uniform(GAP_NOISE_AFTER_LOW, GAP_NOISE_AFTER_HIGH);
        end
        read_counter(p, PREG_RX_FRAMES, frames);
        read_counter(p, PREG_RX_LOSS, loss);
        trial.frames_before = frames;
        trial.loss_before = loss;
        start = longint'($floor(rules_arrival[p][k] - 4.0 * trial.cut_before));
        finish = longint'($ceil(rules_arrival[p][k] + 4.0 * trial.cut_after));
        if (trial.target >= 0) gap_script_noise(p, rules_arrival[p][k], start, finish, trial.target);
        channel[p].gap_at.push_back(start);
        channel[p].gap_length.push_back(finish - start);
        gap_trials.push_back(trial);
        open_trial[p] = gap_trials.size() - 1;
        done[p]++;
        serial++;
      end
    end
    if (busy) wait_samples(slot / 8);
  end while (busy);

  // Decisions of the last gaps and the frames queued behind them, with the streams still running
  stop = 0;
  foreach (ports[i]) if (next_launch[ports[i]] > stop) stop = next_launch[ports[i]];
  wait_index(index_of_time(stop) + 3 * slot);
  foreach (ports[i]) begin
    int p = ports[i];
    check_port_counters(p, 1'b0);
    check(magnitude(channel[p].measured_power() / channel[p].nominal_power - 1.0) < 0.1,
          $sformatf("%s: port %0d DAC power %.0f differs from the nominal %.0f by more than 10%%", name, p,
                    channel[p].measured_power(), channel[p].nominal_power));
    channel[p].power_sum = 0.0;
    channel[p].power_count = 0;
    delivery_check(p, name);
  end
endtask

// A lock is on the frames' own grid once a frame that arrived after the port's last
// restart, up to the one before the gap, has its good packet
function automatic bit gap_lock_shown(int p, int k);
  real restart = -1.0;
  foreach (delivery_restarts[p][r])
    if (real'(delivery_restarts[p][r]) < rules_arrival[p][k]) restart = real'(delivery_restarts[p][r]);
  for (int j = k - 1; j >= 0 && rules_arrival[p][j] > restart; j--)
    if (delivery_packet[p][j] >= 0 && rules_ok[p][delivery_packet[p][j]]) return 1'b1;
  return 1'b0;
endfunction

// Outcome of each gap against "Closing a frame" and "Silent slots and gaps". With k the
// gapped frame, whose header is cut, frame k - 1 waits at position k. A data header at
// k starts a frame and hands frame k - 1 on at once, and only a header with signal
// there can decide it otherwise. Without a header at k the frame is decided at k + 1.
// Every header found at k is an event, which the model's decisions place as a possible
// search-threshold match (a window whose 13 symbols can all agree with a header) or as
// a lock-threshold pass. The lock-threshold events are counted against the
// specification's rate. A gap that ends the lock, or that comes in a lock not yet shown
// on the frames' grid, is left out of the counts.
task automatic gap_noise_judge(string name, real ebn0_db, bit rate_check, output int judged, output int lock_events);
  /*verilator no_inline_task*/
  longint slot = slot_length(MOD_BPSK, 0);
  int opened_total = 0, opened_lock = 0, discards = 0, confirmed_at_gap = 0, unconfirmed_at_gap = 0;
  int lost_lock = 0, false_grid = 0, before_missing = 0, full_matches = 0, search_events = 0, bound, fd;
  int off_slot_events = 0, slot_bound;
  int by_window[3], opened_good = 0, before_unconf_later = 0;
  judged = 0;
  lock_events = 0;
  foreach (by_window[w]) by_window[w] = 0;
  fd = $fopen({outdir, "/gaps.txt"}, "w");
  check(fd != 0, $sformatf("%s: cannot write gaps.txt", name));
  foreach (gap_trials[t]) begin
    gap_trial_t trial = gap_trials[t];
    int p = trial.port, k = trial.frame;
    int earlier = delivery_packet[p][k-1], noise = delivery_packet[p][k];
    int opened = trial.frames_after - trial.frames_before, window = -1;
    bit discard, decided_at_gap, found, unconf;
    real arrival = rules_arrival[p][k], next_end = rules_arrival[p][k+1] + 48.0, out;
    // A position ends 12 symbols after its reference point, one symbol earlier or later for
    // a header found at the early or the late window
    string text;
    check(trial.history_kept, $sformatf("%s: port %0d frame %0d: ADC samples of the gap no longer kept", name, p, k));
    if (trial.state_after != 2) begin
      lost_lock++;
      $display("tb_top: %s: port %0d frame %0d: lock lost at the gap (RX_LOSS %0d to %0d)", name, p, k,
               trial.loss_before, trial.loss_after);
      continue;
    end
    if (!gap_lock_shown(p, k)) begin
      false_grid++;
      $display("tb_top: %s: port %0d frame %0d: no good packet since the port's last loss of lock", name, p, k);
      continue;
    end
    judged++;
    discard = trial.loss_after > trial.loss_before;
    if (noise >= 0) window = int'($floor((rules_stamp[p][noise] - delivery_plant_time(p, k)) / 4.0 + 0.5)) + 1;
    if (earlier < 0) before_missing++;
    out = (earlier >= 0) ? real'(rules_out_index[p][earlier]) : -1.0;
    unconf = (earlier >= 0) && rules_unconf[p][earlier];
    decided_at_gap = (earlier >= 0) && out <= next_end - 4.0;
    text = $sformatf("port %0d frame %0d (arrival %.2f, cut %.2f to %.2f symbols)", p, k, arrival,
                     -trial.cut_before, trial.cut_after);

    // The frame before the gap
    if (earlier >= 0) begin
      check(out > arrival + 44.0,
            $sformatf("%s: %s: frame %0d out at %.0f, before the end of the gapped position", name, text, k - 1, out));
      check(out <= next_end + 4.0 + real'(slot),
            $sformatf("%s: %s: frame %0d out at %.0f, a slot after the end of the position after the gap", name,
                      text, k - 1, out));
      if (opened > 0 && !discard)
        check(out <= arrival + 52.0 + real'(slot),
              $sformatf("%s: %s: a data header at the gap started a frame, but frame %0d was handed on at %.0f",
                        name, text, k - 1, out));
      if (opened == 0 && decided_at_gap)
        check(!unconf, $sformatf("%s: %s: frame %0d handed on unconfirmed at the gap (out at %.0f) with no data header there",
                                 name, text, k - 1, out));
      if (!decided_at_gap && unconf) before_unconf_later++;
    end
    check(opened <= 1, $sformatf("%s: %s: RX_FRAMES rose by %0d across the gapped position", name, text, opened));
    check(noise < 0 || opened > 0,
          $sformatf("%s: %s: packet seq %0d stamped at the gapped position with no data header counted there", name,
                    text, (noise >= 0) ? rules_seq[p][noise] : -1));

    // Counts
    found = (opened > 0) || discard || (decided_at_gap && opened == 0);
    if (trial.full_match) full_matches++;
    if (opened > 0) begin
      opened_total++;
      if (!trial.full_match) opened_lock++;
      if (noise >= 0 && rules_ok[p][noise]) opened_good++;
      if (window >= 0 && window < 3) by_window[window]++;
    end
    if (discard) discards++;
    if (decided_at_gap && opened == 0 && !discard) confirmed_at_gap++;
    if (decided_at_gap && unconf) unconfirmed_at_gap++;
    if (found && trial.full_match) search_events++;
    if (found && !trial.full_match) lock_events++;
    if (found && !trial.full_match && opened > 0 && (window == 0 || window == 2)) off_slot_events++;
    if (found || verbose || gap_trials.size() <= 20)
      $display("tb_top: %s: %s: %s%s%s, frame %0d %s, noise agreement %0d %0d %0d of 13, full match %0s", name, text,
               (opened > 0) ? "data frame opened" : "no data frame",
               (noise >= 0) ? $sformatf(" (seq %0d status %03x, %s window)", rules_seq[p][noise],
                                        rules_status[p][noise][11:0], gap_window_name(window)) : "",
               discard ? ", discard" : "", k - 1,
               (earlier < 0) ? "not delivered" : $sformatf("out at %.0f%s%s", out, decided_at_gap ? " at the gap" : "",
                                                          unconf ? " with UNCONF" : ""),
               trial.agree_data[0], trial.agree_data[1], trial.agree_data[2], trial.full_match ? "possible" : "no");
    if (fd != 0)
      $fwrite(fd, "%0d %0d %.3f %.3f %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", p, k, trial.cut_before,
              trial.cut_after, opened, discard, decided_at_gap, unconf, (earlier >= 0), window,
              (noise >= 0) ? rules_ok[p][noise] : 0, trial.full_match, trial.agree_data[0], trial.agree_data[1],
              trial.agree_data[2], found);
  end
  if (fd != 0) $fclose(fd);
  bound = binomial_bound(judged, GAP_NOISE_LOCK_RATE, GAP_NOISE_ALPHA);
  slot_bound = binomial_bound(judged, GAP_NOISE_SLOT_RATE, GAP_NOISE_ALPHA);
  $display("tb_top: %s: %0d gaps judged at %.1f dB, %0d lost the lock, %0d in a lock not shown on the grid, %0d frames before a gap not delivered",
           name, judged, ebn0_db, lost_lock, false_grid, before_missing);
  $display("tb_top: %s: data frames opened by noise %0d (%0d with SYN_OK; early %0d, nominal %0d, late %0d), of them %0d without a possible full match",
           name, opened_total, opened_good, by_window[0], by_window[1], by_window[2], opened_lock);
  $display("tb_top: %s: discards at the gap %0d, frames confirmed at the gap %0d, handed on unconfirmed at the gap %0d, unconfirmed a slot later %0d",
           name, discards, confirmed_at_gap, unconfirmed_at_gap, before_unconf_later);
  $display("tb_top: %s: gaps whose noise could match a header in full %0d, events there %0d, lock-threshold events elsewhere %0d (%0d frames opened off the slot, bound %0d at %.1e; the rest at the slot or unplaced, bound %0d at %.1e)",
           name, full_matches, search_events, lock_events, off_slot_events, bound, GAP_NOISE_LOCK_RATE, slot_bound,
           GAP_NOISE_SLOT_RATE);
  if (rate_check) begin
    check(off_slot_events <= bound,
          $sformatf("%s: %0d of %0d gaps with a frame opened off the slot at the lock threshold, where Binomial(%0d, %.1e) exceeds %0d with probability below %.0e",
                    name, off_slot_events, judged, judged, GAP_NOISE_LOCK_RATE, bound, GAP_NOISE_ALPHA));
    check(lock_events - off_slot_events <= slot_bound,
          $sformatf("%s: %0d of %0d gaps with a header found at the lock threshold at the slot, where Binomial(%0d, %.1e) exceeds %0d with probability below %.0e",
                    name, lock_events - off_slot_events, judged, judged, GAP_NOISE_SLOT_RATE, slot_bound,
                    GAP_NOISE_ALPHA));
  end
endtask

// Short gaps in BPSK streams at 4 dB on every port, with the rule checked at every gap
// and the lock-threshold events counted (+gaps=N, +ebn0=X)
task automatic test_bpsk_gap_noise(bit measurement);
  /*verilator no_inline_task*/
  int ports[$], targets[$], gaps = 800, judged, lock_events;
  real ebn0_db = 4.0;
  void'($value$plusargs("gaps=%d", gaps));
  void'($value$plusargs("ebn0=%f", ebn0_db));
  for (int p = 0; p < NUM_PORTS; p++) ports.push_back(p);
  gap_noise_run("gap noise", gaps, 2, ebn0_db, ports, targets);
  gap_noise_judge("gap noise", ebn0_db, !measurement, judged, lock_events);
  if (!measurement) check(judged * 10 >= gaps * 9, $sformatf("gap noise: %0d of %0d gaps judged", judged, gaps));
endtask

// The reported case: a 20-symbol gap from 4 symbols before a header position, at 4 dB,
// with the noise at the early window (and in three trials of ten at the late one)
// agreeing with the data header in 12 of 13 symbols. That can pass the lock threshold
// but not the search threshold, so no header is found at the gapped position, and the
// frame before the gap is decided at the next position. A symbol that the receiver's
// small errors turn leaves 11, which changes none of this. The gaps come every third
// slot, so that the failures of cut frames and missing headers never add up to a loss.
task automatic test_bpsk_gap_early_noise();
  /*verilator no_inline_task*/
  int ports[$], targets[$], judged, lock_events;
  ports.push_back(NUM_PORTS - 1);
  targets = '{GAP_WINDOW_EARLY, GAP_WINDOW_EARLY, GAP_WINDOW_LATE, GAP_WINDOW_EARLY, GAP_WINDOW_EARLY,
              GAP_WINDOW_LATE, GAP_WINDOW_EARLY, GAP_WINDOW_EARLY, GAP_WINDOW_LATE, GAP_WINDOW_EARLY};
  gap_noise_run("gap early noise", targets.size(), 3, 4.0, ports, targets);
  gap_noise_judge("gap early noise", 4.0, 1'b0, judged, lock_events);
  check(judged == targets.size(), $sformatf("gap early noise: %0d of %0d gaps judged", judged, targets.size()));
  foreach (gap_trials[t]) begin
    gap_trial_t trial = gap_trials[t];
    int p = trial.port, k = trial.frame, earlier = delivery_packet[p][k-1];
    real next_end = rules_arrival[p][k+1] + 48.0;
    string text = $sformatf("port %0d frame %0d, %s window", p, k, gap_window_name(trial.target));
    check(trial.agree_data[trial.target] >= 11 && trial.agree_data[trial.target] <= 12 && !trial.full_match,
          $sformatf("gap early noise: %s: the receiver's noise agrees %0d of 13 (full match %0d), not as drawn", text,
                    trial.agree_data[trial.target], trial.full_match));
    check(trial.frames_after == trial.frames_before,
          $sformatf("gap early noise: %s: the noise opened a data frame (RX_FRAMES %0d to %0d)", text,
                    trial.frames_before, trial.frames_after));
    check(delivery_packet[p][k] < 0,
          $sformatf("gap early noise: %s: packet seq %0d stamped %.3f at the gapped position", text,
                    (delivery_packet[p][k] >= 0) ? rules_seq[p][delivery_packet[p][k]] : -1,
                    (delivery_packet[p][k] >= 0) ? rules_stamp[p][delivery_packet[p][k]] : 0.0));
    check(trial.loss_after == trial.loss_before,
          $sformatf("gap early noise: %s: RX_LOSS %0d to %0d across the gap", text, trial.loss_before, trial.loss_after));
    check(earlier < 0 || real'(rules_out_index[p][earlier]) > next_end - 4.0,
          $sformatf("gap early noise: %s: frame %0d out at %0d%s, before the end of the position after the gap at %.0f",
                    text, k - 1, (earlier >= 0) ? rules_out_index[p][earlier] : 0,
                    (earlier >= 0 && rules_unconf[p][earlier]) ? " with UNCONF" : "", next_end));
  end
endtask
