// Signal step at the decision that verifies a lock, forced by dv/tb/cvt_step_at_lock.sv

// Step placement read by the bound module (1 in the decision's cycle, 2 a cycle
// before it, 0 none) and its results
int step_at_lock_mode = 0;
int step_at_lock_tries = 0;
int step_at_lock_misses = 0;
int step_at_lock_symbols = -1;

// The port must stay out of lock for the fixed wait after the step and then
// lock and decode the stream. The wait and the settling of the loops cost up to
// eight more frames than a plain loopback.
task automatic test_step_at_lock(int mode);
  /*verilator no_inline_task*/
  int frames;
  frames = frames_or(24);
  watchdog_cycles = longint'(frames + 6) * slot_length(MOD_QPSK, 0) * 16;
  reset_dut();
  step_at_lock_mode = mode;
  loopback(0, MOD_QPSK, 0, frames, 10.0);
  wait_packets(longint'(frames + 4) * slot_length(MOD_QPSK, 0));
  $display("tb_top: %0d forced steps verified a header, %0d tries did not", step_at_lock_tries,
           step_at_lock_misses);
  check(step_at_lock_tries == 1, $sformatf("%0d steps forced at a verifying decision, expected 1",
                                           step_at_lock_tries));
  check(step_at_lock_symbols >= 512,
        $sformatf("lock entered %0d symbols after the forced step, the fixed wait is 512",
                  step_at_lock_symbols));

  // Only port 0 carries a stream, also in the large build
  check(tx_queue[0].size() == 0 && tx_current[0] == null,
        $sformatf("port 0: %0d frames never taken by the transmit stream port",
                  tx_queue[0].size() + (tx_current[0] != null)));
  check_port_counters(0, 1'b1);
  check(scoreboard[0].skipped_before_lock <= 12,
        $sformatf("port 0: first good frame after %0d frames, allowed 12", scoreboard[0].skipped_before_lock));
endtask
