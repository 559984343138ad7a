// Legal inputs at the edges of the bound receive checkers' rules

task automatic run_checkers_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tb_checkers_tset": `TB_TEST_FORK(checkers_tset())
    "tb_checkers_log2f": `TB_TEST_FORK(checkers_log2f())
    "tb_checkers_ports": `TB_TEST_FORK(checkers_ports())
    "tb_checkers_spacing20": `TB_TEST_FORK(checkers_spacing20())
    "tb_checkers_mod": `TB_TEST_FORK(checkers_mod())
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

// The end checks of a loopback on one port, where the other ports of the build stay idle
task automatic checkers_finish(int port);
  /*verilator no_inline_task*/
  check(tx_queue[port].size() == 0 && tx_current[port] == null,
        $sformatf("port %0d: %0d frames never taken by the transmit stream port", port,
                  tx_queue[port].size() + (tx_current[port] != null)));
  check_port_counters(port, 1'b1);
  check(scoreboard[port].skipped_before_lock <= 4,
        $sformatf("port %0d: first good frame after %0d frames, allowed 4", port, scoreboard[port].skipped_before_lock));
endtask

// Time set in lock, between the last header's arrival and its detection, once per
// modulation. The packet of that frame carries TSET, and a new stream is stamped in
// the new time base.
task automatic checkers_tset();
  /*verilator no_inline_task*/
  int modes[3][2] = '{'{MOD_QPSK, 0}, '{MOD_BPSK, 1}, '{MOD_OQPSK, 0}};
  longint slot, last_launch;
  int last_id;
  watchdog_cycles = 6_000_000;
  foreach (modes[m]) begin
    if (m > 0) begin
      fresh_models();
      channel[0].power_sum = 0.0;
      channel[0].power_count = 0;
    end
    reset_dut();
    slot = slot_length(modes[m][0], modes[m][1]);
    loopback(0, modes[m][0], modes[m][1], 5, 10.0);
    last_launch = tx_queue[0][$].launch;
    last_id = tx_queue[0][$].id;
    wait_samples(index_of_time(last_launch) + longint'(channel[0].delay) + 2 + m - strobe_index);
    set_time(tb_time + 1_000_000 - 7919 * m);
    scoreboard[0].allowed_tset = 1;
    scoreboard[0].allowed_losses = 1;
    wait_samples(3 * slot);
    check(scoreboard[0].tset_seen == 1, $sformatf("%s: %0d packets with TSET, expected 1", mod_name(modes[m][0]),
                                                  scoreboard[0].tset_seen));
    check(scoreboard[0].tset_ids.size() == 1 && scoreboard[0].tset_ids[0] == last_id,
          $sformatf("%s: TSET not on the packet of the last frame before the time set (frame %0d)",
                    mod_name(modes[m][0]), last_id));
    scoreboard[0].started = 1'b0;
    queue_stream(0, 5, launch_ahead(0, 2));
    wait_packets(9 * slot);
    check(scoreboard[0].stamp_errors.size() >= 2,
          $sformatf("%s: %0d frames stamped in the new time base", mod_name(modes[m][0]),
                    scoreboard[0].stamp_errors.size()));
    checkers_finish(0);
  end
endtask

// LOG2F commits while the receive half listens to noise alone, then a stream at one
// rate, a commit to another and a stream at that rate, each decoded and stamped
task automatic checkers_log2f();
  /*verilator no_inline_task*/
  int rates[4] = '{4, 0, 2, 1};
  int stamped;
  longint slot;
  watchdog_cycles = 6_000_000;
  reset_dut();
  configure_port(0, MOD_QPSK, 0);
  channel[0].noise_on = 1;
  channel[0].ebn0_db = 10.0;
  enable_port(0, 1'b0, 1'b1);
  wait_samples(300);
  foreach (rates[n]) begin
    configure_port(0, MOD_QPSK, rates[n]);
    wait_samples(100 << rates[n]);
  end

  loopback(0, MOD_QPSK, 1, 5, 10.0);
  slot = slot_length(MOD_QPSK, 1);
  wait_packets(9 * slot);
  stamped = scoreboard[0].stamp_errors.size();
  check(stamped >= 1, "no frame stamped at F = 2");
  enable_port(0, 1'b0, 1'b1);
  configure_port(0, MOD_QPSK, 0);
  wait_samples(6 * slot);
  scoreboard[0].started = 1'b0;
  scoreboard[0].allowed_losses += 1;
  enable_port(0, 1'b1, 1'b1);
  queue_stream(0, 8, launch_ahead(0, 2));
  wait_packets(12 * slot_length(MOD_QPSK, 0));
  check(scoreboard[0].stamp_errors.size() >= stamped + 4,
        $sformatf("%0d frames stamped after the commit to F = 1", scoreboard[0].stamp_errors.size() - stamped));
  checkers_finish(0);
endtask

// Every port's receive half enabled in one sample period, and noisy signals appearing
// 458 to 481 samples later, so that the end of the hold falls in the last cycles of
// the coarse unit's first block. Each round takes a reset and one sample more per
// port, and the last one runs a stream on every port that must lock and decode.
task automatic checkers_ports();
  /*verilator no_inline_task*/
  int rounds = 6;
  longint slot, base, first[NUM_PORTS];
  real ebn0[NUM_PORTS];
  void'($value$plusargs("rounds=%d", rounds));
  watchdog_cycles = longint'(rounds + 12) * 30 * 15 * 1000;
  slot = slot_length(MOD_QPSK, 0);
  for (int round = 0; round < rounds; round++) begin
    bit last = (round == rounds - 1);
    if (round > 0) fresh_models();
    reset_dut();
    for (int p = 0; p < NUM_PORTS; p++) begin
      configure_port(p, MOD_QPSK, 0);
      ebn0[p] = uniform(8.0, 10.0);
      channel[p].noise_on = 1;
      channel[p].ebn0_db = ebn0[p];
      channel[p].delay = uniform(20.0, 40.0);
      channel[p].phase = uniform(0.0, 360.0);
      enable_port(p, 1'b1, 1'b0);
      rx_listening[p] = 1'b1;
    end
    base = tb_time + 3 * slot;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int offset = 458 + (round * NUM_PORTS + p) % 24;
      first[p] = base + offset - longint'(channel[p].delay);
      queue_stream(p, last ? 8 : 1, first[p]);
    end
    wait_samples(index_of_time(base) - lead_of(MOD_QPSK, 0) - strobe_index);
    axil_max_delay = 0;
    for (int p = 0; p < NUM_PORTS; p++) write_reg(port_reg(p, PREG_CTRL), 32'h3);
    axil_max_delay = 3;
    if (!last) wait_samples(1200);
  end
  wait_packets(14 * slot);
  for (int p = 0; p < NUM_PORTS; p++)
    check(scoreboard[p].stamp_errors.size() >= 3,
          $sformatf("port %0d at %.1f dB: %0d frames stamped", p, ebn0[p], scoreboard[p].stamp_errors.size()));
  finish_loopback(4);
endtask

// Strobes exactly 20 cycles apart, with a stream that must decode with every stamp
task automatic checkers_spacing20();
  /*verilator no_inline_task*/
  int frames = 10;
  strobe_period = 20;
  watchdog_cycles = longint'(frames + 8) * slot_length(MOD_QPSK, 0) * 20;
  reset_dut();
  loopback(0, MOD_QPSK, 0, frames, 10.0);
  wait_packets(longint'(frames + 4) * slot_length(MOD_QPSK, 0));
  check(scoreboard[0].stamp_errors.size() >= frames - 4,
        $sformatf("%0d of %0d frames stamped at a strobe spacing of 20 cycles", scoreboard[0].stamp_errors.size(),
                  frames));
  checkers_finish(0);
endtask

// A commit to QPSK while a BPSK frame is received in lock. That frame must leave
// whole, as BPSK and with its own payload.
task automatic checkers_mod();
  /*verilator no_inline_task*/
  longint slot, last_launch, commit_time;
  int last_id;
  bit found;
  watchdog_cycles = 6_000_000;
  reset_dut();
  slot = slot_length(MOD_BPSK, 0);
  loopback(0, MOD_BPSK, 0, 6, 10.0);
  last_launch = tx_queue[0][$].launch;
  last_id = tx_queue[0][$].id;
  wait_source_empty(0);
  commit_time = last_launch + longint'(channel[0].delay) + slot / 2;
  wait_samples(index_of_time(commit_time) - strobe_index);
  write_reg(port_reg(0, PREG_MODE), (32'd1 << 16) | (32'd16 << 8) | 32'(MOD_QPSK));
  write_reg(port_reg(0, PREG_COMMIT), 32'h1);
  scoreboard[0].allowed_unconf = 1;
  wait_packets(4 * slot);
  found = 1'b0;
  foreach (scoreboard[0].good_ids[j]) if (scoreboard[0].good_ids[j] == last_id) found = 1'b1;
  check(found, $sformatf("frame %0d, received while the commit to QPSK was taken, not delivered", last_id));
  checkers_finish(0);
endtask
