// Top-level tests of register, time base and receive rules at their exact edges, included in tb_top

task automatic run_probe_test(string name);
  case (name)
    "tb_probe_regs": `TB_TEST_FORK(probe_regs())
    "tb_probe_pps": `TB_TEST_FORK(probe_pps())
    "tb_probe_tset_ports": `TB_TEST_FORK(probe_tset_ports())
    "tb_probe_rx_disable": `TB_TEST_FORK(probe_rx_disable())
    "tb_probe_mode_ports": `TB_TEST_FORK(probe_mode_ports())
    "tb_probe_port_rates": `TB_TEST_FORK(probe_port_rates())
    "tb_probe_bad_commit": `TB_TEST_FORK(probe_bad_commit())
    "tb_probe_tset_inflight": `TB_TEST_FORK(probe_tset_inflight())
    "tb_probe_silent_slots": `TB_TEST_FORK(probe_silent_slots())
    "tb_probe_disable_busy": `TB_TEST_FORK(probe_disable_busy())
    "tb_probe_tx_disable_encoder": `TB_TEST_FORK(probe_tx_disable_encoder())
    "tb_probe_encoder_race": `TB_TEST_FORK(probe_encoder_race())
    "tb_probe_axil": `TB_TEST_FORK(probe_axil())
    "tb_probe_tx_packets": `TB_TEST_FORK(probe_tx_packets())
    "tb_probe_port_iterations": `TB_TEST_FORK(probe_port_iterations())
    "tb_probe_bpsk_failures": `TB_TEST_FORK(probe_bpsk_failures())
    "tb_probe_slip_modes": `TB_TEST_FORK(probe_slip_modes())
    "tb_probe_reset_traffic": `TB_TEST_FORK(probe_reset_traffic())
    "tb_probe_failure_discard": `TB_TEST_FORK(probe_failure_discard())
    "tb_probe_commit_capture": `TB_TEST_FORK(probe_commit_capture())
    "tb_probe_strobe_gaps": `TB_TEST_FORK(probe_strobe_gaps())
    "tb_probe_grid_lead_min": `TB_TEST_FORK(probe_grid_lead_min())
    "tb_probe_hostdrop_ports": `TB_TEST_FORK(probe_hostdrop_ports())
    "tb_probe_tx_cut": `TB_TEST_FORK(probe_tx_cut())
    "tb_probe_rx_disable_missing": `TB_TEST_FORK(probe_rx_disable_missing())
    "tb_probe_commit_unlocked": `TB_TEST_FORK(probe_commit_unlocked())
    "tb_probe_evm": `TB_TEST_FORK(probe_evm())
    "tb_probe_ingest_pause": `TB_TEST_FORK(probe_ingest_pause())
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

// Edges of the first word of each port's transmit packets, and of the later
// handshake of the last TSET_HI write
longint probe_first_word_edge[NUM_PORTS];
bit probe_in_packet[NUM_PORTS];
bit probe_aw_done = 1'b0;
bit probe_w_done = 1'b0;
bit [11:0] probe_aw_address = '0;
longint probe_tset_edge = -1;
longint probe_commit_edge = -1;
bit probe_irq_after[64];

always @(posedge clk) begin
  probe_irq_after[(cycle-1)%64] = irq;
  if (s_axil_awvalid && s_axil_awready === 1'b1) begin
    probe_aw_done = 1'b1;
    probe_aw_address = s_axil_awaddr;
  end
  if (s_axil_wvalid && s_axil_wready === 1'b1) probe_w_done = 1'b1;
  if (probe_aw_done && probe_w_done) begin
    if (probe_aw_address[11:2] == REG_TSET_HI[11:2]) probe_tset_edge = cycle;
    if (probe_aw_address[7:2] == PREG_COMMIT[7:2] && probe_aw_address[11:8] != 0) probe_commit_edge = cycle;
    probe_aw_done = 1'b0;
    probe_w_done  = 1'b0;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (rst) probe_in_packet[p] = 1'b0;
    else if (s_axis_tx_tvalid[p] && s_axis_tx_tready[p] === 1'b1) begin
      if (!probe_in_packet[p]) probe_first_word_edge[p] = cycle;
      probe_in_packet[p] = !s_axis_tx_tlast[p];
    end
  end
end

// Moves to just after the given edge, when the design's outputs of that edge are settled
task automatic probe_after_edge(longint at_edge);
  /*verilator no_inline_task*/
  #0.1;
  while (cycle <= at_edge) begin
    @(posedge clk);
    #0.1;
  end
endtask

// A write with AW and W presented together; returns the edge of the later handshake.
// A time set enters the testbench time base right after the handshake.
task automatic probe_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe, output longint at_edge,
                           output bit [1:0] resp, input bit time_set = 1'b0, input longint set_value = 0);
  /*verilator no_inline_task*/
  bit aw_open = 1'b1, w_open = 1'b1;

  // The pins are driven a moment after the current time step, so that an update of
  // the testbench's host tasks in that time step cannot land on top of them
  #0.1;
  s_axil_awaddr  <= addr;
  s_axil_awprot  <= 3'($urandom);
  s_axil_awvalid <= 1'b1;
  s_axil_wdata   <= data;
  s_axil_wstrb   <= strobe;
  s_axil_wvalid  <= 1'b1;
  s_axil_bready  <= 1'b1;
  while (aw_open || w_open) begin
    @(posedge clk);
    at_edge = cycle;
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
    tset_value   = set_value;
    tset_pending = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) stream_running[p] = 1'b0;
  end
  while (s_axil_bvalid !== 1'b1) @(posedge clk);
  resp = s_axil_bresp;
  s_axil_bready <= 1'b0;
  @(posedge clk);
endtask

task automatic probe_write_strobe(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
  /*verilator no_inline_task*/
  longint at_edge;
  bit [1:0] resp;
  probe_write(addr, data, strobe, at_edge, resp);
  check(resp == RESP_OKAY, $sformatf("write of 0x%08x to 0x%03x with strobes %b answered %0d", data, addr, strobe,
                                     resp));
endtask

// Writable bits of a register: all ones reads back as the field mask, zero as zero,
// and the old value is restored
task automatic probe_field(bit [11:0] addr, bit [31:0] mask, string name);
  /*verilator no_inline_task*/
  bit [31:0] old_value;
  read_reg(addr, old_value);
  write_reg(addr, 32'hFFFF_FFFF);
  expect_reg(addr, mask, $sformatf("%s after writing all ones", name));
  write_reg(addr, 32'h0);
  expect_reg(addr, 32'h0, $sformatf("%s after writing zero", name));
  write_reg(addr, old_value);
  expect_reg(addr, old_value, $sformatf("%s restored", name));
endtask

// A read-only register keeps its value under a write, which is answered OKAY
task automatic probe_read_only(bit [11:0] addr, string name);
  /*verilator no_inline_task*/
  bit [31:0] before_value;
  read_reg(addr, before_value);
  write_reg(addr, ~before_value);
  expect_reg(addr, before_value, $sformatf("%s after a write", name));
endtask

task automatic probe_unmapped(bit [11:0] addr);
  /*verilator no_inline_task*/
  bit [31:0] data;
  bit [1:0] resp;
  axil_read(addr, data, resp);
  check(resp == RESP_SLVERR && data == 0, $sformatf("read of unmapped 0x%03x answered %0d with 0x%08x", addr, resp,
                                                    data));
  axil_write(addr, 32'h0000_0002, resp);
  check(resp == RESP_SLVERR, $sformatf("write to unmapped 0x%03x answered %0d", addr, resp));
endtask

// 1PPS edge first sampled high by the edge after the current one; returns the
// time base after that edge, which is the time the capture must hold
task automatic probe_pps_edge(int high_cycles, output longint expected, output longint at_edge);
  /*verilator no_inline_task*/
  #0.3 pps_async = 1'b1;
  @(posedge clk);
  #0.1 expected = tb_time;
  at_edge = cycle - 1;
  repeat (high_cycles - 1) @(posedge clk);
  #0.3 pps_async = 1'b0;
endtask

task automatic probe_expect_pps(longint expected, string text);
  /*verilator no_inline_task*/
  bit [31:0] low, high;
  read_reg(REG_PPS_LO, low);
  read_reg(REG_PPS_HI, high);
  check({high, low} == expected, $sformatf("PPS capture 0x%016x, expected 0x%016x (%s)", {high, low}, expected,
                                           text));
endtask

// Time set written right after a strobe, so its strobe S is the next one. Returns
// the edge of S, taken from the edge of the strobe before and the fixed period.
task automatic probe_set_time(longint value, output longint set_edge);
  /*verilator no_inline_task*/
  longint at_edge, earlier;
  bit [1:0] resp;
  write_reg(REG_TSET_LO, value[31:0]);
  wait_strobe();
  earlier = strobe_cycle;
  probe_write(REG_TSET_HI, value[63:32], 4'hF, at_edge, resp, 1'b1, value);
  check(resp == RESP_OKAY, "TSET_HI write not answered OKAY");
  check(at_edge < earlier + strobe_period && at_edge == probe_tset_edge,
        $sformatf("TSET_HI write taken at edge %0d, strobe at %0d", at_edge, earlier));
  set_edge = earlier + strobe_period;
endtask

// Reads every register with a specification value: field masks, read-only writes,
// byte strobes on W1C registers, unmapped pages, address bits 1:0, irq one cycle after
// IRQ_STATUS, and the 64-bit time read across a carry of its low word
task automatic probe_regs();
  bit [31:0] data, low, high, enables;
  bit [1:0] resp;
  longint at_edge, earlier, later;
  watchdog_cycles = 1_500_000;
  reset_dut();
  channels_on = 1'b0;

  // Field masks
  for (int p = 0; p < NUM_PORTS; p++) begin
    probe_field(port_reg(p, PREG_MODE), 32'h0001_1F73, $sformatf("port %0d MODE", p));
    probe_field(port_reg(p, PREG_AGC), 32'h0000_FFFF, $sformatf("port %0d AGC", p));
    probe_field(port_reg(p, PREG_CFC), 32'h0000_FFFF, $sformatf("port %0d CFC", p));
    probe_field(port_reg(p, PREG_FFC), 32'hFFFF_FFFF, $sformatf("port %0d FFC", p));
    probe_field(port_reg(p, PREG_TIM), 32'hFFFF_FFFF, $sformatf("port %0d TIM", p));
    write_reg(port_reg(p, PREG_CTRL), 32'hFFFF_FFFE);
    expect_reg(port_reg(p, PREG_CTRL), 32'h2, $sformatf("port %0d CTRL after writing ones above TX_EN", p));
    write_reg(port_reg(p, PREG_CTRL), 32'h0);
  end
  probe_field(REG_TSET_LO, 32'hFFFF_FFFF, "TSET_LO");

  // IRQ_ENABLE has one bit per IRQ_STATUS bit. The enables of absent ports are not checked.
  write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  read_reg(REG_IRQ_ENABLE, enables);
  check(enables[31:18] == 0 && enables[17:16] == 2'b11,
        $sformatf("IRQ_ENABLE 0x%08x after writing all ones", enables));
  for (int p = 0; p < NUM_PORTS; p++)
    check(enables[4*p+:4] == 4'hF, $sformatf("IRQ_ENABLE 0x%08x lacks the bits of port %0d", enables, p));
  write_reg(REG_IRQ_ENABLE, 32'h0);

  // A write with no byte strobe changes nothing, and COMMIT reads zero
  probe_write_strobe(port_reg(0, PREG_MODE), 32'hFFFF_FFFF, 4'b0000);
  expect_reg(port_reg(0, PREG_MODE), MODE_RESET, "MODE after a write without byte strobes");
  write_reg(port_reg(0, PREG_COMMIT), 32'h1);
  expect_reg(port_reg(0, PREG_COMMIT), 32'h0, "COMMIT");
  expect_reg(REG_ERROR, 32'h0, "ERROR after a valid commit");

  // Read-only registers
  probe_read_only(REG_ID, "ID");
  probe_read_only(REG_VERSION, "VERSION");
  probe_read_only(REG_BUILD, "BUILD");
  probe_read_only(REG_PPS_LO, "PPS_LO");
  probe_read_only(REG_PPS_HI, "PPS_HI");
  for (int p = 0; p < NUM_PORTS; p++) begin
    probe_read_only(port_reg(p, PREG_STATUS), $sformatf("port %0d STATUS", p));
    for (int offset = 'h20; offset <= 'h44; offset += 4)
      probe_read_only(port_reg(p, 8'(offset)), $sformatf("port %0d counter 0x%02x", p, offset));
  end

  // Address bits 1:0 are ignored
  for (int low_bits = 1; low_bits < 4; low_bits++) expect_reg(REG_ID | 12'(low_bits), ID_VALUE, "ID at an odd address");
  write_reg(port_reg(0, PREG_MODE) | 12'h3, 32'h0000_0302);
  expect_reg(port_reg(0, PREG_MODE), 32'h0000_0302, "MODE written at an address with bits 1:0 set");
  write_reg(port_reg(0, PREG_MODE), MODE_RESET);

  // Unmapped addresses, absent port pages and the page above the last port. A write
  // there must not reach port 0, whose page has the same low bits.
  probe_unmapped(12'h00C);
  probe_unmapped(12'h034);
  probe_unmapped(12'h080);
  probe_unmapped(port_reg(0, 8'h48));
  probe_unmapped(port_reg(0, 8'hFC));
  for (int page = NUM_PORTS; page < 15; page++) probe_unmapped(port_reg(page, PREG_MODE));
  expect_reg(port_reg(0, PREG_MODE), MODE_RESET, "port 0 MODE after writes to absent pages");

  // Three event bits: REFUSED of port 0, PPS and ERROR
  configure_port(0, MOD_QPSK, 0);
  enable_port(0, 1'b1, 1'b0);
  send_ahead(refused_frame(0), 1);
  wait_samples(10);
  @(posedge clk);
  probe_pps_edge(4, earlier, at_edge);
  strobe_close = 1'b1;
  wait_samples(40);
  expect_reg(REG_IRQ_STATUS, (32'h1 << IRQ_ERROR) | (32'h1 << IRQ_PPS) | (32'h1 << IRQ_REFUSED), "IRQ_STATUS events");
  expect_reg(REG_ERROR, 32'h1 << ERR_STROBE, "ERROR after a close strobe");

  // Byte strobes on W1C registers
  probe_write_strobe(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0000);
  probe_write_strobe(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1000);
  probe_write_strobe(REG_IRQ_STATUS, 32'h0000_0000, 4'b1111);
  expect_reg(REG_IRQ_STATUS, (32'h1 << IRQ_ERROR) | (32'h1 << IRQ_PPS) | (32'h1 << IRQ_REFUSED),
             "IRQ_STATUS after writes of no effect");
  probe_write_strobe(REG_ERROR, 32'hFFFF_FFFF, 4'b1110);
  expect_reg(REG_ERROR, 32'h1 << ERR_STROBE, "ERROR after a write without byte 0");

  // irq follows IRQ_STATUS and IRQ_ENABLE one cycle after the write's edge
  probe_write(REG_IRQ_ENABLE, 32'h1 << IRQ_PPS, 4'hF, at_edge, resp);
  probe_check_irq(at_edge, 1'b0, 1'b1, "IRQ_ENABLE write");
  probe_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0100, at_edge, resp);
  probe_check_irq(at_edge, 1'b1, 1'b0, "W1C of PPS");
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_REFUSED, "IRQ_STATUS after clearing byte 2");
  write_reg(REG_IRQ_ENABLE, 32'h1 << IRQ_REFUSED);
  repeat (2) @(posedge clk);
  check(irq === 1'b1, "irq low with REFUSED set and enabled");
  probe_write(REG_IRQ_STATUS, 32'h1, 4'b0001, at_edge, resp);
  probe_check_irq(at_edge, 1'b1, 1'b0, "W1C of REFUSED");
  probe_write_strobe(REG_ERROR, 32'hFFFF_FFFF, 4'b0001);
  expect_reg(REG_ERROR, 32'h0, "ERROR after clearing byte 0");
  expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing");
  write_reg(REG_IRQ_ENABLE, 32'h0);

  // IRQ_STATUS ERROR follows an ERROR bit newly set, not an error on a bit already set
  strobe_close = 1'b1;
  wait_samples(40);
  expect_reg(REG_ERROR, 32'h1 << ERR_STROBE, "ERROR after a close strobe");
  write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
  expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing ERROR with ERROR STROBE still set");
  strobe_close = 1'b1;
  wait_samples(40);
  expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a close strobe with ERROR STROBE already set");
  write_reg(port_reg(0, PREG_MODE), 32'h0001_1003);
  write_reg(port_reg(0, PREG_COMMIT), 32'h1);
  expect_reg(REG_ERROR, (32'h1 << ERR_STROBE) | (32'h1 << ERR_MODE), "ERROR after an invalid commit");
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, "IRQ_STATUS after ERROR MODE newly set");
  write_reg(port_reg(0, PREG_MODE), MODE_RESET);
  write_reg(REG_ERROR, 32'h3);
  write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
  strobe_close = 1'b1;
  wait_samples(40);
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, "IRQ_STATUS after a close strobe with ERROR clear");
  write_reg(REG_ERROR, 32'h1);
  write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);

  // TIME_HI holds the high word captured by the last TIME_LO read across a carry
  set_time(64'h0000_0002_FFFF_FF00);
  wait_samples(64'hF4 - 1);
  earlier = tb_time;
  read_reg(REG_TIME_LO, low);
  later = tb_time;
  check(low >= 32'(earlier - 1) && low <= 32'(later) && low < 32'hFFFF_FFFF,
        $sformatf("TIME_LO 0x%08x before the carry, time base 0x%016x..0x%016x", low, earlier, later));
  wait_samples(24);
  check(tb_time > 64'h0000_0003_0000_0000, "time base has not carried before the TIME_HI read");
  expect_reg(REG_TIME_HI, 32'h2, "TIME_HI read after the carry, captured before it");
  expect_reg(REG_TIME_HI, 32'h2, "TIME_HI read twice without a TIME_LO read");
  read_reg(REG_TIME_LO, low);
  check(low < 32'h100, $sformatf("TIME_LO 0x%08x after the carry", low));
  expect_reg(REG_TIME_HI, 32'h3, "TIME_HI after a TIME_LO read past the carry");

  // TIME_LO with its address taken at every phase: from two edges after a strobe's
  // edge up to the edge after the next strobe's edge it returns that strobe's count
  begin
    bit phase_seen[15];
    int missing = 0;
    for (int attempt = 0; attempt < 100; attempt++) begin
      longint ar_edge, count, phase;
      // The last 40 reads with strobes 15 to 25 cycles apart
      strobe_jitter = (attempt < 60) ? 0 : 10;
      wait_strobe();
      repeat (attempt % 17) @(posedge clk);
      #0.1;
      s_axil_araddr  <= REG_TIME_LO;
      s_axil_arvalid <= 1'b1;
      s_axil_rready  <= 1'b1;
      do @(posedge clk); while (s_axil_arready !== 1'b1);
      ar_edge = cycle;
      s_axil_arvalid <= 1'b0;
      #0.1;
      phase = ar_edge - strobe_cycle;
      count = (phase >= 2) ? tb_time : tb_time - 1;
      do @(posedge clk); while (s_axil_rvalid !== 1'b1);
      data = s_axil_rdata;
      @(posedge clk);
      s_axil_rready <= 1'b0;
      if (phase < 15) phase_seen[phase] = 1'b1;
      check(data == count[31:0], $sformatf("TIME_LO 0x%08x with its address taken at phase %0d, expected 0x%08x", data,
                                           phase, count[31:0]));
    end
    strobe_jitter = 0;
    foreach (phase_seen[k]) if (!phase_seen[k]) missing++;
    check(missing == 0, $sformatf("%0d phases of the TIME_LO read not reached", missing));
  end
  disable_all_ports();
endtask

task automatic disable_all_ports();
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PORTS; p++) if (tx_enabled[p] || rx_listening[p]) enable_port(p, 1'b0, 1'b0);
endtask

// irq as it stood after the edge of a write and after the edge that follows
task automatic probe_check_irq(longint at_edge, bit before_value, bit after_value, string text);
  /*verilator no_inline_task*/
  probe_after_edge(at_edge + 2);
  check(probe_irq_after[at_edge%64] === before_value,
        $sformatf("irq %b right after the edge of the %s, expected %b until one cycle later", probe_irq_after[at_edge%64],
                  text, before_value));
  check(probe_irq_after[(at_edge+1)%64] === after_value,
        $sformatf("irq %b one edge after the %s, expected %b", probe_irq_after[(at_edge+1)%64], text, after_value));
endtask

// 1PPS at every phase against the strobe, on the strobe of a time set, across a
// carry between the PPS_LO and PPS_HI reads, and edges exactly 16 cycles apart
task automatic probe_pps();
  /*verilator no_inline_task*/
  longint expected, set_edge, strobe_edge, count, at_edge, second_edge, value;
  bit [31:0] data;
  watchdog_cycles = 1_500_000;
  reset_dut();
  wait_samples(20);

  // Every phase: a strobe sampled on the edge that first samples 1PPS high counts before it
  for (int phase = 0; phase < 15; phase++) begin
    wait_strobe();
    strobe_edge = strobe_cycle;
    count = tb_time;
    probe_after_edge(strobe_edge + ((phase == 0) ? 15 : phase) - 1);
    probe_pps_edge(3, expected, at_edge);
    check(at_edge == strobe_edge + ((phase == 0) ? 15 : phase) && expected == ((phase == 0) ? count + 1 : count),
          $sformatf("1PPS edge meant for phase %0d sampled at edge %0d, strobe at %0d", phase, at_edge, strobe_edge));
    wait_samples(4);
    probe_expect_pps(expected, $sformatf("edge first sampled at strobe phase %0d", phase));
    read_reg(REG_IRQ_STATUS, data);
    check(data[IRQ_PPS], $sformatf("IRQ_STATUS PPS not set by an edge at phase %0d", phase));
    write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_PPS);
  end

  // The strobe of a time set: sampled one edge before it, on it and one after it
  for (int offset = -1; offset <= 1; offset++) begin
    wait_samples(10);
    value = 64'h0000_0040_0000_0000 + 64'(offset + 1) * 64'h1000;
    count = tb_time;
    probe_set_time(value, set_edge);
    probe_after_edge(set_edge + offset - 1);
    probe_pps_edge(3, expected, at_edge);
    check(at_edge == set_edge + offset && ((offset < 0) ? (expected < 64'h0000_0040_0000_0000) : (expected == value)),
          $sformatf("testbench time base 0x%016x at edge %0d, time set strobe at %0d", expected, at_edge, set_edge));
    wait_samples(4);
    probe_expect_pps(expected, $sformatf("edge sampled %0d edges from the strobe that takes a time set", offset));
  end

  // PPS_HI holds the high word captured by the last PPS_LO read
  set_time(64'h0000_0005_FFFF_FF80);
  wait_samples(64'h60);
  @(posedge clk);
  probe_pps_edge(4, expected, at_edge);
  check(expected[63:32] == 5, "1PPS edge meant to come before the carry");
  wait_samples(4);
  read_reg(REG_PPS_LO, data);
  check(data == expected[31:0], $sformatf("PPS_LO 0x%08x, expected 0x%08x", data, expected[31:0]));
  wait_samples(64'h40);
  @(posedge clk);
  probe_pps_edge(4, count, at_edge);
  check(count[63:32] == 6, "1PPS edge meant to come after the carry");
  wait_samples(4);
  expect_reg(REG_PPS_HI, 32'h5, "PPS_HI after a later capture past the carry, without a PPS_LO read");
  read_reg(REG_PPS_LO, data);
  check(data == count[31:0], $sformatf("PPS_LO 0x%08x, expected 0x%08x", data, count[31:0]));
  expect_reg(REG_PPS_HI, 32'h6, "PPS_HI after a PPS_LO read past the carry");

  // Two rising edges exactly 16 cycles apart with a strobe between them are both captured
  for (int trial = 0; trial < 4; trial++) begin
    wait_strobe();
    probe_after_edge(strobe_cycle + 2 + 3 * trial);
    probe_pps_edge(8, expected, at_edge);
    probe_after_edge(at_edge + 15);
    probe_pps_edge(8, count, second_edge);
    check(second_edge == at_edge + 16 && count == expected + 1,
          $sformatf("1PPS edges sampled at %0d and %0d, time base %0d and %0d", at_edge, second_edge, expected, count));
    wait_samples(4);
    probe_expect_pps(count, "second of two edges 16 cycles apart");
  end
endtask

// Time set while every port holds frames in every stage: the frame on the DAC
// finishes, the stream ends with the filter's tail and zeros, and every other frame
// is refused and counted once. Then a frame whose first word is taken on the edge
// S + 2 of the strobe S that gets the set is refused, and one on S + 3 is launched
// in the new time base.
task automatic probe_tset_ports();
  /*verilator no_inline_task*/
  int modes[4][2] = '{'{MOD_QPSK, 0}, '{MOD_OQPSK, 0}, '{MOD_BPSK, 0}, '{MOD_QPSK, 1}};
  longint first, first_index, set_edge, value;
  int sent_expected[NUM_PORTS];
  bit refused;
  cvt_tb_frame frame;
  bit [31:0] data;
  watchdog_cycles = 6_000_000;
  reset_dut();
  channels_on = 1'b0;

  // Four frames a port, the first ones launched together
  first = tb_time + 2400;
  first_index = index_of_time(first);
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, modes[p][0], modes[p][1]);
    enable_port(p, 1'b1, 1'b0);
    sent_expected[p] = 1;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    queue_frame(new_frame(p, first));
    for (int n = 1; n < 4; n++) begin
      frame = refused_frame(p);
      frame.launch = first + n * slot_length(modes[p][0], modes[p][1]);
      queue_frame(frame);
    end
  end
  wait_samples(first_index + 300 - strobe_index);
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_reg(port_reg(p, PREG_STATUS), data);
    check(data[2], $sformatf("port %0d: STATUS shows no stream with its first frame on the DAC", p));
  end
  set_time(tb_time + 1_000_000);

  // The frame on the DAC ends whole, then only the flush. No idle frame follows.
  wait_samples(3 * slot_length(MOD_QPSK, 1));
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(tx_queue[p].size() == 0 && tx_current[p] == null, $sformatf("port %0d host still holds frames", p));
    probe_dac_zero(p, first_index + slot_length(modes[p][0], modes[p][1]) + flush_of(modes[p][0], modes[p][1]) + 1,
                   2 * slot_length(modes[p][0], modes[p][1]), "after the last frame of a stream ended by a time set");
    read_reg(port_reg(p, PREG_STATUS), data);
    check(!data[2], $sformatf("port %0d: STATUS shows a stream after a time set ended it", p));
    expect_reg(port_reg(p, PREG_TX_REFUSED), 32'(expected_refused[p]), $sformatf("port %0d TX_REFUSED", p));
    expect_reg(port_reg(p, PREG_TX_SENT), 32'(sent_expected[p]), $sformatf("port %0d TX_SENT", p));
  end
  read_reg(REG_IRQ_STATUS, data);
  for (int p = 0; p < NUM_PORTS; p++)
    check(data[4*p+IRQ_REFUSED], $sformatf("port %0d: IRQ_STATUS REFUSED not set by the time set", p));

  // A new stream on every port in the new time base
  for (int p = 0; p < NUM_PORTS; p++) begin
    queue_stream(p, 2, launch_ahead(p, 2));
    sent_expected[p] += 2;
  end
  wait_samples(5 * slot_length(MOD_QPSK, 1));

  // First word on S + 2 or S + 3, on each port with its stream stopped. The frame
  // is judged by the edge its first word was taken on.
  for (int p = 0; p < NUM_PORTS; p++) begin
    enable_port(p, 1'b0, 1'b0);
    wait_samples(8);
    enable_port(p, 1'b1, 1'b0);
    for (int offset = 2; offset <= 3; offset++) begin
      value = tb_time + 5_000_000 + 100_000 * offset;
      frame = new_frame(p, value + 2 * slot_length(modes[p][0], modes[p][1]));
      probe_set_time(value, set_edge);
      probe_after_edge(set_edge + offset - 2);
      tx_gap_percent = 0;
      queue_frame(frame);
      while (!probe_in_packet[p] || probe_first_word_edge[p] < set_edge) @(posedge clk);
      refused = probe_first_word_edge[p] <= set_edge + 2;
      if (refused) begin
        frame.expect_refused = 1'b1;
        expected_refused[p]++;
      end else sent_expected[p]++;
      wait_source_empty(p);
      tx_gap_percent = 20;
      check(probe_first_word_edge[p] == set_edge + offset,
            $sformatf("port %0d: first word taken at edge %0d, meant for S + %0d = %0d", p, probe_first_word_edge[p],
                      offset, set_edge + offset));
      wait_samples(index_of_time(frame.launch) - strobe_index + 2 * slot_length(modes[p][0], modes[p][1]));
      if (refused)
        probe_dac_zero(p, index_of_time(frame.launch) - 2 * slot_length(modes[p][0], modes[p][1]),
                       4 * slot_length(modes[p][0], modes[p][1]), "for a frame with its first word on S + 2");
      expect_reg(port_reg(p, PREG_TX_REFUSED), 32'(expected_refused[p]),
                 $sformatf("port %0d TX_REFUSED after a first word on S + %0d", p, offset));
      expect_reg(port_reg(p, PREG_TX_SENT), 32'(sent_expected[p]),
                 $sformatf("port %0d TX_SENT after a first word on S + %0d", p, offset));
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, 1'b0);
endtask

// DAC samples of a port from history index first_index for length samples, all zero
task automatic probe_dac_zero(int port, longint first_index, longint length, string text);
  /*verilator no_inline_task*/
  longint nonzero = 0, first_nonzero = -1;
  if (first_index + length >= dac_monitor[port].pushed) wait_samples(first_index + length - dac_monitor[port].pushed + 1);
  for (longint index = first_index; index < first_index + length; index++)
    if (dac_monitor[port].history_i[index%dac_monitor[port].HISTORY] != 0.0 ||
        dac_monitor[port].history_q[index%dac_monitor[port].HISTORY] != 0.0) begin
      if (first_nonzero < 0) first_nonzero = index - first_index;
      nonzero++;
    end
  check(nonzero == 0, $sformatf("port %0d: DAC nonzero on %0d of %0d samples %s, first at +%0d", port, nonzero, length,
                                text, first_nonzero));
endtask

// Receive disable in the decision window of a frame and just after its decision.
// A frame not yet closed at its next header position is abandoned, one already
// closed is still decoded and delivered, the counters are kept, the lock state
// returns to search, the port does not lock within 512 symbols of the enable, and
// no disable counts as a loss of lock.
task automatic probe_rx_disable();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  int frames = 30;
  int windows[2] = '{8, 19};
  int abandoned_ids[$], delivered_ids[$], base_id, received_before, sequence_before, frames_before, value;
  longint slot, first, arrival, disable_at, enable_at;
  bit [31:0] data;
  bit locked_early;
  watchdog_cycles = longint'(frames + 10) * 564 * 15 * 2;
  reset_dut();
  slot = slot_length(MOD_QPSK, 0);
  configure_port(port, MOD_QPSK, 0, 16, 1'b0);
  scoreboard[port].change_time = 0.0;
  scoreboard[port].change_iterations = 16;
  channel[port].noise_on = 1;
  channel[port].ebn0_db = 10.0;
  channel[port].delay = uniform(20.0, 200.0);
  channel[port].phase = uniform(0.0, 360.0);
  enable_port(port, 1'b1, 1'b1);
  first = launch_ahead(port, 2);
  base_id = frame_serial;
  queue_stream(port, frames, first);

  foreach (windows[w]) begin
    // Header of frame k at arrival; its last payload symbol 140 symbols later, the
    // next header ends 153 symbols after it
    arrival = longint'(channel[port].arrival(index_of_time(first + windows[w] * slot)));
    if (w == 0) begin
      disable_at = arrival + 140 * 4 + 30;
      abandoned_ids.push_back(base_id + windows[w]);
      delivered_ids.push_back(base_id + windows[w] - 1);
    end else begin
      disable_at = arrival + 153 * 4 + 200;
      abandoned_ids.push_back(base_id + windows[w] + 1);
      delivered_ids.push_back(base_id + windows[w]);
    end
    wait_samples(disable_at - strobe_index);
    read_reg(port_reg(port, PREG_STATUS), data);
    check(data[1:0] == 2, $sformatf("port %0d not locked before receive disable %0d (lock state %0d)", port, w,
                                    data[1:0]));
    read_counter(port, PREG_RX_FRAMES, frames_before);
    write_reg(port_reg(port, PREG_CTRL), 32'h1);
    read_reg(port_reg(port, PREG_STATUS), data);
    check(data[1:0] == 0, $sformatf("lock state %0d after the receive disable", data[1:0]));
    read_counter(port, PREG_RX_FRAMES, value);
    check(value == frames_before, $sformatf("RX_FRAMES %0d after the receive disable, %0d before", value,
                                            frames_before));
    wait_samples(slot);
    received_before = scoreboard[port].received;
    sequence_before = scoreboard[port].last_sequence;

    // No lock within 512 symbols of the enable
    write_reg(port_reg(port, PREG_CTRL), 32'h3);
    enable_at = strobe_index;
    scoreboard[port].started = 1'b0;
    scoreboard[port].sequence_known = 1'b0;
    locked_early = 1'b0;
    while (strobe_index < enable_at + 500 * 4) begin
      read_reg(port_reg(port, PREG_STATUS), data);
      if (data[1:0] == 2) locked_early = 1'b1;
      wait_samples(16);
    end
    check(!locked_early, $sformatf("port %0d locked within 500 symbols of a receive enable", port));

    // Numbering goes on after the enable, with a gap of the one abandoned frame
    while (scoreboard[port].received == received_before && strobe_index < enable_at + 12 * slot) @(posedge clk);
    check(scoreboard[port].received > received_before, "no packet within 12 slots of the receive enable");
    $display("tb_top: receive disable %0d: last number before it %0d, first after the enable %0d", w, sequence_before,
             scoreboard[port].last_sequence);
    if (scoreboard[port].received > received_before)
      check(scoreboard[port].last_sequence == ((sequence_before + 2) & 16'hFFFF),
            $sformatf("first packet after receive enable %0d has sequence number %0d, the last before it %0d", w,
                      scoreboard[port].last_sequence, sequence_before));
  end
  wait_packets(8 * slot);

  foreach (abandoned_ids[j])
    foreach (scoreboard[port].good_ids[n])
      check(scoreboard[port].good_ids[n] != abandoned_ids[j],
            $sformatf("frame %0d, abandoned by receive disable %0d, was delivered", abandoned_ids[j], j));
  foreach (delivered_ids[j]) begin
    bit found = 1'b0;
    foreach (scoreboard[port].good_ids[n]) if (scoreboard[port].good_ids[n] == delivered_ids[j]) found = 1'b1;
    check(found, $sformatf("frame %0d, closed before receive disable %0d, was not delivered", delivered_ids[j], j));
  end

  // Exactly one frame abandoned per disable, and none counted as a loss of lock
  begin
    int rx_frames, decoded, overflow, loss;
    read_counter(port, PREG_RX_FRAMES, rx_frames);
    read_counter(port, PREG_DEC_FRAMES, decoded);
    read_counter(port, PREG_RX_OVERFLOW, overflow);
    read_counter(port, PREG_RX_LOSS, loss);
    check(loss == 0, $sformatf("RX_LOSS %0d after receive disables", loss));
    check(rx_frames == decoded + overflow + abandoned_ids.size(),
          $sformatf("RX_FRAMES %0d, DEC_FRAMES %0d + RX_OVERFLOW %0d + %0d abandoned", rx_frames, decoded, overflow,
                    abandoned_ids.size()));
    read_reg(REG_IRQ_STATUS, data);
    check(!data[4*port+IRQ_LOSS], "IRQ_STATUS LOSS set by receive disables");
  end
  scoreboard[port].allowed_losses = 0;
  check_port_counters(port, 1'b1);
endtask

// Large build: one port changes its mode while the others carry traffic, which must
// reach the host whole and in order, with every header on its sample. The changed
// port's new stream starts clear of the old stream's idle frame on the DAC.
task automatic probe_mode_ports();
  /*verilator no_inline_task*/
  int changed = NUM_PORTS / 2;
  int frames = 30;
  longint slot, first, launch;
  int loss;
  watchdog_cycles = longint'(frames + 12) * 564 * 15 * 2;
  reset_dut();
  slot = slot_length(MOD_QPSK, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, MOD_QPSK, 0);
    channel[p].noise_on = 1;
    channel[p].ebn0_db = 10.0;
    channel[p].delay = uniform(20.0, 200.0);
    channel[p].phase = uniform(0.0, 360.0);
    enable_port(p, 1'b1, 1'b1);
  end
  first = launch_ahead(0, 2);
  for (int p = 0; p < NUM_PORTS; p++) queue_stream(p, (p == changed) ? 8 : frames, first);

  // The changed port's old frames are all delivered before its commit
  wait_samples(index_of_time(first) + 12 * slot - strobe_index);
  check(scoreboard[changed].expected.size() == 0,
        $sformatf("port %0d: %0d old-mode frames not delivered before the commit", changed,
                  scoreboard[changed].expected.size()));
  configure_port(changed, MOD_OQPSK, 1);
  scoreboard[changed].started = 1'b0;
  scoreboard[changed].sequence_known = 1'b0;
  scoreboard[changed].allowed_losses = 1;
  stream_running[changed] = 1'b0;
  launch = tb_time + 3 * slot;
  queue_stream(changed, 12, launch);
  wait_packets(longint'(frames) * slot);

  for (int p = 0; p < NUM_PORTS; p++) begin
    check(tx_queue[p].size() == 0 && tx_current[p] == null, $sformatf("port %0d: frames never taken", p));
    check_port_counters(p, 1'b1);
    if (p != changed) begin
      read_counter(p, PREG_RX_LOSS, loss);
      check(loss == 0, $sformatf("port %0d RX_LOSS %0d while port %0d changed its mode", p, loss, changed));
      check(scoreboard[p].lost == 0, $sformatf("port %0d lost %0d frames", p, scoreboard[p].lost));
      check(scoreboard[p].skipped_before_lock <= 4, $sformatf("port %0d: first good frame after %0d frames", p,
                                                               scoreboard[p].skipped_before_lock));
    end else begin
      check(scoreboard[p].skipped_before_lock <= 8,
            $sformatf("port %0d: first good frame of the new mode after %0d frames", p,
                      scoreboard[p].skipped_before_lock));
    end
  end
endtask

// Every port of the large build receives at its own modulation and F, with BPSK at
// F = 1 and 8 and OQPSK at F = 16 among them
task automatic probe_port_rates();
  /*verilator no_inline_task*/
  int modes[4][3] = '{'{MOD_BPSK, 0, 20}, '{MOD_QPSK, 2, 20}, '{MOD_BPSK, 3, 7}, '{MOD_OQPSK, 4, 7}};
  longint longest = 0;
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) begin
    loopback(p, modes[p][0], modes[p][1], modes[p][2], 10.0);
    if (modes[p][2] * slot_length(modes[p][0], modes[p][1]) > longest)
      longest = modes[p][2] * slot_length(modes[p][0], modes[p][1]);
  end
  watchdog_cycles = (longest + 4 * slot_length(MOD_OQPSK, 4)) * 15 * 2;
  wait_packets(longest + 4 * slot_length(MOD_OQPSK, 4));
  finish_loopback(4);
endtask

// A commit with MOD = 3, LOG2F above 4 or MAX_ITER outside 1..16 changes nothing that
// the hardware uses: frames keep their launch mode and the decoder its MAX_ITER
task automatic probe_bad_commit();
  /*verilator no_inline_task*/
  bit [31:0] bad_modes[5] = '{32'h0000_0303, 32'h0000_0351, 32'h0000_0071, 32'h0000_0001, 32'h0000_1101};
  longint slot;
  bit [31:0] data;
  watchdog_cycles = 6_000_000;
  reset_dut();
  slot = slot_length(MOD_QPSK, 0);
  configure_port(0, MOD_QPSK, 0, 3, 1'b0);
  scoreboard[0].change_time = 0.0;
  scoreboard[0].change_iterations = 3;
  channel[0].noise_on = 1;
  channel[0].ebn0_db = 10.0;
  channel[0].delay = uniform(20.0, 200.0);
  channel[0].phase = uniform(0.0, 360.0);
  enable_port(0, 1'b1, 1'b1);
  queue_stream(0, 6, launch_ahead(0, 2));
  wait_packets(10 * slot);

  // Each invalid commit while frames are on the link
  foreach (bad_modes[j]) begin
    write_reg(port_reg(0, PREG_MODE), bad_modes[j]);
    write_reg(port_reg(0, PREG_COMMIT), 32'h1);
    read_reg(REG_ERROR, data);
    check(data[ERR_MODE], $sformatf("ERROR MODE not set by a commit of MODE 0x%08x", bad_modes[j]));
    write_reg(REG_ERROR, 32'h1 << ERR_MODE);
    queue_stream(0, 2, launch_ahead(0, 1));
    wait_samples(2 * slot);
  end
  wait_packets(10 * slot);
  finish_loopback(4);
endtask

// Decoded packets per port, kept apart from the scoreboard
bit [INFO_BITS-1:0] probe_packet_info[NUM_PORTS][$];
bit probe_packet_tset[NUM_PORTS][$];
real probe_packet_evm[NUM_PORTS][$];
bit [31:0] probe_words[RX_WORDS];
int probe_rx_beat = 0;

always @(posedge clk) begin
  if (m_axis_rx_tvalid === 1'b1 && m_axis_rx_tready) begin
    if (probe_rx_beat < RX_WORDS) probe_words[probe_rx_beat] = m_axis_rx_tdata;
    probe_rx_beat++;
    if (m_axis_rx_tlast === 1'b1) begin
      if (probe_rx_beat == RX_WORDS && m_axis_rx_tid < NUM_PORTS) begin
        bit [191:0] payload;
        for (int w = 0; w < 6; w++) payload[w*32+:32] = probe_words[6+w];
        probe_packet_info[m_axis_rx_tid].push_back(payload[INFO_BITS-1:0]);
        probe_packet_tset[m_axis_rx_tid].push_back(probe_words[0][10]);
        probe_packet_evm[m_axis_rx_tid].push_back(real'(probe_words[4]) / real'(probe_words[5]));
      end
      probe_rx_beat = 0;
    end
  end
end

// A time set while the last frame of each port's stream is between the DAC and the
// ADC, on some ports before its header reaches the ADC and on others after. A header
// that reaches the ADC after the set must carry a stamp in the new time base and no
// TSET. The set puts the time just below 2^32, and the stream that follows on the
// same slot grid carries the carry of the low word between the headers of its frames
// and their packets, where every stamp must extend to 64 bits correctly.
task automatic probe_tset_inflight();
  /*verilator no_inline_task*/
  int rounds = (NUM_PORTS == 1) ? 2 : 1;
  longint slot, first, last_index, set_index, grid_index, old_offset, value;
  real delay[4];
  cvt_tb_frame last_frame[NUM_PORTS];
  bit after_set[NUM_PORTS];
  int position;
  slot = slot_length(MOD_QPSK, 0);
  watchdog_cycles = longint'(rounds) * 40 * slot * 15;
  for (int round = 0; round < rounds; round++) begin
    reset_dut();
    fresh_models();
    for (int p = 0; p < NUM_PORTS; p++) begin
      probe_packet_info[p].delete();
      probe_packet_tset[p].delete();
      delay[p] = (NUM_PORTS == 1) ? ((round == 0) ? 160.0 : 45.0) : 40.0 + 40.0 * p;
      configure_port(p, MOD_QPSK, 0);
      channel[p].noise_on = 1;
      channel[p].ebn0_db = 10.0;
      channel[p].delay = delay[p] + uniform(0.0, 1.0);
      channel[p].phase = uniform(0.0, 360.0);
      enable_port(p, 1'b1, 1'b1);
    end
    first = launch_ahead(0, 2);
    for (int p = 0; p < NUM_PORTS; p++) begin
      queue_stream(p, 10, first);
      last_frame[p] = tx_queue[p][$];
    end
    last_index = index_of_time(first + 9 * slot);

    // The set 100 samples after the last launch, so the headers of ports with a delay
    // of 40 or 80 samples are in before it and those of 120 and 160 after
    wait_samples(last_index + 98 - strobe_index);
    old_offset = time_offset;
    value = 64'h0000_0000_FFFF_FFFF - 5 * slot - 300;
    set_time(value);
    set_index = strobe_index - 1;
    check(set_index > last_index + 90 && set_index < last_index + 110,
          $sformatf("time set at sample %0d, meant for %0d", set_index, last_index + 100));
    for (int p = 0; p < NUM_PORTS; p++) begin
      after_set[p] = channel[p].arrival(last_index) > real'(set_index);
      if (after_set[p]) begin
        position = scoreboard[p].expected.size() - 1;
        check(position >= 0 && scoreboard[p].expected[position] == last_frame[p],
              $sformatf("port %0d: last frame not awaited by the scoreboard at the time set", p));
        if (position >= 0) scoreboard[p].expected_arrival[position] += real'(time_offset - old_offset);
      end

      // A packet whose header came before the set may carry TSET: the last frame's
      // when its header is in before the set, and the one before it
      scoreboard[p].allowed_tset = after_set[p] ? 1 : 2;
    end

    // A new stream on the old grid after one empty slot, so the lock holds. Its
    // words must come later than two edges after the edge of the set's strobe.
    probe_after_edge(strobe_cycle + 3);
    grid_index = last_index + 2 * slot;
    for (int p = 0; p < NUM_PORTS; p++) queue_stream(p, 12, grid_index + time_offset);
    wait_packets(16 * slot);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int found = -1;
      foreach (probe_packet_info[p][j]) if (probe_packet_info[p][j] == last_frame[p].info) found = j;
      check(found >= 0, $sformatf("port %0d: the frame in flight at the time set was not delivered", p));
      if (found >= 0 && after_set[p])
        check(!probe_packet_tset[p][found],
              $sformatf("port %0d: TSET on a frame whose header reached the converter %.1f samples after the set", p,
                        channel[p].arrival(last_index) - real'(set_index)));
      $display("tb_top: port %0d, delay %.1f: header of the last frame %s the time set, TSET on %0d packets", p,
               channel[p].delay, after_set[p] ? "after" : "before", scoreboard[p].tset_seen);
    end
    check(tb_time > 64'h0000_0001_0000_0000, "the time base did not carry into bit 32 during the stream");
    finish_loopback(4);
  end
endtask

// Time sets in lock: each ends the streams after their frame on the DAC, and new
// streams go on along the old slot grid after one or two silent slots, so the lock
// holds. Every frame of the new streams must decode with its arrival time in bound.
task automatic probe_silent_slots();
  /*verilator no_inline_task*/
  int silent[6] = '{1, 2, 1, 2, 2, 1};
  longint slot, first, last_index;
  slot = slot_length(MOD_QPSK, 0);
  watchdog_cycles = 60 * slot * 15;
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, MOD_QPSK, 0);
    channel[p].noise_on = 1;
    channel[p].ebn0_db = 10.0;
    channel[p].delay = uniform(20.0, 200.0);
    channel[p].phase = uniform(0.0, 360.0);
    scoreboard[p].allowed_tset = 2 * $size(silent);
    // The last frame before two silent slots is handed on unconfirmed
    scoreboard[p].allowed_unconf = 3;
    enable_port(p, 1'b1, 1'b1);
  end
  first = launch_ahead(0, 2);
  for (int p = 0; p < NUM_PORTS; p++) queue_stream(p, 8, first);
  last_index = index_of_time(first + 7 * slot);
  foreach (silent[j]) begin
    // Every header is in before the set, which comes while the last frame is on the DAC
    wait_samples(last_index + 240 - strobe_index);
    set_time(tb_time + 10_000_000);
    probe_after_edge(strobe_cycle + 3);
    for (int p = 0; p < NUM_PORTS; p++) queue_stream(p, 4, last_index + (silent[j] + 1) * slot + time_offset);
    last_index += (silent[j] + 4) * slot;
  end
  wait_packets(8 * slot);
  for (int p = 0; p < NUM_PORTS; p++)
    check(scoreboard[p].lost == 0, $sformatf("port %0d lost %0d frames across the silent slots", p,
                                             scoreboard[p].lost));
  finish_loopback(4);
endtask

// Frames handed to the decoder, seen on the wires that the LLR dump taps: the edge of
// the last hand-over of each port and its arrival stamp
longint probe_handover_edge[NUM_PORTS];
int probe_handovers[NUM_PORTS];
bit [79:0] probe_handover_stamp[NUM_PORTS];
bit [79:0] probe_open_stamp[NUM_PORTS];

always @(posedge clk) begin
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (u_dut.llr_start[p] === 1'b1) probe_open_stamp[p] = u_dut.llr_stamp[p*80+:80];
    if (u_dut.llr_done[p] === 1'b1) begin
      probe_handover_edge[p] = cycle;
      probe_handover_stamp[p] = probe_open_stamp[p];
      probe_handovers[p]++;
    end
  end
end

// Large build at full decoder load: the receive half of one port is disabled a few
// cycles to a few hundred after a frame of it is handed to the decoder, while the
// job queue holds frames of the other ports. The handed frame must still be decoded
// and delivered, the next one is abandoned, and the other ports lose nothing.
task automatic probe_disable_busy();
  /*verilator no_inline_task*/
  int port = 1;
  int offsets[6] = '{2, 3, 5, 15, 60, 300};
  int frames = 64;
  int handed_id[$], next_id[$], count, received_before, sequence_before, position;
  longint slot, first, handover;
  real stamp, best;
  bit [31:0] data;
  slot = slot_length(MOD_OQPSK, 0);
  watchdog_cycles = longint'(frames + 10) * slot * 15;
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, MOD_OQPSK, 0, 16, 1'b0);
    scoreboard[p].change_time = 0.0;
    scoreboard[p].change_iterations = 16;
    channel[p].noise_on = 1;
    channel[p].ebn0_db = 10.0;
    channel[p].delay = uniform(20.0, 200.0);
    channel[p].phase = uniform(0.0, 360.0);
    enable_port(p, 1'b1, 1'b1);
  end
  first = launch_ahead(0, 2);
  for (int p = 0; p < NUM_PORTS; p++) queue_stream(p, frames, first);
  wait_samples(index_of_time(first) + 8 * slot - strobe_index);

  foreach (offsets[j]) begin
    read_reg(port_reg(port, PREG_STATUS), data);
    check(data[1:0] == 2, $sformatf("port %0d not locked before disable %0d", port, j));

    // The disable's write is placed so that its handshake comes the given cycles
    // after a hand-over
    count = probe_handovers[port];
    while (probe_handovers[port] == count) @(posedge clk);
    handover = probe_handover_edge[port];
    stamp = real'(probe_handover_stamp[port][79:16]) + real'(probe_handover_stamp[port][15:0]) / 65536.0;
    position = -1;
    best = 1e9;
    foreach (scoreboard[port].expected[n])
      if (magnitude(scoreboard[port].expected_arrival[n] - stamp) < best) begin
        best = magnitude(scoreboard[port].expected_arrival[n] - stamp);
        position = n;
      end
    check(position >= 0 && best < 2.0, $sformatf("no frame of port %0d awaited at the handed stamp %.2f", port, stamp));
    if (position >= 0) begin
      handed_id.push_back(scoreboard[port].expected[position].id);
      if (position + 1 < scoreboard[port].expected.size()) next_id.push_back(scoreboard[port].expected[position+1].id);
    end
    probe_after_edge(handover + offsets[j] - 2);
    begin
      longint write_edge;
      bit [1:0] resp;
      probe_write(port_reg(port, PREG_CTRL), 32'h1, 4'hF, write_edge, resp);
      check(write_edge - handover <= offsets[j] + 2,
            $sformatf("receive disable taken %0d cycles after the hand-over, meant for %0d", write_edge - handover,
                      offsets[j]));
      $display("tb_top: receive disable %0d taken %0d cycles after the hand-over of frame %0d", j,
               write_edge - handover, handed_id[$]);
    end
    wait_samples(slot);
    received_before = scoreboard[port].received;
    sequence_before = scoreboard[port].last_sequence;
    write_reg(port_reg(port, PREG_CTRL), 32'h3);
    scoreboard[port].started = 1'b0;
    scoreboard[port].sequence_known = 1'b0;
    while (scoreboard[port].received == received_before) @(posedge clk);
    check(scoreboard[port].last_sequence == ((sequence_before + 2) & 16'hFFFF),
          $sformatf("first packet after receive enable %0d has number %0d, the last before it %0d", j,
                    scoreboard[port].last_sequence, sequence_before));
    wait_samples(slot);
  end
  wait_packets(longint'(frames) * slot);

  foreach (handed_id[j]) begin
    bit found = 1'b0;
    foreach (scoreboard[port].good_ids[n]) if (scoreboard[port].good_ids[n] == handed_id[j]) found = 1'b1;
    check(found, $sformatf("frame %0d, handed to the decoder before receive disable %0d, was not delivered",
                           handed_id[j], j));
  end
  foreach (next_id[j])
    foreach (scoreboard[port].good_ids[n])
      check(scoreboard[port].good_ids[n] != next_id[j],
            $sformatf("frame %0d, in progress at receive disable %0d, was delivered", next_id[j], j));
  for (int p = 0; p < NUM_PORTS; p++) begin
    int overflow, loss;
    read_counter(p, PREG_RX_OVERFLOW, overflow);
    read_counter(p, PREG_RX_LOSS, loss);
    check(overflow == 0 && loss == 0, $sformatf("port %0d: RX_OVERFLOW %0d, RX_LOSS %0d", p, overflow, loss));
    if (p != port) begin
      check(scoreboard[p].lost == 0, $sformatf("port %0d lost %0d frames", p, scoreboard[p].lost));
      check_port_counters(p, 1'b1);
    end
  end
  begin
    int rx_frames, decoded;
    read_counter(port, PREG_RX_FRAMES, rx_frames);
    read_counter(port, PREG_DEC_FRAMES, decoded);
    check(rx_frames == decoded + $size(offsets), $sformatf("port %0d: RX_FRAMES %0d, DEC_FRAMES %0d, %0d disables",
                                                          port, rx_frames, decoded, $size(offsets)));
  end
endtask

// Every port hands three frames to the shared encoder at once, and one port's
// transmit half is disabled 0 to 1,200 cycles after its last word, so its frames sit
// anywhere between the ingest buffer and the armed launch. They are refused and
// counted once each, the other ports send every frame on its sample, and a frame
// sent right after the enable goes out whole and alone.
task automatic probe_tx_disable_encoder();
  /*verilator no_inline_task*/
  int delays[9] = '{0, 1, 3, 10, 40, 100, 250, 600, 1200};
  int victim = (NUM_PORTS > 2) ? 2 : 0;
  int sent_expected[NUM_PORTS];
  longint slot;
  cvt_tb_frame frame;
  slot = slot_length(MOD_QPSK, 0);
  watchdog_cycles = longint'($size(delays)) * 8 * slot * 15;
  reset_dut();
  channels_on = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, MOD_QPSK, 0);
    enable_port(p, 1'b1, 1'b0);
    sent_expected[p] = 0;
  end
  foreach (delays[r]) begin
    wait_strobe();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int n = 0; n < 3; n++) begin
        if (p == victim) begin
          frame = refused_frame(p);
          frame.launch = launch_ahead(p, 2) + n * slot;
        end else begin
          frame = new_frame(p, launch_ahead(p, 2) + n * slot);
          sent_expected[p]++;
        end
        queue_frame(frame);
      end
    end
    wait_source_empty(victim);
    repeat (delays[r]) @(posedge clk);
    enable_port(victim, 1'b0, 1'b0);
    repeat (20) @(posedge clk);
    enable_port(victim, 1'b1, 1'b0);
    queue_frame(new_frame(victim, launch_ahead(victim, 2)));
    sent_expected[victim]++;
    wait_samples(6 * slot);
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_reg(port_reg(p, PREG_TX_REFUSED), 32'(expected_refused[p]),
                 $sformatf("port %0d TX_REFUSED after a disable %0d cycles after the last word of port %0d", p,
                           delays[r], victim));
      expect_reg(port_reg(p, PREG_TX_SENT), 32'(sent_expected[p]),
                 $sformatf("port %0d TX_SENT after a disable %0d cycles after the last word of port %0d", p,
                           delays[r], victim));
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, 1'b0);
endtask

// Every port of the large build presents a frame in the same cycles, each launched
// LEAD_MIN ahead plus a per-port margin, with no stream running. A frame that waited
// for the encoder behind other ports may have fallen behind and be refused at the head
// of its queue, but it is then counted and never sent late. The first frame the
// encoder takes is sent, and a frame 80 samples beyond LEAD_MIN is always sent.
task automatic probe_encoder_race();
  /*verilator no_inline_task*/
  int margins[8][4] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}, '{0, 0, 0, 0}, '{0, 1, 2, 3}, '{0, 0, 0, 80}, '{80, 0, 0, 0},
                        '{0, 80, 0, 0}, '{0, 0, 80, 0}};
  longint slot, strobe_at, base;
  int not_launched, before_round, sent_round;
  cvt_tb_frame frames[NUM_PORTS];
  slot = slot_length(MOD_QPSK, 0);
  watchdog_cycles = 16 * 8 * slot * 15;
  reset_dut();
  channels_on = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) configure_port(p, MOD_QPSK, 0);
  foreach (margins[r]) begin
    for (int p = 0; p < NUM_PORTS; p++) enable_port(p, 1'b1, 1'b0);
    before_round = 0;
    for (int p = 0; p < NUM_PORTS; p++) before_round += dac_monitor[p].optional_not_launched;

    // Second words taken within one sample period, so every launch check sees the same count
    tx_gap_percent = 0;
    wait_strobe();
    strobe_at = strobe_cycle;
    base = tb_time;
    for (int p = 0; p < NUM_PORTS; p++) begin
      frames[p] = new_frame(p, base + lead_min_of(MOD_QPSK, 0) + margins[r][p]);
      frames[p].optional = (margins[r][p] < 80);
      queue_frame(frames[p]);
    end
    for (int p = 0; p < NUM_PORTS; p++) wait_source_empty(p);
    tx_gap_percent = 20;
    for (int p = 0; p < NUM_PORTS; p++)
      check(frames[p].high_word_cycle >= strobe_at + 2 && frames[p].high_word_cycle <= strobe_at + strobe_period + 1,
            $sformatf("round %0d port %0d: launch high word taken %0d edges after the strobe", r, p,
                      frames[p].high_word_cycle - strobe_at));
    wait_samples(3 * slot);

    not_launched = -before_round;
    for (int p = 0; p < NUM_PORTS; p++) not_launched += dac_monitor[p].optional_not_launched;
    sent_round = NUM_PORTS - not_launched;
    $display("tb_top: encoder race round %0d, margins %0d %0d %0d %0d: %0d of %0d frames sent", r, margins[r][0],
             margins[r][NUM_PORTS > 1 ? 1 : 0], margins[r][NUM_PORTS > 2 ? 2 : 0], margins[r][NUM_PORTS - 1],
             sent_round, NUM_PORTS);
    check(sent_round >= 1, $sformatf("round %0d: no frame sent, though the encoder was free for the first", r));
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(dac_monitor[p].pending_frames() == 0, $sformatf("round %0d port %0d: frame not checked", r, p));
      enable_port(p, 1'b0, 1'b0);
    end
    wait_samples(8);
  end

  // Round robin: after port q alone was granted, the port after q goes first when
  // all ports ask together, so its frame exactly LEAD_MIN ahead is sent
  for (int q = 0; q < NUM_PORTS; q++) begin
    int next = (q + 1) % NUM_PORTS;
    for (int p = 0; p < NUM_PORTS; p++) begin
      enable_port(p, 1'b0, 1'b0);
      enable_port(p, 1'b1, 1'b0);
    end
    // Port q's own frame launches late enough to leave the window of its refused one silent
    queue_frame(new_frame(q, launch_ahead(q, 4)));
    wait_source_empty(q);
    wait_samples(slot);
    tx_gap_percent = 0;
    wait_strobe();
    strobe_at = strobe_cycle;
    base = tb_time;
    for (int p = 0; p < NUM_PORTS; p++) begin
      frames[p] = new_frame(p, base + lead_min_of(MOD_QPSK, 0));
      frames[p].optional = (p != next);
      queue_frame(frames[p]);
    end
    for (int p = 0; p < NUM_PORTS; p++) wait_source_empty(p);
    tx_gap_percent = 20;
    for (int p = 0; p < NUM_PORTS; p++)
      check(frames[p].high_word_cycle >= strobe_at + 2 && frames[p].high_word_cycle <= strobe_at + strobe_period + 1,
            $sformatf("port %0d: launch high word taken %0d edges after the strobe", p,
                      frames[p].high_word_cycle - strobe_at));
    wait_samples(5 * slot);
    for (int p = 0; p < NUM_PORTS; p++)
      check(dac_monitor[p].pending_frames() == 0, $sformatf("port %0d: frame after port %0d alone not checked", p, q));
  end
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, 1'b0);
endtask

// AXI4-Lite: one read and one write in flight, AW and W far apart in either order with
// the write taking effect at the later handshake, seen through irq one cycle after it
task automatic probe_axil();
  /*verilator no_inline_task*/
  longint first_edge, aw_edge, w_edge, later_edge;
  int early;
  bit [31:0] data;
  bit [1:0] resp;
  longint pps_time, pps_edge;
  watchdog_cycles = 200_000;
  reset_dut();

  // A second read waits while the first one's data is not taken
  #0.1;
  s_axil_araddr  <= REG_ID;
  s_axil_arvalid <= 1'b1;
  s_axil_rready  <= 1'b0;
  do @(posedge clk); while (s_axil_arready !== 1'b1);
  s_axil_araddr <= REG_VERSION;
  early = 0;
  repeat (40) begin
    @(posedge clk);
    if (s_axil_arready === 1'b1) early++;
  end
  check(early == 0, $sformatf("a second read accepted on %0d edges while the first read's data waited", early));
  check(s_axil_rvalid === 1'b1 && s_axil_rdata == ID_VALUE, "first read's data not held while rready is low");
  s_axil_rready <= 1'b1;
  @(posedge clk);
  if (early == 0) begin
    while (s_axil_arready !== 1'b1) @(posedge clk);
    s_axil_arvalid <= 1'b0;
    do @(posedge clk); while (s_axil_rvalid !== 1'b1);
    check(s_axil_rdata == VERSION_VALUE, $sformatf("second read returned 0x%08x", s_axil_rdata));
  end
  s_axil_arvalid <= 1'b0;
  s_axil_rready  <= 1'b0;
  repeat (4) @(posedge clk);

  // A second write waits while the first one's response is not taken
  #0.1;
  s_axil_awaddr  <= REG_IRQ_ENABLE;
  s_axil_awvalid <= 1'b1;
  s_axil_wdata   <= 32'h1;
  s_axil_wstrb   <= 4'hF;
  s_axil_wvalid  <= 1'b1;
  s_axil_bready  <= 1'b0;
  begin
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
  end
  s_axil_awvalid <= 1'b1;
  s_axil_wdata   <= 32'h2;
  s_axil_wvalid  <= 1'b1;
  early = 0;
  repeat (40) begin
    @(posedge clk);
    if (s_axil_awready === 1'b1 || s_axil_wready === 1'b1) early++;
  end
  check(early == 0, $sformatf("a second write accepted on %0d edges while the first write's response waited", early));
  check(s_axil_bvalid === 1'b1 && s_axil_bresp == RESP_OKAY, "first write's response not held while bready is low");
  s_axil_bready <= 1'b1;
  @(posedge clk);
  if (early == 0) begin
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
  end
  s_axil_awvalid <= 1'b0;
  s_axil_wvalid  <= 1'b0;
  s_axil_bready  <= 1'b0;
  repeat (4) @(posedge clk);
  expect_reg(REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE after two writes, the second held back");
  write_reg(REG_IRQ_ENABLE, 32'h0);

  // W long before AW, and AW long before W: irq follows one cycle after the later one
  wait_strobe();
  @(posedge clk);
  probe_pps_edge(4, pps_time, pps_edge);
  wait_samples(4);
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_PPS], "IRQ_STATUS PPS not set");
  for (int order = 0; order < 2; order++) begin
    probe_split_write(REG_IRQ_ENABLE, (order == 0) ? 32'h1 << IRQ_PPS : 32'h0, order, 30, aw_edge, w_edge);
    later_edge = (aw_edge > w_edge) ? aw_edge : w_edge;
    check(later_edge - ((aw_edge < w_edge) ? aw_edge : w_edge) >= 30,
          $sformatf("AW at edge %0d and W at %0d, meant 30 apart", aw_edge, w_edge));
    probe_check_irq(later_edge, order == 1, order == 0, (order == 0) ? "IRQ_ENABLE write, W first" :
                    "IRQ_ENABLE write, AW first");
    check(probe_irq_after[(later_edge-15)%64] === (order == 1),
          $sformatf("irq %b between the handshakes of an IRQ_ENABLE write, %s first", probe_irq_after[(later_edge-15)%64],
                    (order == 0) ? "W" : "AW"));
  end
  write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_PPS);
endtask

// A write whose second channel is presented the given cycles after the first is taken:
// W first when w_first is set. Returns the edges of both handshakes.
task automatic probe_split_write(bit [11:0] addr, bit [31:0] data, bit w_first, int apart, output longint aw_edge,
                                 output longint w_edge);
  /*verilator no_inline_task*/
  #0.1;
  s_axil_bready <= 1'b1;
  if (w_first) begin
    s_axil_wdata  <= data;
    s_axil_wstrb  <= 4'hF;
    s_axil_wvalid <= 1'b1;
    do @(posedge clk); while (s_axil_wready !== 1'b1);
    w_edge = cycle;
    s_axil_wvalid <= 1'b0;
    repeat (apart) @(posedge clk);
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    do @(posedge clk); while (s_axil_awready !== 1'b1);
    aw_edge = cycle;
    s_axil_awvalid <= 1'b0;
  end else begin
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    do @(posedge clk); while (s_axil_awready !== 1'b1);
    aw_edge = cycle;
    s_axil_awvalid <= 1'b0;
    repeat (apart) @(posedge clk);
    s_axil_wdata  <= data;
    s_axil_wstrb  <= 4'hF;
    s_axil_wvalid <= 1'b1;
    do @(posedge clk); while (s_axil_wready !== 1'b1);
    w_edge = cycle;
    s_axil_wvalid <= 1'b0;
  end
  do @(posedge clk); while (s_axil_bvalid !== 1'b1);
  s_axil_bready <= 1'b0;
endtask

// Malformed packets of 1, 2, 3, 9, 16 and 17 words and with padding on every port at
// once, each followed by a good frame with the same launch, and two malformed packets
// whose launch is long past. Each malformed packet counts once in TX_MALFORMED and in
// no other counter, and every good frame goes out on its sample.
task automatic probe_tx_packets();
  /*verilator no_inline_task*/
  int lengths[7] = '{1, 2, 3, 9, 16, 17, 8};
  int sent_expected[NUM_PORTS];
  longint slot, first[NUM_PORTS];
  cvt_tb_frame frame;
  slot = slot_length(MOD_QPSK, 0);
  watchdog_cycles = 20 * slot * 15;
  reset_dut();
  channels_on = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, MOD_QPSK, 0);
    enable_port(p, 1'b1, 1'b0);
    sent_expected[p] = 0;
    first[p] = launch_ahead(p, 4);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    foreach (lengths[k]) begin
      frame = new_frame(p, first[p] + k * slot);
      frame.length = lengths[k];
      frame.bad_padding = (lengths[k] == TX_WORDS);
      queue_frame(frame);
      expected_malformed[p]++;
      queue_frame(new_frame(p, first[p] + k * slot));
      sent_expected[p]++;
    end
    for (int k = 0; k < 2; k++) begin
      frame = new_frame(p, 1);
      frame.length = (k == 0) ? 2 : 9;
      queue_frame(frame);
      expected_malformed[p]++;
    end
    queue_frame(new_frame(p, first[p] + 7 * slot));
    sent_expected[p]++;
  end
  wait_samples(index_of_time(first[0]) + 9 * slot - strobe_index);
  for (int p = 0; p < NUM_PORTS; p++) begin
    expect_reg(port_reg(p, PREG_TX_MALFORMED), 32'(expected_malformed[p]), $sformatf("port %0d TX_MALFORMED", p));
    expect_reg(port_reg(p, PREG_TX_REFUSED), 32'h0, $sformatf("port %0d TX_REFUSED after malformed packets only", p));
    expect_reg(port_reg(p, PREG_TX_SENT), 32'(sent_expected[p]), $sformatf("port %0d TX_SENT", p));
    check_port_counters(p, 1'b0);
  end
endtask

// Each port of the large build decodes with its own MAX_ITER without early
// termination, and commits another one in the middle of a frame at its own time.
// Every packet runs exactly its port's MAX_ITER as captured with its header.
task automatic probe_port_iterations();
  /*verilator no_inline_task*/
  int before_commit[4] = '{1, 16, 7, 2};
  int after_commit[4] = '{5, 3, 16, 1};
  int frames = 18;
  longint slot, first, commit_time;
  slot = slot_length(MOD_QPSK, 0);
  watchdog_cycles = longint'(frames + 8) * slot * 15 * 2;
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, MOD_QPSK, 0, before_commit[p], 1'b0);
    scoreboard[p].change_time = 0.0;
    scoreboard[p].change_iterations = before_commit[p];
    channel[p].noise_on = 1;
    channel[p].ebn0_db = 10.0;
    channel[p].delay = uniform(20.0, 200.0);
    channel[p].phase = uniform(0.0, 360.0);
    enable_port(p, 1'b1, 1'b1);
  end
  first = launch_ahead(0, 2);
  for (int p = 0; p < NUM_PORTS; p++) queue_stream(p, frames, first);

  // Port p commits in the middle of frame 7 + p
  for (int p = 0; p < NUM_PORTS; p++) begin
    commit_time = first + longint'(channel[p].delay) + (7 + p) * slot + slot / 2;
    wait_samples(index_of_time(commit_time) - strobe_index);
    write_reg(port_reg(p, PREG_MODE), (32'(after_commit[p]) << 8) | 32'(MOD_QPSK));
    write_reg(port_reg(p, PREG_COMMIT), 32'h1);
    scoreboard[p].max_iter = (after_commit[p] > before_commit[p]) ? after_commit[p] : before_commit[p];
    scoreboard[p].change_time = real'(commit_time + slot / 4);
    scoreboard[p].change_iterations = after_commit[p];
  end
  wait_packets(longint'(frames) * slot);
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(scoreboard[p].iterations_total > 0, $sformatf("port %0d: no iteration counted", p));
    $display("tb_top: port %0d: MAX_ITER %0d then %0d, %0d iterations over %0d packets", p, before_commit[p],
             after_commit[p], scoreboard[p].iterations_total, scoreboard[p].received);
  end
  finish_loopback(4);
endtask

// BPSK: payload symbols 30 to 69 of chosen frames turned by 180 degrees, which the
// loops do not see. Three failures and a good frame keep the lock, four in a row end
// it once. The return to search follows the decoder's result for the frame that failed
// fourth, after its close at the next header. That lock decoded good frames, so its
// header position is not barred: in slots from the header of that frame, a true header
// before the sixth starts a verify once the loops and the wait allow, and the lock
// follows within the four slots that a bar would have taken.
task automatic probe_bpsk_failures();
  /*verilator no_inline_task*/
  int failing[$] = '{8, 9, 10, 16, 17, 18, 19};
  int frames = 40;
  int loss, failed_packets;
  longint slot = slot_length(MOD_BPSK, 0);
  real verify_at = -1.0, lock_at = -1.0, fourth, first_free;
  real verifies[$];
  bit [1:0] state_before = 2'd0;
  bit [FRAME_BITS-1:0] pattern;
  bit [31:0] data;
  pattern = '0;
  for (int m = 30; m < 70; m++) pattern[m] = 1'b1;
  check(cvt_tb_code::syndrome_weight(pattern[CODE_BITS-1:0], CODE_BITS) > 0,
        "the payload turn leaves a codeword, so it cannot make a frame fail");
  recovery_start(MOD_BPSK, frames);
  recovery_segment("acquisition", 0, 7);
  foreach (failing[n]) begin
    channel[0].slips_at.push_back(recovery_at(failing[n], (13 + 30) * 4 - 2));
    channel[0].slips_degrees.push_back(180.0);
    channel[0].slips_at.push_back(recovery_at(failing[n], (13 + 70) * 4 - 2));
    channel[0].slips_degrees.push_back(-180.0);
  end
  scoreboard[0].allowed_losses += failing.size();
  recovery_segment("after four failures in a row", 21, frames - 1);

  // Three failures and a good frame keep the lock
  wait_samples(recovery_at(12, slot / 2) - strobe_index);
  read_counter(0, PREG_RX_LOSS, loss);
  check(loss == 0, $sformatf("%0d losses of lock after three failures", loss));

  // Lock state from the packet of the fourth failure in a row on
  while (scoreboard[0].received - scoreboard[0].received_ok < failing.size()) wait_samples(1);
  fourth = (real'(strobe_index) - recovery_arrival(19)) / real'(slot);

  // The port returns to search at the next symbol after the decoder's result, which
  // comes just ahead of its packet, so the four barred slots are those whose headers
  // follow the packet
  first_free = $floor(fourth) + 5.0;
  wait_samples(8);
  while (strobe_index < recovery_at(19, 10 * slot)) begin
    real position = (real'(strobe_index) - recovery_arrival(19)) / real'(slot);
    read_reg(port_reg(0, PREG_STATUS), data);
    if (data[1:0] == 1 && state_before == 0) begin
      $display("tb_top: verify from %.2f slots", position);
      verifies.push_back(position);
    end
    if (data[1:0] == 2 && lock_at < 0.0) lock_at = position;
    state_before = data[1:0];
    wait_samples(8);
  end

  // The lock is on a true header, and a verify seen at its phase within the slot
  // (two symbols and one poll, 16 samples) also starts on one. Verifies at other
  // phases come from false headers in the payloads, which are not barred. A verify
  // that starts while a false one is still open is not seen here, but the lock check
  // below still covers it.
  foreach (verifies[n]) begin
    real apart = (verifies[n] - lock_at) - $floor(verifies[n] - lock_at);
    if (apart > 0.5) apart = 1.0 - apart;
    if (verify_at < 0.0 && lock_at >= 0.0 && apart * real'(slot) <= 16.0) verify_at = verifies[n];
  end
  $display("tb_top: slots after the header of the frame that failed fourth: its packet %.2f, verify on a true header %.2f, lock %.2f",
           fourth, verify_at, lock_at);
  check(verify_at >= 0.0 && verify_at < first_free,
        $sformatf("verify on a true header %.2f slots after the header of the frame that failed fourth, expected before slot %.0f: a lock that decoded good frames is not barred (its packet at %.2f)", verify_at, first_free, fourth));
  check(lock_at >= 0.0 && lock_at < first_free,
        $sformatf("locked %.2f slots after the header of the frame that failed fourth, expected before slot %.0f", lock_at, first_free));
  recovery_finish();
  read_counter(0, PREG_RX_LOSS, loss);
  check(loss == 1, $sformatf("%0d losses of lock after four failures in a row, expected 1", loss));
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_LOSS], "IRQ_STATUS LOSS not set after four failures in a row");
endtask

// A 180 degree carrier slip in the middle of a payload and one just after a header,
// in BPSK, OQPSK and QPSK (all ports at once in the large build). Each slipped frame
// is discarded at the next header, counted in RX_LOSS and never delivered, neither as
// sent nor as its complement, while the lock holds and every other frame decodes.
task automatic probe_slip_modes();
  /*verilator no_inline_task*/
  int modes[4] = '{MOD_BPSK, MOD_OQPSK, MOD_QPSK, MOD_BPSK};
  int slipped[2] = '{7, 11};
  int rounds = (NUM_PORTS == 1) ? 3 : 1;
  int frames = 16;
  int loss, modulation;
  longint slot, first;
  cvt_tb_frame stream[NUM_PORTS][$];
  bit [31:0] data;
  bit lock_kept;
  watchdog_cycles = longint'(rounds) * (frames + 8) * slot_length(MOD_BPSK, 0) * 15;
  for (int round = 0; round < rounds; round++) begin
    reset_dut();
    fresh_models();
    for (int p = 0; p < NUM_PORTS; p++) begin
      modulation = modes[(NUM_PORTS == 1) ? round : p];
      channel[p].power_sum = 0.0;
      channel[p].power_count = 0;
      loopback(p, modulation, 0, frames, 10.0);
      stream[p].delete();
      foreach (tx_queue[p][n]) stream[p].push_back(tx_queue[p][n]);
      slot = slot_length(modulation, 0);
      channel[p].slips_at.push_back(longint'(channel[p].arrival(index_of_time(stream[p][slipped[0]].launch))) + slot / 2);
      channel[p].slips_degrees.push_back(180.0);
      channel[p].slips_at.push_back(longint'(channel[p].arrival(index_of_time(stream[p][slipped[1]].launch))) +
                                    15 * 4);
      channel[p].slips_degrees.push_back(180.0);
      scoreboard[p].allowed_losses = 2;
    end

    // The lock holds from before the first slip to the end of the stream
    lock_kept = 1'b1;
    wait_samples(index_of_time(stream[0][6].launch) + 200 - strobe_index);
    while (strobe_index < index_of_time(stream[0][frames-1].launch)) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        read_reg(port_reg(p, PREG_STATUS), data);
        if (data[1:0] != 2) lock_kept = 1'b0;
      end
      wait_samples(64);
    end
    check(lock_kept, "lock state left 2 between the slips");
    wait_packets(longint'(8) * slot_length(MOD_BPSK, 0));
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_counter(p, PREG_RX_LOSS, loss);
      check(loss == 2, $sformatf("port %0d %s: RX_LOSS %0d after two 180 degree slips", p, mod_name(tx_mode[p]), loss));
      foreach (slipped[k])
        foreach (scoreboard[p].good_ids[n])
          check(scoreboard[p].good_ids[n] != stream[p][slipped[k]].id,
                $sformatf("port %0d %s: slipped frame %0d delivered", p, mod_name(tx_mode[p]), slipped[k]));
      check(scoreboard[p].dropped == 2 && scoreboard[p].lost == 0,
            $sformatf("port %0d %s: sequence gaps %0d and %0d frames lost without a number, expected two gaps", p,
                      mod_name(tx_mode[p]), scoreboard[p].dropped, scoreboard[p].lost));
    end
    finish_loopback(4);
  end
endtask

// Reset while every port sends and receives and a decoded packet is half taken by a
// slow host, with a read in the first cycle after it. Nothing of the old traffic
// comes out afterwards, every register is back at its reset value, and new traffic
// decodes on every port.
task automatic probe_reset_traffic();
  /*verilator no_inline_task*/
  longint slot, reset_index;
  int packets_before, overflow;
  bit [31:0] data;
  slot = slot_length(MOD_QPSK, 0);
  watchdog_cycles = 60 * slot * 15;
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) loopback(p, MOD_QPSK, 0, 20, 10.0);
  sink_ready_percent = 20;

  // Reset with the host in the middle of a packet and the streams in the middle of frames
  wait_samples(10 * slot);
  while (!(m_axis_rx_tvalid === 1'b1 && sink_beat >= 3 && sink_beat <= 9)) @(posedge clk);
  reset_index = strobe_index;
  $display("tb_top: reset with word %0d of a packet of port %0d waiting", sink_beat, m_axis_rx_tid);
  reset_with_access(REG_ID, ID_VALUE, "ID");
  sink_beat = 0;
  probe_rx_beat = 0;
  sink_ready_percent = 100;
  packets_before = sink_packets;
  for (int p = 0; p < NUM_PORTS; p++) begin
    tx_enabled[p] = 1'b0;
    rx_listening[p] = 1'b0;
    stream_running[p] = 1'b0;
  end
  fresh_models();

  // Registers at their reset values, nothing on the DAC or on the receive stream
  expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
  expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  expect_reg(REG_ERROR, 0, "ERROR after reset");
  for (int p = 0; p < NUM_PORTS; p++) begin
    expect_reg(port_reg(p, PREG_MODE), MODE_RESET, "MODE after reset");
    expect_reg(port_reg(p, PREG_CTRL), 0, "CTRL after reset");
    expect_reg(port_reg(p, PREG_STATUS), 0, "STATUS after reset");
    for (int offset = 'h20; offset <= 'h44; offset += 4)
      expect_reg(port_reg(p, 8'(offset)), 0, $sformatf("port %0d counter 0x%02x after reset", p, offset));
  end
  wait_samples(3 * slot);
  check(sink_packets == packets_before, $sformatf("%0d packets out after the reset with no traffic",
                                                  sink_packets - packets_before));
  check(dac_nonzero_while_disabled == 0, "DAC nonzero after the reset");

  // New traffic on every port
  for (int p = 0; p < NUM_PORTS; p++) loopback(p, MOD_QPSK, 0, 10, 10.0);
  wait_packets(14 * slot);
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_counter(p, PREG_RX_OVERFLOW, overflow);
    check(overflow == 0, $sformatf("port %0d RX_OVERFLOW %0d after the reset", p, overflow));
  end
  finish_loopback(4);
endtask

// The failure count with a discard after a 180 degree turn as the fourth event and as
// the first. Frames 8 to 10 fail and frame 11 slips by 180 degrees for good, so the
// discard at header 12 is the fourth failure, and frame 12, already started in lock
// with its number, is abandoned. Later frame 26 slips back and frames 27 to 29 fail,
// so the result of frame 29 is the fourth failure and the frame then in progress is
// abandoned. Each time RX_LOSS counts the discard and the loss, and every discarded
// or abandoned frame keeps its number.
task automatic probe_failure_discard();
  /*verilator no_inline_task*/
  int failing[$] = '{8, 9, 10, 27, 28, 29};
  int gone[$] = '{11, 12, 26, 30};
  int frames = 48;
  int loss, rx_frames, decoded, synfail;
  longint slot = slot_length(MOD_QPSK, 0);
  bit [FRAME_BITS-1:0] pattern;
  bit [31:0] data;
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
  channel[0].slips_at.push_back(recovery_at(11, slot / 2));
  channel[0].slips_degrees.push_back(180.0);
  channel[0].slips_at.push_back(recovery_at(26, slot / 2));
  channel[0].slips_degrees.push_back(-180.0);
  scoreboard[0].allowed_losses += failing.size() + gone.size();
  recovery_segment("after a discard as the fourth failure", 12, 25);
  recovery_segment("after a result as the fourth failure", 31, frames - 1);

  wait_samples(recovery_at(20, 0) - strobe_index);
  read_counter(0, PREG_RX_LOSS, loss);
  check(loss == 2, $sformatf("RX_LOSS %0d after three failures and a discard, expected 2", loss));
  recovery_finish();
  read_counter(0, PREG_RX_LOSS, loss);
  check(loss == 4, $sformatf("RX_LOSS %0d at the end, expected 4", loss));
  foreach (gone[n])
    foreach (scoreboard[0].good_ids[j])
      check(scoreboard[0].good_ids[j] != recovery_frames[gone[n]].id,
            $sformatf("frame %0d, discarded or abandoned, was delivered", gone[n]));
  read_counter(0, PREG_RX_FRAMES, rx_frames);
  read_counter(0, PREG_DEC_FRAMES, decoded);
  read_counter(0, PREG_DEC_SYNFAIL, synfail);
  check(synfail == failing.size(), $sformatf("DEC_SYNFAIL %0d, expected %0d", synfail, failing.size()));
  check(rx_frames == decoded + gone.size(), $sformatf("RX_FRAMES %0d, DEC_FRAMES %0d, %0d frames numbered and not decoded",
                                                      rx_frames, decoded, gone.size()));
  check(scoreboard[0].dropped == gone.size(),
        $sformatf("sequence gaps %0d, expected one for each of the %0d discarded or abandoned frames",
                  scoreboard[0].dropped, gone.size()));
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_LOSS], "IRQ_STATUS LOSS not set");
endtask

// A commit whose write takes effect 3 edges before to 5 edges after the edge that takes
// a frame's first word. The frame is sent in the mode committed before that edge: the
// new mode for a commit edge before the first word's, the old one from that edge on.
task automatic probe_commit_capture();
  /*verilator no_inline_task*/
  int offsets[9] = '{-3, -2, -1, 0, 1, 2, 3, 4, 5};
  int port = NUM_PORTS - 1;
  int write_latency;
  bit reached[int];
  longint start, commit_edge, word_edge, latency_edge;
  bit [1:0] resp;
  cvt_tb_frame frame;
  watchdog_cycles = 60 * slot_length(MOD_BPSK, 0) * 15;
  reset_dut();
  channels_on = 1'b0;

  // Edges from driving a write to its handshake
  probe_after_edge(cycle);
  start = cycle;
  probe_write(REG_TSET_LO, 32'h0, 4'hF, latency_edge, resp);
  write_latency = int'(latency_edge - start);

  foreach (offsets[j]) begin
    enable_port(port, 1'b0, 1'b0);
    configure_port(port, MOD_QPSK, 0);
    enable_port(port, 1'b1, 1'b0);
    write_reg(port_reg(port, PREG_MODE), 32'h0001_1000 | 32'(MOD_BPSK));
    wait_samples(4);
    frame = new_frame(port, tb_time + 3 * slot_length(MOD_BPSK, 0));
    probe_after_edge(cycle);
    start = cycle + 8;
    tx_gap_percent = 0;
    fork
      begin
        longint edge_taken;
        probe_after_edge(start - write_latency);
        probe_write(port_reg(port, PREG_COMMIT), 32'h1, 4'hF, edge_taken, resp);
      end
      begin
        probe_after_edge(start - offsets[j] - 2);
        queue_frame(frame);
        while (!(probe_in_packet[port] && probe_first_word_edge[port] > start - 20 &&
                 probe_commit_edge > start - 20)) @(posedge clk);
        commit_edge = probe_commit_edge;
        word_edge = probe_first_word_edge[port];
        if (commit_edge < word_edge) begin
          frame.modulation = MOD_BPSK;
          tx_mode[port] = MOD_BPSK;
        end
      end
    join
    tx_gap_percent = 20;
    wait_source_empty(port);
    reached[int'(commit_edge - word_edge)] = 1'b1;
    $display("tb_top: commit at edge %0d, first word at %0d: frame sent as %s", commit_edge, word_edge,
             mod_name(frame.modulation));
    tx_mode[port] = MOD_BPSK;
    wait_samples(index_of_time(frame.launch) - strobe_index + 2 * slot_length(MOD_BPSK, 0));
    check(dac_monitor[port].pending_frames() == 0, "frame not checked at the DAC");
  end
  for (int offset = -1; offset <= 1; offset++)
    check(reached.exists(offset), $sformatf("no commit %0d edges from a first word", offset));
  check_port_counters(port, 1'b0);
endtask

// Strobes 15 to 40 cycles apart, with a pause of a few hundred cycles now and then,
// while every port sends and receives at its own mode: the block works in samples, so
// every frame leaves on its sample and decodes with its arrival time in bound.
task automatic probe_strobe_gaps();
  int modes[4][3] = '{'{MOD_QPSK, 0, 20}, '{MOD_OQPSK, 1, 10}, '{MOD_BPSK, 0, 10}, '{MOD_QPSK, 2, 5}};
  longint longest = 0;
  watchdog_cycles = 40 * slot_length(MOD_QPSK, 2) * 40;
  strobe_jitter = 25;
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) begin
    loopback(p, modes[p][0], modes[p][1], modes[p][2], 10.0);
    if (modes[p][2] * slot_length(modes[p][0], modes[p][1]) > longest)
      longest = modes[p][2] * slot_length(modes[p][0], modes[p][1]);
  end
  fork
    begin
      while (strobe_jitter > 0) begin
        wait_samples($urandom_range(400, 100));
        strobe_stretch = $urandom_range(600, 100);
      end
    end
  join_none
  wait_packets(longest + 6 * slot_length(MOD_QPSK, 2));
  strobe_jitter = 0;
  finish_loopback(4);
endtask

// A running stream, and a frame handed over for a slot of its grid exactly LEAD_MIN
// ahead of the time base that its launch check sees: it replaces that slot's idle
// frame. One sample short of LEAD_MIN, it is refused and the slot carries an idle
// frame. Idle frames around both slots are checked at the DAC too.
task automatic probe_grid_lead_min();
  /*verilator no_inline_task*/
  int modes[6][2] = '{'{MOD_QPSK, 0}, '{MOD_OQPSK, 0}, '{MOD_BPSK, 0}, '{MOD_OQPSK, 1}, '{MOD_BPSK, 2}, '{MOD_QPSK, 4}};
  int port;
  longint slot, first, target;
  cvt_tb_frame frame;
  watchdog_cycles = 8_000_000;
  reset_dut();
  channels_on = 1'b0;
  foreach (modes[m]) begin
    port = m % NUM_PORTS;
    configure_port(port, modes[m][0], modes[m][1]);
    enable_port(port, 1'b1, 1'b0);
    slot = slot_length(modes[m][0], modes[m][1]);
    first = launch_ahead(port, 2);
    queue_frame(new_frame(port, first));
    wait_source_empty(port);

    // Slot 2 one sample short of LEAD_MIN, slot 3 exactly LEAD_MIN ahead
    for (int k = 2; k <= 3; k++) begin
      target = first + k * slot - lead_min_of(modes[m][0], modes[m][1]) + ((k == 2) ? 1 : 0);
      wait_samples(target - 1 - tb_time);
      frame = (k == 2) ? refused_frame(port) : new_frame(port, 0);
      send_ahead(frame, first + k * slot - (tb_time + 1));
      check(frame.launch == first + k * slot, $sformatf("frame meant for slot %0d launched at %0d", k, frame.launch));
    end
    for (int k = 1; k <= 4; k++)
      if (k != 3) begin
        frame = new_frame(port, first + k * slot);
        frame.idle = 1'b1;
        dac_monitor[port].expect_frame(frame, index_of_time(frame.launch));
      end
    wait_samples(index_of_time(first + 5 * slot) + (40 << (modes[m][1] + 2)) - strobe_index);
    check(dac_monitor[port].pending_frames() == 0, $sformatf("%s F=%0d: frames not checked", mod_name(modes[m][0]),
                                                           1 << modes[m][1]));
    expect_reg(port_reg(port, PREG_TX_REFUSED), 32'(expected_refused[port]),
               $sformatf("TX_REFUSED after a frame one sample short of LEAD_MIN in a %s F=%0d stream",
                         mod_name(modes[m][0]), 1 << modes[m][1]));
    enable_port(port, 1'b0, 1'b0);
    wait_samples(8);
  end
  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p, 1'b0);
endtask

// Long host stalls while every port receives: each port's sequence gaps are exactly
// its DEC_HOSTDROP, packets stay whole and in order, and each port's HOSTDROP bit of
// IRQ_STATUS is set exactly when that port dropped, and set again by a drop after a clear.
// The stalls begin with the stream, so the first good frame is judged by its decode.
task automatic probe_hostdrop_ports();
  /*verilator no_inline_task*/
  int frames = 30;
  int hostdrop[NUM_PORTS], hostdrop_mid[NUM_PORTS], overflow, loss;
  bit [31:0] data;
  longint slot;
  slot = slot_length(MOD_QPSK, 0);
  watchdog_cycles = longint'(frames + 10) * slot * 15 * 2;
  reset_dut();
  sink_ready_percent = 30;
  sink_stall_cycles = 60_000;
  sink_stall_percent = 2;
  for (int p = 0; p < NUM_PORTS; p++) loopback(p, (p % 2) ? MOD_OQPSK : MOD_QPSK, 0, frames, 10.0);
  wait_samples(longint'(frames / 2) * slot);

  // The clear falls in a spell without stalls, so no drop can meet it
  sink_stall_percent = 0;
  sink_stall_left = 0;
  sink_ready_percent = 100;
  wait_samples(slot);
  for (int p = 0; p < NUM_PORTS; p++) read_counter(p, PREG_DEC_HOSTDROP, hostdrop_mid[p]);
  write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  sink_ready_percent = 30;
  sink_stall_percent = 2;
  wait_samples(longint'(frames / 2 - 3) * slot);
  sink_stall_percent = 0;
  sink_stall_left = 0;
  sink_ready_percent = 100;
  wait_packets(8 * slot);
  read_reg(REG_IRQ_STATUS, data);
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_counter(p, PREG_DEC_HOSTDROP, hostdrop[p]);
    read_counter(p, PREG_RX_OVERFLOW, overflow);
    read_counter(p, PREG_RX_LOSS, loss);
    check(overflow == 0 && loss == 0, $sformatf("port %0d: RX_OVERFLOW %0d, RX_LOSS %0d", p, overflow, loss));
    check(scoreboard[p].dropped == hostdrop[p], $sformatf("port %0d: sequence gaps %0d, DEC_HOSTDROP %0d", p,
                                                          scoreboard[p].dropped, hostdrop[p]));
    check(!data[4*p+IRQ_OVERFLOW] && !data[4*p+IRQ_LOSS] && !data[4*p+IRQ_REFUSED],
          $sformatf("port %0d: IRQ_STATUS 0x%08x with only host drops", p, data));
    check(data[4*p+IRQ_HOSTDROP] == (hostdrop[p] > hostdrop_mid[p]),
          $sformatf("port %0d: HOSTDROP bit %0d with %0d drops after its clear", p, data[4*p+IRQ_HOSTDROP],
                    hostdrop[p] - hostdrop_mid[p]));
    $display("tb_top: port %0d: %0d packets dropped for the host, %0d of them after the clear", p, hostdrop[p],
             hostdrop[p] - hostdrop_mid[p]);
  end
  check(hostdrop.sum() > 0, "no packet dropped under long stalls");
  finish_loopback(4, 1'b1);
endtask

// Transmit disable in the middle of a frame on the DAC: the frame ends whole with its
// closing header, the DAC is zero from E + FLUSH + 1, the frame armed behind it is
// refused, and the frame on the air counts as launched. A frame exactly LEAD_MIN
// ahead, handed over right after the enable, starts a new stream on its sample. The
// other ports stream on untouched.
task automatic probe_tx_cut();
  /*verilator no_inline_task*/
  int port = (NUM_PORTS > 1) ? 1 : 0;
  int modes[3] = '{MOD_QPSK, MOD_OQPSK, MOD_BPSK};
  longint slot, first, cut_index, restart;
  int sent, refused;
  cvt_tb_frame frame;
  watchdog_cycles = 6_000_000;
  reset_dut();
  channels_on = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, MOD_QPSK, 0);
    enable_port(p, 1'b1, 1'b0);
    if (p != port) queue_stream(p, 24, launch_ahead(p, 2));
  end
  foreach (modes[m]) begin
    configure_port(port, modes[m], 0);
    slot = slot_length(modes[m], 0);
    first = launch_ahead(port, 2);
    queue_stream(port, 2, first);
    frame = refused_frame(port);
    frame.launch = first + 2 * slot;
    queue_frame(frame);
    wait_source_empty(port);
    read_counter(port, PREG_TX_SENT, sent);

    // Disabled 200 samples into the second frame, which ends whole with its
    // closing header and tail before the enable task returns
    wait_samples(index_of_time(first + slot) + 200 - strobe_index);
    enable_port(port, 1'b0, 1'b0);
    cut_index = model_quiet[port];
    repeat (20) @(posedge clk);
    enable_port(port, 1'b1, 1'b0);
    frame = new_frame(port, 0);
    send_ahead(frame, lead_min_of(modes[m], 0));
    restart = index_of_time(frame.launch);
    wait_samples(restart - strobe_index + slot + 40);
    probe_dac_zero(port, cut_index, restart - lead_of(modes[m], 0) - cut_index,
                   $sformatf("between the tail after a transmit disable in a %s frame and the next stream",
                             mod_name(modes[m])));
    check(dac_monitor[port].pending_frames() == 0, "frame of the new stream not checked");
    expect_reg(port_reg(port, PREG_TX_SENT), 32'(sent + 3),
               $sformatf("TX_SENT after a %s frame on the air at a transmit disable", mod_name(modes[m])));
    expect_reg(port_reg(port, PREG_TX_REFUSED), 32'(expected_refused[port]),
               $sformatf("TX_REFUSED after a transmit disable with one %s frame armed", mod_name(modes[m])));
    enable_port(port, 1'b0, 1'b0);
    wait_samples(8);
    enable_port(port, 1'b1, 1'b0);
  end
  check(dac_nonzero_while_disabled == 0, $sformatf("DAC nonzero on %0d samples with the transmit half disabled",
                                                   dac_nonzero_while_disabled));
  for (int p = 0; p < NUM_PORTS; p++)
    if (p != port) begin
      wait_source_empty(p);
      while (dac_monitor[p].pending_frames() > 0) wait_samples(64);
      check_port_counters(p, 1'b0);
    end
endtask

// Receive disable around the close of a frame whose next header is missing: it waits
// for the header one slot later, 154 symbols after its last payload symbol in QPSK.
// Disabled before that, the frame is abandoned; disabled well after it, the frame is
// complete and delivered. Neither counts in RX_LOSS.
task automatic probe_rx_disable_missing();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 1;
  int frames = 32;
  int windows[2] = '{8, 18};
  int abandoned_id, delivered_ids[$], base_id, loss;
  longint slot, first, arrival, disable_at;
  watchdog_cycles = longint'(frames + 10) * 564 * 15 * 2;
  reset_dut();
  slot = slot_length(MOD_QPSK, 0);
  loopback(port, MOD_QPSK, 0, frames, 10.0);
  first = tx_queue[port][0].launch;
  base_id = tx_queue[port][0].id;
  scoreboard[port].allowed_losses = frames;
  foreach (windows[w]) begin
    arrival = longint'(channel[port].arrival(index_of_time(first + (windows[w] + 1) * slot)));
    channel[port].gap_at.push_back(arrival - 16);
    channel[port].gap_length.push_back(12 * 4 + 32);
  end
  foreach (windows[w]) begin
    arrival = longint'(channel[port].arrival(index_of_time(first + windows[w] * slot)));
    if (w == 0) begin
      disable_at = arrival + 140 * 4 + 30;
      abandoned_id = base_id + windows[w];
      delivered_ids.push_back(base_id + windows[w] - 1);
    end else begin
      disable_at = arrival + (140 + 154) * 4 + 200;
      delivered_ids.push_back(base_id + windows[w]);
    end
    wait_samples(disable_at - strobe_index);
    write_reg(port_reg(port, PREG_CTRL), 32'h1);
    wait_samples(slot);
    write_reg(port_reg(port, PREG_CTRL), 32'h3);
    scoreboard[port].started = 1'b0;
    scoreboard[port].sequence_known = 1'b0;
  end
  wait_packets(16 * slot);
  foreach (scoreboard[port].good_ids[n])
    check(scoreboard[port].good_ids[n] != abandoned_id,
          $sformatf("frame %0d, disabled before the decision on its missing next header, was delivered", abandoned_id));
  foreach (delivered_ids[j]) begin
    bit found = 1'b0;
    foreach (scoreboard[port].good_ids[n]) if (scoreboard[port].good_ids[n] == delivered_ids[j]) found = 1'b1;
    check(found, $sformatf("frame %0d, complete before receive disable %0d, was not delivered", delivered_ids[j], j));
  end
  read_counter(port, PREG_RX_LOSS, loss);
  check(loss == 0, $sformatf("RX_LOSS %0d after receive disables next to missing headers", loss));
  check_port_counters(port, 1'b1);
endtask

// A commit while the receive half searches noise takes effect at once: after three
// slots of noise in QPSK F = 1 every port commits another mode, and its frames then
// decode as after an enable, the first good one within four frames
task automatic probe_commit_unlocked();
  /*verilator no_inline_task*/
  int modes[4][2] = '{'{MOD_OQPSK, 1}, '{MOD_BPSK, 0}, '{MOD_QPSK, 2}, '{MOD_OQPSK, 0}};
  longint longest = 0;
  watchdog_cycles = 30 * slot_length(MOD_QPSK, 2) * 15;
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) begin
    configure_port(p, MOD_QPSK, 0);
    channel[p].noise_on = 1;
    channel[p].ebn0_db = 10.0;
    channel[p].delay = uniform(20.0, 200.0);
    channel[p].phase = uniform(0.0, 360.0);
    enable_port(p, 1'b1, 1'b1);
  end
  wait_samples(3 * slot_length(MOD_QPSK, 0));
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit [31:0] data;
    read_reg(port_reg(p, PREG_STATUS), data);
    check(data[1:0] != 2, $sformatf("port %0d locked on noise", p));
    configure_port(p, modes[p][0], modes[p][1]);
    queue_stream(p, 12, launch_ahead(p, 1));
    if (12 * slot_length(modes[p][0], modes[p][1]) > longest) longest = 12 * slot_length(modes[p][0], modes[p][1]);
  end
  wait_packets(longest + 4 * slot_length(MOD_QPSK, 2));
  finish_loopback(4);
endtask

// EVM sums against the plant's noise. For the symbols at the matched filter, the
// squared error over the squared ideal point is N0 / Es, which the channel sets from
// Eb/N0 as 1 / (b R 10^(Eb/N0 / 10)). At 10 dB, where the noise outweighs the
// receiver's own error, the mean ratio of the packets must lie within a factor of 1.3
// of it, and from 10 to 16 dB it must fall by a factor of 2.5 to 6 (the noise by 4).
task automatic probe_evm();
  /*verilator no_inline_task*/
  int modes[3] = '{MOD_QPSK, MOD_OQPSK, MOD_BPSK};
  real ebn0[2] = '{10.0, 16.0};
  real measured[2], expected, total;
  int count;
  watchdog_cycles = 6 * 16 * slot_length(MOD_BPSK, 0) * 15;
  foreach (modes[m]) begin
    foreach (ebn0[e]) begin
      reset_dut();
      fresh_models();
      for (int p = 0; p < NUM_PORTS; p++) begin
        probe_packet_evm[p].delete();
        channel[p].power_sum = 0.0;
        channel[p].power_count = 0;
        loopback(p, modes[m], 0, 10, ebn0[e]);
      end
      wait_packets(14 * slot_length(modes[m], 0));
      expected = 1.0 / (((modes[m] == MOD_BPSK) ? 1.0 : 2.0) * 175.0 / 256.0 * $pow(10.0, ebn0[e] / 10.0));
      total = 0.0;
      count = 0;
      for (int p = 0; p < NUM_PORTS; p++)
        foreach (probe_packet_evm[p][j]) begin
          total += probe_packet_evm[p][j];
          count++;
        end
      measured[e] = (count > 0) ? total / count : 0.0;
      $display("tb_top: %s at %.0f dB: EVM error over reference %.4f over %0d packets, N0/Es %.4f", mod_name(modes[m]),
               ebn0[e], measured[e], count, expected);
      check(count >= 5 * NUM_PORTS, $sformatf("%s at %.0f dB: %0d packets", mod_name(modes[m]), ebn0[e], count));
      if (e == 0)
        check(measured[e] > expected / 1.3 && measured[e] < expected * 1.3,
              $sformatf("%s at %.0f dB: EVM ratio %.4f, N0/Es %.4f", mod_name(modes[m]), ebn0[e], measured[e],
                        expected));
      finish_loopback(4);
    end
    check(measured[0] / measured[1] > 2.5 && measured[0] / measured[1] < 6.0,
          $sformatf("%s: EVM ratio falls by %.2f from 10 to 16 dB", mod_name(modes[m]), measured[0] / measured[1]));
  end
endtask

// A frame LEAD_MIN + 2 samples ahead at its second word, whose host then pauses after
// its third word. Without a pause it is sent on its sample. A pause that ends after its
// launch time leaves it behind at the head of the queue: it is refused, counted, and
// nothing of it reaches the DAC. A pause of one sample may go either way.
task automatic probe_ingest_pause();
  /*verilator no_inline_task*/
  int pauses[5] = '{0, 1, 40, 200, 0};
  int port = NUM_PORTS - 1;
  longint slot, launch_index, enabled_index;
  cvt_tb_frame frame;
  watchdog_cycles = 4_000_000;
  reset_dut();
  channels_on = 1'b0;
  configure_port(port, MOD_QPSK, 0);
  slot = slot_length(MOD_QPSK, 0);
  foreach (pauses[j]) begin
    enable_port(port, 1'b0, 1'b0);
    wait_samples(4);
    enable_port(port, 1'b1, 1'b0);
    enabled_index = strobe_index;
    frame = (pauses[j] >= 40) ? refused_frame(port) : new_frame(port, 0);
    frame.optional = (pauses[j] == 1);
    tx_gap_percent = 0;
    wait_strobe();
    frame.launch = tb_time + lead_min_of(MOD_QPSK, 0) + 2;
    queue_frame(frame);
    while (tx_beat[port] < 2 || tx_current[port] != frame) @(posedge clk);
    if (pauses[j] > 0) begin
      tx_gap_percent = 100;
      wait_samples(pauses[j]);
    end
    tx_gap_percent = 0;
    wait_source_empty(port);
    tx_gap_percent = 20;
    check(frame.high_word_cycle > strobe_cycle - longint'(pauses[j] + 1) * strobe_period - strobe_period,
          "launch high word not taken in the sample the launch was set from");
    launch_index = index_of_time(frame.launch);
    wait_samples(launch_index - strobe_index + 2 * slot);
    if (pauses[j] >= 40)
      probe_dac_zero(port, enabled_index, launch_index + 2 * slot - enabled_index,
                     $sformatf("from the enable on, for a frame left behind by a pause of %0d samples", pauses[j]));
    check(dac_monitor[port].pending_frames() == 0, "frame not checked at the DAC");
    expect_reg(port_reg(port, PREG_TX_REFUSED), 32'(expected_refused[port] + dac_monitor[port].optional_not_launched),
               $sformatf("TX_REFUSED after a pause of %0d samples in the ingest", pauses[j]));
  end
  check_port_counters(port, 1'b0);
endtask
