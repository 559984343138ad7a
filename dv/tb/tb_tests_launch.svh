// Launch timing against the converter strobe

// Event edges as the pins show them. The phase of an edge is the number of cycles
// since the last edge that sampled adc_strobe high, 0 on that edge itself.
localparam int SWEEP_EVENTS = 6;
localparam int EVENT_RESET = 0;
localparam int EVENT_ENABLE = 1;
localparam int EVENT_TSET = 2;
localparam int EVENT_INGEST = 3;
localparam int EVENT_LAUNCH = 4;
localparam int EVENT_COMMIT = 5;

longint pin_strobe_edge = 0;
bit pin_rst = 1'b1;
bit pin_aw_done = 1'b0;
bit pin_w_done = 1'b0;
bit [11:0] pin_aw_address = '0;
longint pin_release_edge = -1;
int pin_release_phase = -1;
longint pin_write_edge = -1;
int pin_write_phase = -1;
bit [11:0] pin_write_address = '0;
int pin_tx_beat[NUM_PORTS];
longint pin_word1_edge[NUM_PORTS];
longint pin_last_word_edge[NUM_PORTS];
int pin_last_word_phase[NUM_PORTS];

always @(posedge clk) begin
  int phase;
  phase = adc_strobe ? 0 : int'(cycle - pin_strobe_edge);
  if (adc_strobe) pin_strobe_edge = cycle;
  if (pin_rst && !rst) begin
    pin_release_edge  = cycle;
    pin_release_phase = phase;
  end
  pin_rst = rst;

  // A write takes effect on the later of its AW and W handshakes
  if (s_axil_awvalid && s_axil_awready === 1'b1) begin
    pin_aw_done = 1'b1;
    pin_aw_address = s_axil_awaddr;
  end
  if (s_axil_wvalid && s_axil_wready === 1'b1) pin_w_done = 1'b1;
  if (pin_aw_done && pin_w_done) begin
    pin_write_edge = cycle;
    pin_write_phase = phase;
    pin_write_address = pin_aw_address;
    pin_aw_done = 1'b0;
    pin_w_done = 1'b0;
  end

  for (int p = 0; p < NUM_PORTS; p++) begin
    if (rst) pin_tx_beat[p] = 0;
    else if (s_axis_tx_tvalid[p] && s_axis_tx_tready[p] === 1'b1) begin
      pin_tx_beat[p]++;
      if (pin_tx_beat[p] == 2) pin_word1_edge[p] = cycle;
      if (s_axis_tx_tlast[p]) begin
        pin_last_word_edge[p] = cycle;
        pin_last_word_phase[p] = phase;
        pin_tx_beat[p] = 0;
      end
    end
  end
end

// Edges from a valid driven after an edge to the handshake, measured on a harmless write
int sweep_write_latency = 0;
bit sweep_placed_all = 1'b1;

// A write whose handshake lands on the given phase. AW and W go together and B is
// taken at once. A time set is entered into the testbench time base right after its
// handshake, so a set on a strobe edge takes effect at the strobe after it.
task automatic write_at_phase(bit [11:0] addr, bit [31:0] data, int phase, bit time_set = 1'b0,
                              longint set_value = 0);
  /*verilator no_inline_task*/
  longint target;
  int waits;
  bit aw_open, w_open;
  wait_strobe();
  target = strobe_cycle + ((phase == 0) ? 15 : phase);
  waits = int'(target - strobe_cycle) - 1 - sweep_write_latency;
  if (waits < 0) waits += 15;
  if (waits < 0) begin
    fail($sformatf("write latency of %0d edges leaves no room to place a write", sweep_write_latency));
    return;
  end
  repeat (waits) @(posedge clk);
  s_axil_awaddr  <= addr;
  s_axil_awprot  <= 3'($urandom);
  s_axil_awvalid <= 1'b1;
  s_axil_wdata   <= data;
  s_axil_wstrb   <= 4'hF;
  s_axil_wvalid  <= 1'b1;
  s_axil_bready  <= 1'b1;
  aw_open = 1'b1;
  w_open = 1'b1;
  while (aw_open || w_open) begin
    @(posedge clk);
    if (aw_open && s_axil_awready === 1'b1) begin
      aw_open = 1'b0;
      s_axil_awvalid <= 1'b0;
    end
    if (w_open && s_axil_wready === 1'b1) begin
      w_open = 1'b0;
      s_axil_wvalid <= 1'b0;
    end
  end
  if (time_set) begin
    @(negedge clk);
    tset_value = set_value;
    tset_pending = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) stream_running[p] = 1'b0;
  end
  do @(posedge clk); while (s_axil_bvalid !== 1'b1);
  check(s_axil_bresp == RESP_OKAY, $sformatf("write of 0x%08x to 0x%03x answered %0d", data, addr, s_axil_bresp));
  s_axil_bready <= 1'b0;
  @(negedge clk);
  if (pin_write_address != addr || pin_write_phase != phase) begin
    sweep_placed_all = 1'b0;
    fail($sformatf("write to 0x%03x meant for phase %0d was taken at phase %0d (edge %0d, aimed at %0d)", addr,
                   phase, pin_write_phase, pin_write_edge, target));
  end
endtask

// Reset released so that the first edge sampling rst low has the given phase
task automatic reset_at_phase(int phase);
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PORTS; p++) begin
    stream_running[p] = 1'b0;
    tx_enabled[p] = 1'b0;
  end
  rst <= 1'b1;
  repeat (20) @(posedge clk);
  wait_strobe();
  repeat ((phase + 14) % 15) @(posedge clk);
  rst <= 1'b0;
  @(posedge clk);
  @(negedge clk);
  if (pin_release_phase != phase) begin
    sweep_placed_all = 1'b0;
    fail($sformatf("reset meant for phase %0d released at phase %0d", phase, pin_release_phase));
  end
  fresh_models();

  // The write latency is learned again after every reset
  sweep_write_latency = 0;
  wait_strobe();
  repeat (3) @(posedge clk);
  s_axil_awaddr  <= REG_IRQ_ENABLE;
  s_axil_awvalid <= 1'b1;
  s_axil_wdata   <= 32'h0;
  s_axil_wstrb   <= 4'hF;
  s_axil_wvalid  <= 1'b1;
  s_axil_bready  <= 1'b1;
  begin
    longint driven = cycle;
    bit aw_open = 1'b1, w_open = 1'b1;
    while (aw_open || w_open) begin
      @(posedge clk);
      if (aw_open && s_axil_awready === 1'b1) begin
        aw_open = 1'b0;
        s_axil_awvalid <= 1'b0;
      end
      if (w_open && s_axil_wready === 1'b1) begin
        w_open = 1'b0;
        s_axil_wvalid <= 1'b0;
      end
    end
    do @(posedge clk); while (s_axil_bvalid !== 1'b1);
    s_axil_bready <= 1'b0;
    @(negedge clk);
    sweep_write_latency = int'(pin_write_edge - driven) - 1;
  end
endtask

// One frame whose last word is accepted at the given phase, launched lead_extra
// samples beyond LEAD_MIN. The launch high word is accepted six edges earlier, and
// the launch is set from the time base that its check uses: the count of a strobe
// from two edges after that strobe's edge up to and including the edge after the
// next strobe's edge.
task automatic send_at_phase(cvt_tb_frame frame, int phase, int lead_extra, output longint word1_edge,
                             output longint last_edge);
  /*verilator no_inline_task*/
  int gap = tx_gap_percent;
  int offset;
  longint start_edge, start_time, word1_time;
  wait_strobe();
  start_edge = strobe_cycle;
  start_time = tb_time;
  offset = ((phase - 9) % 15 + 15) % 15 + 3;
  word1_time = start_time + ((offset > 16) ? 1 : 0);
  frame.launch = word1_time + lead_min_of(frame.modulation, frame.log2f) + lead_extra;
  tx_gap_percent = 0;
  repeat (offset - 3) @(posedge clk);
  @(negedge clk);
  queue_frame(frame);
  wait_source_empty(frame.port);
  @(negedge clk);
  tx_gap_percent = gap;
  word1_edge = start_edge + offset;
  last_edge  = start_edge + offset + 6;
  if (pin_word1_edge[frame.port] != word1_edge || pin_last_word_edge[frame.port] != last_edge) begin
    sweep_placed_all = 1'b0;
    fail($sformatf("frame %0d words accepted at edges %0d and %0d, meant for %0d and %0d (tready low)", frame.id,
                   pin_word1_edge[frame.port], pin_last_word_edge[frame.port], word1_edge, last_edge));
  end
endtask

// Phase of every event in one step of the sweep
typedef struct {
  int port;
  int modulation;
  int log2f;
  int phase[SWEEP_EVENTS];
  int lead_extra;
  int next_modulation;
  int next_log2f;
  int second_extra;
} sweep_step_t;

int sweep_hits[SWEEP_EVENTS][15][3][5];

function automatic string event_name(int event_index);
  case (event_index)
    EVENT_RESET: return "reset release";
    EVENT_ENABLE: return "transmit enable";
    EVENT_TSET: return "time set";
    EVENT_INGEST: return "ingest";
    EVENT_LAUNCH: return "launch";
    default: return "mode commit";
  endcase
endfunction

// One step: reset, commit, enable, a first frame at its ingest and launch phases,
// then a commit and a time set while that frame is on the DAC, and a frame of the
// committed mode in the new time base once the old stream's flush is out
task automatic sweep_step(sweep_step_t step, int number);
  cvt_tb_frame first, second;
  longint word1_edge, last_edge, compare_edge, first_index, set_value, flush_end;
  int stretch, launch_phase, measured[SWEEP_EVENTS], sent, refused;
  string where;
  where = $sformatf("step %0d port %0d %s F=%0d, phases reset %0d enable %0d time set %0d ingest %0d launch %0d commit %0d",
                    number, step.port, mod_name(step.modulation), 1 << step.log2f, step.phase[EVENT_RESET],
                    step.phase[EVENT_ENABLE], step.phase[EVENT_TSET], step.phase[EVENT_INGEST],
                    step.phase[EVENT_LAUNCH], step.phase[EVENT_COMMIT]);
  if (verbose) $display("tb_top: sweep %s", where);

  reset_at_phase(step.phase[EVENT_RESET]);
  measured[EVENT_RESET] = pin_release_phase;

  write_reg(port_reg(step.port, PREG_MODE), (32'h1 << 16) | (32'd16 << 8) | (32'(step.log2f) << 4) |
            32'(step.modulation));
  write_at_phase(port_reg(step.port, PREG_COMMIT), 32'h1, step.phase[EVENT_COMMIT]);
  measured[EVENT_COMMIT] = pin_write_phase;
  tx_mode[step.port] = step.modulation;
  tx_log2f[step.port] = step.log2f;

  write_at_phase(port_reg(step.port, PREG_CTRL), 32'h1, step.phase[EVENT_ENABLE]);
  measured[EVENT_ENABLE] = pin_write_phase;
  tx_enabled[step.port] = 1'b1;
  wait_samples(2);

  // First frame, and one strobe interval stretched so that the compare strobe
  // L - LEAD lands at the launch phase counted from the frame's last word
  first = new_frame(step.port, 0);
  send_at_phase(first, step.phase[EVENT_INGEST], step.lead_extra, word1_edge, last_edge);
  measured[EVENT_INGEST] = pin_last_word_phase[step.port];
  stretch = ((step.phase[EVENT_LAUNCH] + int'((last_edge - strobe_cycle) % 15)) % 15 + 15) % 15;
  strobe_stretch = stretch;
  while (tb_time < first.launch - lead_of(step.modulation, step.log2f)) wait_strobe();
  compare_edge = strobe_cycle;
  launch_phase = int'(compare_edge - last_edge) % 15;
  measured[EVENT_LAUNCH] = launch_phase;
  if (launch_phase != step.phase[EVENT_LAUNCH] || tb_time != first.launch - lead_of(step.modulation, step.log2f)) begin
    sweep_placed_all = 1'b0;
    fail($sformatf("compare strobe at phase %0d from the last word, meant for %0d (%s)", launch_phase,
                   step.phase[EVENT_LAUNCH], where));
  end
  first_index = index_of_time(first.launch);

  // While the first frame is on the DAC: commit the next mode, then set the time
  while (tb_time < first.launch + 4) wait_strobe();
  write_reg(port_reg(step.port, PREG_MODE), (32'h1 << 16) | (32'd16 << 8) | (32'(step.next_log2f) << 4) |
            32'(step.next_modulation));
  write_at_phase(port_reg(step.port, PREG_COMMIT), 32'h1, step.phase[EVENT_COMMIT]);
  tx_mode[step.port] = step.next_modulation;
  tx_log2f[step.port] = step.next_log2f;
  set_value = {16'($urandom), 32'($urandom)};
  write_reg(REG_TSET_LO, set_value[31:0]);
  write_at_phase(REG_TSET_HI, set_value[63:32], step.phase[EVENT_TSET], 1'b1, set_value);
  measured[EVENT_TSET] = pin_write_phase;
  wait_samples(2);
  check(!tset_pending, $sformatf("time set still pending in the testbench time base (%s)", where));

  // Second frame, a new stream in the new time base once the first frame and its
  // flush are out, at its ingest phase and lead
  flush_end = first_index + slot_length(step.modulation, step.log2f) + flush_of(step.modulation, step.log2f);
  wait_samples(flush_end - strobe_index + 1);
  second = new_frame(step.port, 0);
  send_at_phase(second, step.phase[EVENT_INGEST], step.second_extra, word1_edge, last_edge);
  wait_samples(index_of_time(second.launch) - strobe_index +
               (longint'(frame_symbols(step.next_modulation) + 12) << (step.next_log2f + 2)));

  check(dac_monitor[step.port].pending_frames() == 0 && dac_monitor[step.port].checked_frames == 2,
        $sformatf("%0d frames checked at the DAC and %0d waiting, expected 2 checked (%s)",
                  dac_monitor[step.port].checked_frames, dac_monitor[step.port].pending_frames(), where));
  read_counter(step.port, PREG_TX_SENT, sent);
  read_counter(step.port, PREG_TX_REFUSED, refused);
  check(sent == 2 && refused == 0, $sformatf("TX_SENT %0d and TX_REFUSED %0d, expected 2 and 0 (%s)", sent, refused,
                                             where));
  if (dac_monitor[step.port].errors > 0) $display("tb_top: sweep failure at %s", where);

  for (int k = 0; k < SWEEP_EVENTS; k++)
    if (measured[k] >= 0 && measured[k] < 15) sweep_hits[k][measured[k]][step.modulation][step.log2f]++;
endtask

// Every phase of every event meets every modulation and F: for each of the 15 pairs
// of modulation and F, fifteen steps in which each event runs through all phases.
// The fixed plan shifts the events against each other by a different amount for each
// pair, and the random plan draws a permutation per event and pair from the seed.
task automatic test_launch_sweep(bit random_plan);
  sweep_step_t step;
  int order[SWEEP_EVENTS][15];
  int offsets[SWEEP_EVENTS] = '{0, 5, 10, 3, 8, 13};
  int spreads[SWEEP_EVENTS] = '{0, 1, 2, 4, 7, 11};
  int log2f_max = 4, pair, number = 0, missing = 0;
  void'($value$plusargs("log2f_max=%d", log2f_max));
  watchdog_cycles = 60_000_000;
  channels_on = 1'b0;
  foreach (sweep_hits[k, p, m, f]) sweep_hits[k][p][m][f] = 0;
  for (int modulation = 0; modulation < 3; modulation++)
    for (int log2f = 0; log2f <= log2f_max; log2f++) begin
      pair = modulation * 5 + log2f;
      for (int k = 0; k < SWEEP_EVENTS; k++) begin
        for (int j = 0; j < 15; j++) order[k][j] = (j + offsets[k] + spreads[k] * pair) % 15;
        if (random_plan) order[k].shuffle();
      end
      for (int j = 0; j < 15; j++) begin
        step.port = number % NUM_PORTS;
        step.modulation = modulation;
        step.log2f = log2f;
        for (int k = 0; k < SWEEP_EVENTS; k++) step.phase[k] = order[k][j];
        step.lead_extra = (j + pair) % 3;
        step.next_modulation = (modulation + 1 + j % 2) % 3;
        step.next_log2f = j % 2;
        step.second_extra = (j / 2 + pair) % 3;
        sweep_step(step, number);
        number++;
      end
    end

  // The cross as the pins showed it
  for (int k = 0; k < SWEEP_EVENTS; k++)
    for (int p = 0; p < 15; p++)
      for (int m = 0; m < 3; m++)
        for (int f = 0; f <= log2f_max; f++)
          if (sweep_hits[k][p][m][f] == 0) begin
            missing++;
            if (missing <= 10)
              $display("tb_top: sweep never placed the %s at phase %0d with %s F=%0d", event_name(k), p,
                       mod_name(m), 1 << f);
          end
  check(missing == 0, $sformatf("%0d combinations of event phase, modulation and F not reached", missing));
  check(sweep_placed_all, "some events were not placed on their phase");
  $display("tb_top: sweep of %0d steps, %0d frames checked at the DAC", number, 2 * number);
endtask

// A time set while the last frame of a stream is on the DAC ends the stream after
// that frame. The first frame after it, of another mode and handed over in the new
// time base, is sent at exactly E + FLUSH(old) + LEAD(new) on its sample, and one
// sample earlier it is refused, as after a mode change without the set.
task automatic test_launch_tset_limit();
  /*verilator no_inline_task*/
  int pairs[4][4] = '{'{MOD_QPSK, 0, MOD_QPSK, 1}, '{MOD_QPSK, 1, MOD_OQPSK, 0}, '{MOD_OQPSK, 0, MOD_BPSK, 2},
                      '{MOD_BPSK, 1, MOD_OQPSK, 3}};
  longint first, last_index, limit, set_edge;
  int frames_expected = 0;
  cvt_tb_frame frame;
  watchdog_cycles = 12_000_000;
  reset_dut();
  channels_on = 1'b0;
  foreach (pairs[n]) begin
    for (int early = 1; early >= 0; early--) begin
      configure_port(0, pairs[n][0], pairs[n][1]);
      enable_port(0, 1'b1, 1'b0);
      first = launch_ahead(0, 2);
      queue_stream(0, 2, first);
      wait_source_empty(0);
      frames_expected += 2;
      last_index = index_of_time(first + slot_length(pairs[n][0], pairs[n][1]));
      configure_port(0, pairs[n][2], pairs[n][3]);
      wait_samples(last_index + 4 - strobe_index);
      set_time(tb_time + 100_000 + 1000 * n);

      // The set refuses frames with a word taken up to two edges after its strobe's edge
      set_edge = strobe_cycle;
      while (cycle < set_edge + 2) @(posedge clk);
      @(negedge clk);
      limit = last_index + slot_length(pairs[n][0], pairs[n][1]) + flush_of(pairs[n][0], pairs[n][1]) +
          lead_of(pairs[n][2], pairs[n][3]) + time_offset;
      if (early) begin
        frame = refused_frame(0);
        frame.launch = limit - 1;
      end else begin
        frame = new_frame(0, limit);
        frames_expected++;
      end
      queue_frame(frame);
      wait_source_empty(0);
      wait_samples(index_of_time(limit) - strobe_index +
                   (longint'(frame_symbols(pairs[n][2]) + 12) << (pairs[n][3] + 2)));
      expect_reg(port_reg(0, PREG_TX_REFUSED), 32'(expected_refused[0]),
                 $sformatf("TX_REFUSED after a %s F=%0d frame %0s the flush limit of %s F=%0d after a time set",
                           mod_name(pairs[n][2]), 1 << pairs[n][3], early ? "one sample before" : "at",
                           mod_name(pairs[n][0]), 1 << pairs[n][1]));
      check(dac_monitor[0].checked_frames == frames_expected,
            $sformatf("%0d frames checked at the DAC, expected %0d", dac_monitor[0].checked_frames, frames_expected));
      enable_port(0, 1'b0, 1'b0);
      wait_samples(8);
    end
  end
  check_port_counters(0, 1'b0);
endtask
