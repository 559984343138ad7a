// Time base: count and set, 1PPS capture, strobe spacing and the launch compare channels

module tb_tbase #(
    parameter NUM_PORTS = 1
);

  localparam LATENCY = `CVT_CMP_LATENCY;
  localparam SPACING = 15;
  localparam WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                       strobe = 1'b0;
  logic                       pps_async = 1'b0;
  logic [               63:0] set_value = '0;
  logic                       set_request = 1'b0;
  logic [               63:0] time_now;
  logic                       set_event;
  logic [               63:0] pps_time;
  logic                       pps_event;
  logic                       strobe_error;
  logic [      NUM_PORTS-1:0] cmp_load = '0;
  logic [   NUM_PORTS*64-1:0] cmp_value = '0;
  logic [      NUM_PORTS-1:0] cmp_clear = '0;
  logic [      NUM_PORTS-1:0] cmp_armed;
  logic [      NUM_PORTS-1:0] cmp_fire;
  logic [      NUM_PORTS-1:0] cmp_late;

  cvt_tbase #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .strobe      (strobe),
      .pps_async   (pps_async),
      .set_value   (set_value),
      .set_request (set_request),
      .time_now    (time_now),
      .set_event   (set_event),
      .pps_time    (pps_time),
      .pps_event   (pps_event),
      .strobe_error(strobe_error),
      .cmp_load    (cmp_load),
      .cmp_value   (cmp_value),
      .cmp_clear   (cmp_clear),
      .cmp_armed   (cmp_armed),
      .cmp_fire    (cmp_fire),
      .cmp_late    (cmp_late)
  );

  `include "tb_check.svh"

  // Reference count from the stimulus
  // Inputs change at the falling edge; the model and the monitors sample at
  // the rising edge, like the design.
  longint      cycle = 0;
  logic [63:0] model_count = '0;
  logic [63:0] model_set_value = '0;
  bit          model_set_pending = 1'b0;
  bit          model_set_event = 1'b0;
  longint      last_strobe = -100;
  longint      strobe_cycle = -1;
  int          spacing_errors_expected = 0;
  int          spacing_errors_seen = 0;

  typedef struct {
    longint cycle;
    bit     late;
    logic [63:0] count;
  } outcome_t;

  outcome_t outcomes[NUM_PORTS][$];

  // 1PPS reference: the count after the first rising edge that samples the pulse high
  bit          pps_sampled = 1'b0;
  int          pps_events = 0;
  logic [63:0] pps_expected = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      model_count       <= '0;
      model_set_pending <= 1'b0;
      model_set_event   <= 1'b0;
    end else begin
      model_set_event <= strobe && model_set_pending;
      if (strobe) begin
        model_count  <= model_set_pending ? model_set_value : model_count + 1;
        strobe_cycle <= cycle;
        if (cycle - last_strobe < SPACING) spacing_errors_expected++;
        last_strobe <= cycle;
      end
      if (set_request) begin
        model_set_pending <= 1'b1;
        model_set_value   <= set_value;
      end else if (strobe) begin
        model_set_pending <= 1'b0;
      end
      if (strobe_error) spacing_errors_seen++;
      pps_sampled <= pps_async;
      if (pps_event) pps_events++;
      if (pps_async && !pps_sampled) begin
        pps_expected <= strobe ? (model_set_pending ? model_set_value : model_count + 1) : model_count;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cmp_fire[p] || cmp_late[p]) begin
          outcome_t o;
          o.cycle = cycle;
          o.late  = cmp_late[p];
          o.count = time_now;
          outcomes[p].push_back(o);
        end
      end
    end
  end

  // Count and set event every cycle
  always @(negedge clk) begin
    if (!rst) begin
      check(time_now === model_count,
            $sformatf("time_now %h, expected %h at cycle %0d", time_now, model_count, cycle));
      check(set_event === model_set_event, $sformatf("set_event %b at cycle %0d", set_event, cycle));
    end
  end

  // Stimulus helpers
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_strobe();
    strobe = 1'b1;
    @(negedge clk);
    strobe = 1'b0;
  endtask

  // One sample period: the strobe, then SPACING - 1 quiet cycles
  task automatic sample_period();
    pulse_strobe();
    idle(SPACING - 1);
  endtask

  task automatic request_set(input logic [63:0] value);
    set_value   = value;
    set_request = 1'b1;
    @(negedge clk);
    set_request = 1'b0;
  endtask

  task automatic load(input int port, input logic [63:0] value);
    cmp_value[port*64+:64] = value;
    cmp_load[port] = 1'b1;
    @(negedge clk);
    cmp_load[port] = 1'b0;
  endtask

  task automatic clear(input int port);
    cmp_clear[port] = 1'b1;
    @(negedge clk);
    cmp_clear[port] = 1'b0;
  endtask

  // Outcome of one port since the last call: none, fire or late, with the
  // cycle counted from the strobe that produced it
  task automatic expect_outcome(input int port, input string kind, input longint strobe_at,
                                input string what);
    if (kind == "none") begin
      check(outcomes[port].size() == 0,
            $sformatf("%s: port %0d reported %0d results, expected none", what, port,
                      outcomes[port].size()));
    end else begin
      check(outcomes[port].size() == 1,
            $sformatf("%s: port %0d reported %0d results, expected one %s", what, port,
                      outcomes[port].size(), kind));
      if (outcomes[port].size() >= 1) begin
        check(outcomes[port][0].late == (kind == "late"),
              $sformatf("%s: port %0d result %s, expected %s", what, port,
                        outcomes[port][0].late ? "late" : "fire", kind));
        check(outcomes[port][0].cycle == strobe_at + LATENCY,
              $sformatf("%s: port %0d result %0d cycles after the strobe, expected %0d", what,
                        port, outcomes[port][0].cycle - strobe_at, LATENCY));
      end
    end
    outcomes[port].delete();
  endtask

  // A strobe and the cycles for its evaluation; returns the strobe's cycle
  task automatic evaluated_period(output longint strobe_at);
    pulse_strobe();
    strobe_at = strobe_cycle;
    idle(SPACING - 1);
  endtask

  // 1PPS edge first sampled offset cycles after the strobe's edge (negative:
  // before it); offset zero meets the strobe on the same edge
  task automatic pps_at_offset(input int offset, input string what);
    int events_before = pps_events;
    fork
      begin
        idle(4);
        pulse_strobe();
        idle(SPACING - 1);
      end
      begin
        idle(4 + offset);
        pps_async = 1'b1;
      end
    join
    idle(10);
    check(pps_events == events_before + 1,
          $sformatf("%s: %0d 1PPS events, expected one", what, pps_events - events_before));
    check(pps_time === pps_expected,
          $sformatf("%s: 1PPS capture %0d, expected %0d", what, pps_time, pps_expected));
    pps_async = 1'b0;
    idle(20);
  endtask

  longint at;

  initial begin
    idle(4);
    rst = 1'b0;
    idle(3);

    // Count from reset, 32-bit carry
    for (int i = 0; i < 5; i++) sample_period();
    request_set(64'h0000_0001_FFFF_FFFC);
    idle(3);
    sample_period();
    check(time_now == 64'h0000_0001_FFFF_FFFC, "set forward");
    for (int i = 0; i < 8; i++) sample_period();
    check(time_now == 64'h0000_0002_0000_0004, "count across the 32-bit carry");
    request_set(64'h0000_0000_0000_0005);
    sample_period();
    check(time_now == 64'd5, "set back");

    // Set request meeting a strobe waits for the next one; the later request wins
    set_value   = 64'd1000;
    set_request = 1'b1;
    strobe      = 1'b1;
    @(negedge clk);
    set_request = 1'b0;
    strobe      = 1'b0;
    check(time_now == 64'd6, "request in a strobe cycle applied early");
    idle(SPACING - 1);
    request_set(64'd2000);
    sample_period();
    check(time_now == 64'd2000, "later set request did not replace the earlier one");

    // Strobes two cycles apart still count, and are flagged
    pulse_strobe();
    idle(1);
    pulse_strobe();
    idle(SPACING - 1);
    check(time_now == 64'd2002, "strobes two cycles apart");
    pulse_strobe();
    idle(SPACING - 2);
    pulse_strobe();
    idle(SPACING - 1);
    pulse_strobe();
    idle(SPACING - 1);

    // 1PPS at every phase against the strobes
    for (int offset = -3; offset <= SPACING; offset++) begin
      pps_at_offset(offset, $sformatf("1PPS %0d cycles from the strobe", offset));
    end

    // Compare: fire, late, already past
    for (int p = 0; p < NUM_PORTS; p++) begin
      idle(3);
      load(p, time_now + 3);
      for (int i = 0; i < 2; i++) begin
        evaluated_period(at);
        expect_outcome(p, "none", at, "value still ahead");
      end
      evaluated_period(at);
      expect_outcome(p, "fire", at, "fire at the matching count");
      check(!cmp_armed[p], "armed after firing");

      load(p, time_now - 4);
      evaluated_period(at);
      expect_outcome(p, "late", at, "value in the past");

      load(p, time_now);
      evaluated_period(at);
      expect_outcome(p, "late", at, "value equal to the current count");

      // One sample ahead fires at the next strobe
      load(p, time_now + 1);
      evaluated_period(at);
      expect_outcome(p, "fire", at, "value one sample ahead");
    end

    // Loads that meet a strobe
    for (int p = 0; p < NUM_PORTS; p++) begin
      cmp_value[p*64+:64] = time_now + 1;
      cmp_load[p] = 1'b1;
      pulse_strobe();
      cmp_load[p] = 1'b0;
      at = strobe_cycle;
      idle(SPACING - 1);
      expect_outcome(p, "fire", at, "load in the strobe cycle");

      for (int offset = 1; offset < LATENCY; offset++) begin
        logic [63:0] value;
        // A reload of an armed channel after its strobe replaces the value
        // under evaluation: the old one would have fired.
        load(p, time_now + 1);
        pulse_strobe();
        at = strobe_cycle;
        value = time_now + 2;
        idle(offset - 1);
        load(p, value);
        idle(SPACING - 1 - offset);
        expect_outcome(p, "none", at, $sformatf("reload %0d cycles after the strobe", offset));
        evaluated_period(at);
        expect_outcome(p, "none", at, $sformatf("reload %0d cycles after, next strobe", offset));
        evaluated_period(at);
        expect_outcome(p, "fire", at, $sformatf("reload %0d cycles after, its own count", offset));

        load(p, time_now + 100);
        pulse_strobe();
        at = strobe_cycle;
        value = time_now;
        idle(offset - 1);
        load(p, value);
        idle(SPACING - 1 - offset);
        expect_outcome(p, "none", at, $sformatf("load %0d cycles after the strobe", offset));
        evaluated_period(at);
        expect_outcome(p, "late", at, $sformatf("load %0d cycles after, next strobe", offset));

        pulse_strobe();
        value = time_now + 1;
        idle(offset - 1);
        load(p, value);
        idle(SPACING - 1 - offset);
        evaluated_period(at);
        expect_outcome(p, "fire", at, $sformatf("load %0d cycles after, one ahead", offset));
      end
    end

    // Time set with channels armed, forward and back
    for (int p = 0; p < NUM_PORTS; p++) load(p, time_now + 50);
    request_set(time_now + 1000);
    evaluated_period(at);
    check(cmp_armed == '0, "armed after a forward set");
    for (int p = 0; p < NUM_PORTS; p++) expect_outcome(p, "none", at, "forward set");
    for (int p = 0; p < NUM_PORTS; p++) load(p, time_now + 50);
    request_set(time_now - 500);
    evaluated_period(at);
    check(cmp_armed == '0, "armed after a backward set");
    for (int i = 0; i < 4; i++) sample_period();
    for (int p = 0; p < NUM_PORTS; p++) expect_outcome(p, "none", at, "backward set");

    // A load in the set strobe's cycle is dropped with the set
    for (int p = 0; p < NUM_PORTS; p++) begin
      request_set(time_now + 7);
      idle(2);
      cmp_value[p*64+:64] = time_now + 100;
      cmp_load[p] = 1'b1;
      pulse_strobe();
      cmp_load[p] = 1'b0;
      idle(SPACING - 1);
      check(!cmp_armed[p], "load in the set strobe kept");
    end

    // Clear, and clear meeting a load
    for (int p = 0; p < NUM_PORTS; p++) begin
      load(p, time_now + 1);
      clear(p);
      evaluated_period(at);
      expect_outcome(p, "none", at, "cleared channel");
      check(!cmp_armed[p], "armed after a clear");
      cmp_value[p*64+:64] = time_now + 1;
      cmp_load[p]  = 1'b1;
      cmp_clear[p] = 1'b1;
      @(negedge clk);
      cmp_load[p]  = 1'b0;
      cmp_clear[p] = 1'b0;
      evaluated_period(at);
      expect_outcome(p, "none", at, "clear with a load");
    end

    // Ports side by side: each fires on its own count
    if (NUM_PORTS > 1) begin
      longint first;
      for (int p = 0; p < NUM_PORTS; p++) load(p, time_now + 1 + p);
      for (int p = 0; p < NUM_PORTS; p++) begin
        evaluated_period(at);
        if (p == 0) first = at;
        for (int q = 0; q < NUM_PORTS; q++) begin
          expect_outcome(q, q == p ? "fire" : "none", at, $sformatf("ports side by side, %0d", q));
        end
      end
    end

    idle(20);
    check(spacing_errors_seen == spacing_errors_expected,
          $sformatf("%0d strobe errors, expected %0d", spacing_errors_seen, spacing_errors_expected));
    check(spacing_errors_expected == 2, "strobe spacing cases not exercised");
    $display("tb_tbase: NUM_PORTS=%0d, %0d checks, %0d errors", NUM_PORTS, checks, errors);
    if (errors != 0) $error("tb_tbase: failed");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_tbase: watchdog expired");
  end

endmodule
