// Restart-path relock trials with the carrier near the edge of the clean range, included in tb_top

// Noise alone between rounds, longer than the largest plant delay and the channel's
// interpolator, so that nothing the last round sent reaches the next one
localparam int RELOCK_QUIET_SAMPLES = 1024;
localparam bit [31:0] RELOCK_NOISE_SALT = 32'h5BD1_E995;

function automatic bit [31:0] relock_round_seed(bit [31:0] base, int modulation, int log2f, int round);
  return base ^ (32'(modulation) * 32'h9E37_79B1) ^ (32'(log2f) * 32'h85EB_CA6B) ^ (32'(round) * 32'hC2B2_AE35);
endfunction

// One stream round of restart trials on every port. The round starts from a reset, once
// the last round's signal has left the channels, with the test's random stream and the
// channels' noise seeded afresh and the channels counting from the round's start, so that
// it runs the same stimulus alone as after other rounds.
task automatic relock_restart_round(int modulation, int log2f, int trials, bit [31:0] seed, string label, string rerun);
  /*verilator no_inline_task*/
  watchdog_cycles = cycle + longint'(RELOCK_QUIET_SAMPLES + 1000) * 15 * 2;
  // The noise level of the link from the start, as each port may take a sample or two
  // drawn before its link is set up
  for (int p = 0; p < NUM_PORTS; p++) begin
    channel[p].configure(modulation, log2f);
    channel[p].noise_on = 1;
    channel[p].ebn0_db = RELOCK_EBN0;
    channel[p].gain = 512.0 / $sqrt(channel[p].signal_power() / 2.0 + channel[p].noise_sigma() ** 2);
    channel[p].gap_at.delete();
    channel[p].gap_length.delete();
  end
  reset_dut();
  wait_samples(RELOCK_QUIET_SAMPLES);
  $display("relock: %s F = %0d %s from sample %0d, alone with %s", mod_name(modulation), 1 << log2f, label,
           strobe_index, rerun);
  for (int p = 0; p < NUM_PORTS; p++) channel[p].index_origin = strobe_index;
  process::self().srandom(int'(seed));
  noise_seed = int'(seed ^ RELOCK_NOISE_SALT);
  noise_reseed = 1'b1;
  relock_round_label = label;
  relock_stream_round(1 << RELOCK_RESTART, modulation, log2f, trials * NUM_PORTS);
  relock_round_label = "";
endtask

// Restart trials with the signal back at 0.85 to 1% of the symbol rate, either sign, at
// 20 dB, QPSK and OQPSK at F = 4 and 8 (and 16 in the long form), every port on a plant
// of its own. Every round runs +trials trials on each port. +rounds, +first_round, +mod,
// +min_log2f, +max_log2f and +seed_base pick a part of the run, and +offset_low and
// +offset_high (percent of the symbol rate) the range of the offset.
task automatic test_relock_restart(string name);
  /*verilator no_inline_task*/
  int modes[$];
  int modulation = -1, rounds, first_round = 0, trials = 2, min_log2f = 2, max_log2f = 3;
  real low_percent = 0.85, high_percent = 1.0;
  bit [31:0] seed_base, seed;
  string rerun;
  relock_clear_results();
  rounds = (name == "tb_relock_restart_edge_long") ? 4 : (name == "tb_relock_restart_edge") ? 2 : 1;
  if (name == "tb_relock_restart_edge_long") max_log2f = 4;
  // The long form draws other rounds than the CI form at the same SEED
  seed_base = $urandom ^ ((name == "tb_relock_restart_edge_long") ? 32'h4C4F_4E47 : 32'h0);
  void'($value$plusargs("seed_base=%d", seed_base));
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("first_round=%d", first_round));
  void'($value$plusargs("trials=%d", trials));
  void'($value$plusargs("mod=%d", modulation));
  void'($value$plusargs("min_log2f=%d", min_log2f));
  void'($value$plusargs("max_log2f=%d", max_log2f));
  void'($value$plusargs("offset_low=%f", low_percent));
  void'($value$plusargs("offset_high=%f", high_percent));
  void'($value$plusargs("relock_hold=%d", relock_hold_slots));
  relock_fixed_cut = $test$plusargs("relock_fixed_cut");
  if (modulation < 0) modes = '{MOD_QPSK, MOD_OQPSK};
  else modes = '{modulation};
  if (rounds < 1 || trials < 1 || min_log2f < 0 || max_log2f > 4 || min_log2f > max_log2f ||
      low_percent < 0.0 || high_percent > 1.0 || low_percent > high_percent || modes[0] == MOD_BPSK)
    fail($sformatf("%s: no trials in %0d rounds of %0d, MOD %0d, LOG2F %0d to %0d, offsets %.3f to %.3f%%", name,
                   rounds, trials, modulation, min_log2f, max_log2f, low_percent, high_percent));
  relock_offset_low = low_percent / 100.0;
  relock_offset_high = high_percent / 100.0;
  relock_phase_here = 1'b1;
  relock_last_waits = 1'b1;
  $display("relock: %s: base seed %0d, rounds %0d to %0d, %0d trials per port and round, offsets %.3f to %.3f%%", name,
           seed_base, first_round, first_round + rounds - 1, trials, low_percent, high_percent);

  for (int log2f = min_log2f; log2f <= max_log2f; log2f++)
    foreach (modes[m])
      for (int round = first_round; round < first_round + rounds; round++) begin
        seed = relock_round_seed(seed_base, modes[m], log2f, round);
        rerun = $sformatf("+seed_base=%0d +mod=%0d +min_log2f=%0d +max_log2f=%0d +first_round=%0d +rounds=1 +trials=%0d",
                          seed_base, modes[m], log2f, log2f, round, trials);
        if (relock_fixed_cut) rerun = {rerun, " +relock_fixed_cut"};
        if (relock_hold_slots != 2) rerun = {rerun, $sformatf(" +relock_hold=%0d", relock_hold_slots)};
        if (low_percent != 0.85 || high_percent != 1.0)
          rerun = {rerun, $sformatf(" +offset_low=%.4f +offset_high=%.4f", low_percent, high_percent)};
        relock_restart_round(modes[m], log2f, trials, seed, $sformatf("round %0d", round), rerun);
      end

  relock_offset_high = 0.0;
  relock_phase_here = 1'b0;
  relock_last_waits = 1'b0;
  relock_report();
endtask
