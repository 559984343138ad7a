// Fades inside a locked stream, included in tb_tests

// Signal RMS of about 512 codes per rail (-12 dBFS) for QPSK and OQPSK
localparam real HOLD_GAIN = 0.4;
localparam int HOLD_FRAMES = 40;
localparam int HOLD_FIRST = 10;
localparam int HOLD_EVERY = 5;
localparam longint HOLD_FADE_START = 30;
localparam longint HOLD_FADE_SYMBOLS = 60;

task automatic run_fade_hold_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tb_fade_hold_qpsk": test_fade_hold(MOD_QPSK, 20.0, 200.0);
    "tb_fade_hold_oqpsk": test_fade_hold(MOD_OQPSK, 20.0, -200.0);
    "tb_fade_hold_oqpsk_strong": test_fade_hold(MOD_OQPSK, 30.0, 200.0);
    "tb_fade_hold_bpsk": test_fade_hold(MOD_BPSK, 26.0, -200.0);
    "tb_fade_hold_switch": test_fade_hold_switch();
    default: fail($sformatf("unknown fade test %s", name));
  endcase
endtask

function automatic bit fade_hold_hits(int n);
  return n >= HOLD_FIRST && (n - HOLD_FIRST) % HOLD_EVERY == 0;
endfunction

// A locked port at a carrier offset of 0.8% of the symbol rate. From frame 10 on,
// every fifth frame loses its signal from 30 to 90 symbols after its reference
// point, with the noise still there, so its header and the next one are whole. At
// 20 dB the signal's return raises the input power by about 15.5 dB, and at 30 dB
// by about 25 dB. The faded frame may fail, but the lock and the loops must hold,
// so every other frame decodes and RX_LOSS stays at zero.
task automatic test_fade_hold(int modulation, real ebn0_db, real ppm);
  /*verilator no_inline_task*/
  longint slot = slot_length(modulation, 0);
  longint symbol = slot / frame_symbols(modulation);
  cvt_tb_frame sent[$];
  int fades = 0;
  int faded_good = 0;
  int first_checked = HOLD_FIRST - 3;
  bit good;

  watchdog_cycles = longint'(HOLD_FRAMES + 8) * slot * 16;
  reset_dut();
  loopback(0, modulation, 0, HOLD_FRAMES, ebn0_db);
  channel[0].gain = HOLD_GAIN;
  channel[0].freq = 0.008 / real'(symbol);
  channel[0].ppm = ppm;
  for (int n = 0; n < tx_queue[0].size(); n++) sent.push_back(tx_queue[0][n]);
  for (int n = 0; n < HOLD_FRAMES; n++)
    if (fade_hold_hits(n)) begin
      channel[0].gap_at.push_back(longint'(channel[0].arrival(index_of_time(sent[n].launch))) +
                                  HOLD_FADE_START * symbol);
      channel[0].gap_length.push_back(HOLD_FADE_SYMBOLS * symbol);
      fades++;
    end

  // Only the faded frames may fail, and a failed packet claims no payload
  scoreboard[0].require_syn_ok = 1'b0;
  scoreboard[0].check_failed_stamps = 1'b0;
  scoreboard[0].allowed_unconf_failed = fades;
  wait_packets(longint'(HOLD_FRAMES + 4) * slot);

  check(tx_queue[0].size() == 0 && tx_current[0] == null, "frames never taken by the transmit port");
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, p == 0);
  check(scoreboard[0].skipped_before_lock <= first_checked,
        $sformatf("first good frame after %0d frames, allowed %0d", scoreboard[0].skipped_before_lock,
                  first_checked));

  // Every frame from three before the first fade on decodes, apart from the faded ones
  for (int n = first_checked; n < HOLD_FRAMES; n++) begin
    good = 1'b0;
    foreach (scoreboard[0].good_ids[j]) if (scoreboard[0].good_ids[j] == sent[n].id) good = 1'b1;
    if (fade_hold_hits(n)) begin
      faded_good += good;
    end else begin
      check(good, (n < HOLD_FIRST) ? $sformatf("frame %0d before the first fade not decoded", n) :
            $sformatf("frame %0d, %0d after the fade in frame %0d, not decoded", n,
                      (n - HOLD_FIRST) % HOLD_EVERY, n - (n - HOLD_FIRST) % HOLD_EVERY));
    end
  end
  $display("tb_top: %0d fades of %0d symbols, %0d faded frames decoded", fades, HOLD_FADE_SYMBOLS, faded_good);
endtask

// In lock a signal step no longer restarts the loops, so a new signal that takes the
// place of the locked one must end the lock by the receive rules. At the step the
// signal rises by 20 dB, moves from 0 to -1% of the symbol rate, turns by 90 degrees
// and arrives 201 samples later. The noise is set for 10 dB at the low level.
task automatic test_fade_hold_switch();
  /*verilator no_inline_task*/
  int frames = 6 + 20;
  int hit = 6;
  longint at;
  recovery_start(MOD_QPSK, frames);
  channel[0].gain = 0.1;
  recovery_segment("acquisition", 0, hit - 1);
  scoreboard[0].allowed_unconf_failed = frames;
  scoreboard[0].allowed_unconf += 1;
  at = recovery_at(hit, recovery_offset(0, MOD_QPSK));
  channel[0].step_at.push_back(at);
  channel[0].step_db.push_back(20.0);
  channel[0].freq_step_at.push_back(at);
  channel[0].freq_step.push_back(-0.01 / 4.0);
  channel[0].slips_at.push_back(at);
  channel[0].slips_degrees.push_back(90.0);
  channel[0].jump_at.push_back(at);
  channel[0].jump_size.push_back(201);
  recovery_segment("new signal 20 dB up in a payload", hit + 1, frames - 1);
  recovery_finish();
endtask
