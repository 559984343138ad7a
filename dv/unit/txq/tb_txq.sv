// Transmit queues with the shared encoder: directed cases and random traffic against a scoreboard

module tb_txq #(
    parameter NUM_PORTS = 1
);

  `include "cvt_lead.vh"

  `include "tb_code.svh"

  localparam CFG_W = 128;
  localparam SPACING = 15;
  localparam SLOTS = 3;
  localparam WATCHDOG = 4000000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Device under test: the queues and the shared encoder
  logic [ NUM_PORTS*32-1:0] tdata = '0;
  logic [    NUM_PORTS-1:0] tvalid = '0;
  logic [    NUM_PORTS-1:0] tready;
  logic [    NUM_PORTS-1:0] tlast = '0;
  logic [    NUM_PORTS-1:0] tx_enable = '0;
  logic [NUM_PORTS*CFG_W-1:0] cfg = '0;
  logic [             63:0] time_now = 64'd1000;
  logic                     time_set_event = 1'b0;

  logic                     enc_req_valid;
  logic                     enc_req_ready;
  logic [       INFO_W-1:0] enc_req_info;
  logic [              1:0] enc_req_tag;
  logic                     enc_done_valid;
  logic [     PARITY_W-1:0] enc_done_parity;
  logic [              1:0] enc_done_tag;

  logic [      NUM_PORTS-1:0] frame_valid;
  logic [      NUM_PORTS-1:0] frame_ready = '0;
  logic [  NUM_PORTS*256-1:0] frame_bits;
  logic [   NUM_PORTS*64-1:0] frame_launch;
  logic [    NUM_PORTS*2-1:0] frame_mod;
  logic [    NUM_PORTS*3-1:0] frame_log2f;
  logic [      NUM_PORTS-1:0] ev_malformed;
  logic [    NUM_PORTS*4-1:0] ev_refused_count;

  cvt_txq #(
      .NUM_PORTS(NUM_PORTS)
  ) u_txq (
      .clk             (clk),
      .rst             (rst),
      .s_axis_tdata    (tdata),
      .s_axis_tvalid   (tvalid),
      .s_axis_tready   (tready),
      .s_axis_tlast    (tlast),
      .tx_enable       (tx_enable),
      .cfg             (cfg),
      .time_now        (time_now),
      .time_set_event  (time_set_event),
      .enc_req_valid   (enc_req_valid),
      .enc_req_ready   (enc_req_ready),
      .enc_req_info    (enc_req_info),
      .enc_req_tag     (enc_req_tag),
      .enc_done_valid  (enc_done_valid),
      .enc_done_parity (enc_done_parity),
      .enc_done_tag    (enc_done_tag),
      .m_frame_valid   (frame_valid),
      .m_frame_ready   (frame_ready),
      .m_frame_bits    (frame_bits),
      .m_frame_launch  (frame_launch),
      .m_frame_mod     (frame_mod),
      .m_frame_log2f   (frame_log2f),
      .ev_malformed    (ev_malformed),
      .ev_refused_count(ev_refused_count)
  );

  cvt_enc u_enc (
      .clk     (clk),
      .rst     (rst),
      .s_valid (enc_req_valid),
      .s_ready (enc_req_ready),
      .s_info  (enc_req_info),
      .s_tag   (enc_req_tag),
      .m_valid (enc_done_valid),
      .m_parity(enc_done_parity),
      .m_tag   (enc_done_tag)
  );

  `include "tb_check.svh"

  int dump;
  string outdir = ".";

  // Scoreboard
  // The model follows the packet rules word by word at the rising edge and
  // keeps, per port, the frames that must come out and the counts of
  // malformed and refused packets.
  typedef struct {
    logic [63:0]     launch;
    logic [INFO_W-1:0] info;
    logic [1:0]      mode;
    logic [2:0]      log2f;
  } frame_t;

  typedef struct {
    int                words;
    bit                skip;
    bit                tainted;
    bit                late;
    logic [63:0]       launch;
    logic [INFO_W-1:0] info;
    logic [1:0]        mode;
    logic [2:0]        log2f;
  } ingest_t;

  longint  cycle = 0;
  frame_t  held[NUM_PORTS][$];
  ingest_t ingest[NUM_PORTS];
  int      expected_malformed[NUM_PORTS];
  int      expected_refused[NUM_PORTS];
  int      seen_malformed[NUM_PORTS];
  int      seen_refused[NUM_PORTS];
  int      frames_out[NUM_PORTS];
  int      total_malformed[NUM_PORTS];
  int      total_refused[NUM_PORTS];
  int      frames_out_total = 0;
  int      grants[$];

  function automatic logic [127:0] port_cfg(input int p);
    return cfg[p*CFG_W+:CFG_W];
  endfunction

  int      beats[NUM_PORTS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int p = 0; p < NUM_PORTS; p++) if (tvalid[p] && tready[p]) beats[p]++;
    if (rst) begin
      // Reset clears the frames and the counters that see the events
      for (int p = 0; p < NUM_PORTS; p++) begin
        held[p].delete();
        ingest[p] = '{default: '0};
        total_malformed[p] += seen_malformed[p];
        total_refused[p] += seen_refused[p];
        expected_malformed[p] = 0;
        expected_refused[p] = 0;
        seen_malformed[p] = 0;
        seen_refused[p] = 0;
      end
    end else begin
      if (enc_req_valid && enc_req_ready) grants.push_back(int'(enc_req_tag));
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [31:0] word;
        word = tdata[p*32+:32];

        // Events come one cycle after the discard, every one counted
        seen_malformed[p] += ev_malformed[p];
        seen_refused[p] += int'(ev_refused_count[p*4+:4]);
        check(seen_malformed[p] == expected_malformed[p] && seen_refused[p] == expected_refused[p],
              $sformatf("port %0d: %0d malformed and %0d refused by cycle %0d, expected %0d and %0d",
                        p, seen_malformed[p], seen_refused[p], cycle, expected_malformed[p],
                        expected_refused[p]));
        seen_malformed[p] = expected_malformed[p];
        seen_refused[p] = expected_refused[p];

        // Backpressure only with the ingest buffer and the queue full
        if (tx_enable[p] && !tready[p]) begin
          check(held[p].size() == SLOTS && !ingest[p].skip,
                $sformatf("port %0d: tready low with %0d frames held", p, held[p].size()));
        end

        // Frames taken by the modulator
        if (frame_valid[p] && frame_ready[p]) begin
          logic [255:0] bits;
          bits = frame_bits[p*256+:256];
          frames_out[p]++;
          frames_out_total++;
          check(held[p].size() > 0, $sformatf("port %0d: frame out that was never expected", p));
          if (held[p].size() > 0) begin
            frame_t f;
            f = held[p].pop_front();
            check(bits[INFO_W-1:0] == f.info, $sformatf("port %0d: payload differs", p));
            check(frame_launch[p*64+:64] == f.launch,
                  $sformatf("port %0d: launch %h, expected %h", p, frame_launch[p*64+:64], f.launch));
            check(frame_mod[p*2+:2] == f.mode && frame_log2f[p*3+:3] == f.log2f,
                  $sformatf("port %0d: mode %0d/%0d, expected %0d/%0d", p, frame_mod[p*2+:2],
                            frame_log2f[p*3+:3], f.mode, f.log2f));
          end
          check(bits[255] == 1'b0, $sformatf("port %0d: appended bit set", p));
          check(syndrome_zero(bits[CODE_N-1:0]), $sformatf("port %0d: nonzero syndrome", p));
          $fdisplay(dump, "%044h %020h", bits[INFO_W-1:0], bits[INFO_W+:PARITY_W]);
        end

        // Disable flushes every frame held, a partial packet included
        if (!tx_enable[p]) begin
          expected_refused[p] += held[p].size() + ((ingest[p].words > 0) ? 1 : 0);
          held[p].delete();
          ingest[p] = '{default: '0};
          continue;
        end

        // A time set refuses every queued frame and marks the partial one
        if (time_set_event) begin
          expected_refused[p] += held[p].size();
          held[p].delete();
          if (ingest[p].words > 0) ingest[p].tainted = 1'b1;
        end

        // Packet words
        if (tvalid[p] && tready[p]) begin
          if (ingest[p].skip) begin
            if (tlast[p]) ingest[p].skip = 1'b0;
          end else begin
            int w;
            w = ingest[p].words;
            if (w == 0) begin
              ingest[p].mode  = port_cfg(p)[1:0];
              ingest[p].log2f = port_cfg(p)[6:4];
              ingest[p].launch[31:0] = word;
              ingest[p].tainted = time_set_event;
            end else if (w == 1) begin
              logic signed [63:0] ahead;
              ingest[p].launch[63:32] = word;
              ahead = $signed(ingest[p].launch - time_now);
              ingest[p].late = ahead < $signed({48'd0, lead_min(ingest[p].mode, ingest[p].log2f)});
            end else if (w < 7) begin
              ingest[p].info[(w-2)*32+:32] = word;
            end else begin
              ingest[p].info[160+:15] = word[14:0];
            end
            if (tlast[p] && w < 7) begin
              expected_malformed[p]++;
              ingest[p] = '{default: '0};
            end else if (w == 7 && !tlast[p]) begin
              expected_malformed[p]++;
              ingest[p] = '{default: '0};
              ingest[p].skip = 1'b1;
            end else if (w == 7 && word[31:15] != 0) begin
              expected_malformed[p]++;
              ingest[p] = '{default: '0};
            end else if (w == 7) begin
              if (ingest[p].tainted || ingest[p].late || time_set_event) expected_refused[p]++;
              else begin
                frame_t f;
                f.launch = ingest[p].launch;
                f.info   = ingest[p].info;
                f.mode   = ingest[p].mode;
                f.log2f  = ingest[p].log2f;
                held[p].push_back(f);
              end
              ingest[p] = '{default: '0};
            end else begin
              ingest[p].words = w + 1;
            end
          end
        end
      end
    end
  end

  // Stimulus
  // Inputs change at the falling edge.
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Minimum lead of the ingest test: LEAD of the frame's mode plus 8 samples
  function automatic logic [15:0] lead_min(input logic [1:0] mode, input logic [2:0] log2f);
    return cvt_lead(mode, log2f) + 16'd8;
  endfunction

  function automatic logic [15:0] lead_of(input int p);
    return lead_min(port_cfg(p)[1:0], port_cfg(p)[6:4]);
  endfunction

  // Eight words of a frame packet
  function automatic void packet_words(input logic [63:0] launch, input logic [INFO_W-1:0] info,
                                       output logic [31:0] words[8]);
    logic [191:0] payload = {17'd0, info};
    words[0] = launch[31:0];
    words[1] = launch[63:32];
    for (int w = 0; w < 6; w++) words[w+2] = payload[w*32+:32];
  endfunction

  // Drives one packet of count words; stops early when the port is disabled.
  // gap_prob is the chance of an idle cycle ahead of each word, and the
  // packet pauses for hold_cycles after word hold_after.
  task automatic drive(input int p, input logic [31:0] words[], input int count, input int gap_prob,
                       input int hold_after = -1, input int hold_cycles = 0);
    int taken;
    for (int i = 0; i < count; i++) begin
      if (i == hold_after + 1) idle(hold_cycles);
      while ($urandom_range(99) < gap_prob) @(negedge clk);
      // The transfer is seen at the rising edge, so the driver never reads a
      // tready that its own input change has not yet updated.
      tvalid[p] = 1'b1;
      tdata[p*32+:32] = words[i];
      tlast[p] = (i == count - 1);
      taken = beats[p];
      @(negedge clk);
      while (beats[p] == taken) begin
        if (!tx_enable[p]) begin
          tvalid[p] = 1'b0;
          tlast[p]  = 1'b0;
          return;
        end
        @(negedge clk);
      end
      tvalid[p] = 1'b0;
      tlast[p]  = 1'b0;
    end
  endtask

  task automatic send_frame(input int p, input logic [63:0] launch, input int gap_prob = 0);
    logic [31:0] words[8];
    logic [31:0] list[];
    packet_words(launch, random_info(), words);
    list = new[8];
    foreach (list[i]) list[i] = words[i];
    drive(p, list, 8, gap_prob);
  endtask

  // Time base model: one sample every SPACING cycles while running
  bit time_running = 1'b0;
  always @(negedge clk) begin
    if (time_running && (cycle % SPACING == 0)) time_now = time_now + 1;
  end

  task automatic time_set(input logic [63:0] value);
    time_now = value;
    time_set_event = 1'b1;
    @(negedge clk);
    time_set_event = 1'b0;
  endtask

  // Modulator model: random ready with a given percentage
  int ready_prob[NUM_PORTS];
  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) frame_ready[p] = ($urandom_range(99) < ready_prob[p]);
  end

  // Counters of the design against the scoreboard
  task automatic check_counts(input string what);
    idle(3);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(seen_malformed[p] == expected_malformed[p],
            $sformatf("%s: port %0d malformed %0d, expected %0d", what, p, seen_malformed[p],
                      expected_malformed[p]));
      check(seen_refused[p] == expected_refused[p],
            $sformatf("%s: port %0d refused %0d, expected %0d", what, p, seen_refused[p],
                      expected_refused[p]));
    end
  endtask

  task automatic drain(input string what);
    int waited = 0;
    for (int p = 0; p < NUM_PORTS; p++) ready_prob[p] = 100;
    while (waited < 3000) begin
      bit empty = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) if (held[p].size() != 0) empty = 1'b0;
      if (empty) break;
      @(negedge clk);
      waited++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(held[p].size() == 0, $sformatf("%s: port %0d kept %0d frames", what, p,
                                             held[p].size()));
    end
    check_counts(what);
  endtask

  // Directed cases
  task automatic malformed_packets();
    logic [31:0] words[8];
    logic [31:0] list[];
    for (int p = 0; p < NUM_PORTS; p++) begin
      packet_words(time_now + 100, random_info(), words);
      list = new[12];
      foreach (list[i]) list[i] = (i < 8) ? words[i] : $urandom;
      drive(p, list, 3, 0);
      drive(p, list, 1, 0);
      drive(p, list, 7, 0);
      drive(p, list, 12, 0);
      drive(p, list, 9, 0);
      list[7] = list[7] | 32'h0001_0000;
      drive(p, list, 8, 0);
      list[7] = list[7] & 32'h0000_7FFF;
      drive(p, list, 8, 0);
      send_frame(p, time_now + 100);
    end
    drain("malformed packets");
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(expected_malformed[p] >= 6, "malformed cases not seen");
    end
  endtask

  task automatic mode_capture();
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] words[8];
      logic [31:0] list[];
      packet_words(time_now + 200, random_info(), words);
      list = new[8];
      foreach (list[i]) list[i] = words[i];
      fork
        drive(p, list, 8, 30);
        begin
          repeat (30) begin
            cfg[p*CFG_W+:2] = 2'($urandom_range(2));
            cfg[p*CFG_W+4+:3] = 3'($urandom_range(4));
            @(negedge clk);
          end
        end
      join
    end
    drain("mode capture");
  endtask

  // Launch exactly LEAD_MIN ahead is taken, one sample less is refused, in
  // every rate and modulation
  task automatic lead_boundary();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int log2f = 0; log2f <= 4; log2f++) begin
        int refused_before = expected_refused[p];
        cfg[p*CFG_W+:2] = 2'(log2f % 3);
        cfg[p*CFG_W+4+:3] = 3'(log2f);
        send_frame(p, time_now + lead_of(p));
        send_frame(p, time_now + lead_of(p) - 1);
        send_frame(p, time_now - 1000);
        send_frame(p, time_now + 64'h0000_0001_0000_0000);
        drain("launch against the minimum lead");
        check(expected_refused[p] == refused_before + 2,
              $sformatf("port %0d, LOG2F %0d: LEAD cases not refused as planned", p, log2f));
      end
    end
  endtask

  task automatic backpressure();
    for (int p = 0; p < NUM_PORTS; p++) ready_prob[p] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int accepted = 0;
      fork
        repeat (SLOTS + 1) send_frame(p, time_now + 500);
        begin
          idle(400);
        end
      join_any
      idle(10);
      check(!tready[p], $sformatf("port %0d: tready high with the queue full", p));
      check(held[p].size() == SLOTS, $sformatf("port %0d: %0d frames held, expected %0d", p,
                                                 held[p].size(), SLOTS));
      ready_prob[p] = 100;
      wait fork;
      ready_prob[p] = 0;
    end
    drain("backpressure");
  endtask

  task automatic all_ports_at_once();
    int first;
    grants.delete();
    for (int p = 0; p < NUM_PORTS; p++) ready_prob[p] = 0;
    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int port = p;
        fork
          send_frame(port, time_now + 1000);
        join_none
      end
      wait fork;
    end
    idle(NUM_PORTS * 2 * 90 + 20);
    check(grants.size() == 2 * NUM_PORTS, $sformatf("%0d encoder jobs, expected %0d",
                                                    grants.size(), 2 * NUM_PORTS));
    if (grants.size() > 0) first = grants[0];
    for (int i = 0; i < grants.size(); i++) begin
      check(grants[i] == (first + i) % NUM_PORTS,
            $sformatf("job %0d went to port %0d, expected %0d", i, grants[i],
                      (first + i) % NUM_PORTS));
    end
    drain("all ports at once");
  endtask

  task automatic disable_mid_traffic();
    int first_beat;
    for (int p = 0; p < NUM_PORTS; p++) ready_prob[p] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] words[8];
      logic [31:0] list[];
      automatic int port = p;
      send_frame(p, time_now + 500);
      send_frame(p, time_now + 500);
      packet_words(time_now + 500, random_info(), words);
      list = new[8];
      foreach (list[i]) list[i] = words[i];
      fork
        drive(port, list, 8, 0);
        begin
          idle(4);
          tx_enable[port] = 1'b0;
        end
      join
      idle(5);
      check(!tready[p], $sformatf("port %0d: tready high while disabled", p));
      tx_enable[p] = 1'b1;
      first_beat = beats[p];
      fork
        send_frame(p, time_now + 600);
        begin
          @(negedge clk);
          check(beats[p] == first_beat + 1,
                $sformatf("port %0d: no transfer in the first cycle after enable", p));
        end
      join
    end
    drain("disable in mid-traffic");
  endtask

  task automatic disable_during_job();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int jobs = grants.size();
      ready_prob[p] = 100;
      send_frame(p, time_now + 500);
      while (grants.size() == jobs) @(negedge clk);
      idle(10);
      tx_enable[p] = 1'b0;
      idle(2);
      tx_enable[p] = 1'b1;
      send_frame(p, time_now + 700);
      drain("disable during an encoder job");
    end
  endtask

  // One frame waits for the modulator, one is in the encoder and one is
  // being assembled when the set comes.
  task automatic time_set_every_stage();
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] words[8];
      logic [31:0] list[];
      int refused_before = expected_refused[p];
      int jobs;
      ready_prob[p] = 0;
      send_frame(p, time_now + 500);
      while (!frame_valid[p]) @(negedge clk);
      jobs = grants.size();
      send_frame(p, time_now + 500);
      while (grants.size() == jobs) @(negedge clk);
      packet_words(time_now + 500, random_info(), words);
      list = new[8];
      foreach (list[i]) list[i] = words[i];
      fork
        drive(p, list, 8, 0, 2, 10);
        begin
          idle(6);
          check(ingest[p].words == 3, $sformatf("port %0d: partial packet not in place", p));
          check(frame_valid[p], $sformatf("port %0d: no frame waiting", p));
          time_set(time_now + 5000);
        end
      join
      idle(2);
      check(expected_refused[p] == refused_before + 3,
            $sformatf("port %0d: time set refused %0d frames, expected 3", p,
                      expected_refused[p] - refused_before));
      send_frame(p, time_now + 500);
      drain("time set with frames in every stage");
    end
  endtask

  // Random traffic per port
  task automatic random_port(input int p, input int frames);
    for (int i = 0; i < frames; i++) begin
      int kind = $urandom_range(99);
      logic [31:0] words[8];
      logic [31:0] list[];
      packet_words(time_now + lead_of(p) + $urandom_range(2000) - 5, random_info(), words);
      list = new[10];
      foreach (list[i]) list[i] = (i < 8) ? words[i] : $urandom;
      if (!tx_enable[p]) begin
        idle(1);
        continue;
      end
      if ($urandom_range(99) < 20) begin
        cfg[p*CFG_W+:2] = 2'($urandom_range(2));
        cfg[p*CFG_W+4+:3] = 3'($urandom_range(4));
      end
      if (kind < 4) drive(p, list, $urandom_range(1, 7), 20);
      else if (kind < 7) drive(p, list, $urandom_range(9, 10), 20);
      else if (kind < 9) begin
        list[7] = list[7] | (32'h8000 << $urandom_range(16));
        drive(p, list, 8, 20);
      end else drive(p, list, 8, 20);
      if ($urandom_range(99) < 30) idle($urandom_range(100));
    end
  endtask

  int resets = 0;

  task automatic random_traffic(input int frames);
    int finished = 0;
    time_running = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) ready_prob[p] = $urandom_range(5, 60);
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        begin
          random_port(port, frames);
          finished++;
        end
      join_none
    end
    while (finished < NUM_PORTS) begin
      idle($urandom_range(200, 800));
      case ((resets == 0) ? 3 : $urandom_range(9))
        0, 1, 2: time_set(time_now + $urandom_range(1000));
        3: begin
          // Reset in mid-traffic; the drivers present their next word in the
          // first cycle after it
          rst = 1'b1;
          idle($urandom_range(1, 5));
          rst = 1'b0;
          resets++;
        end
        4, 5, 6: begin
          automatic int port = $urandom_range(NUM_PORTS - 1);
          tx_enable[port] = 1'b0;
          idle($urandom_range(1, 30));
          tx_enable[port] = 1'b1;
        end
        default: ;
      endcase
    end
    time_running = 1'b0;
    drain("random traffic");
    check(resets > 0, "no reset in mid-traffic");
  endtask

  string test = "directed";
  int    frames = 100;

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("outdir=%s", outdir));
    dump = $fopen({outdir, "/enc_dump.txt"}, "w");
    if (dump == 0) $fatal(1, "tb_txq: cannot open %s/enc_dump.txt", outdir);
    for (int p = 0; p < NUM_PORTS; p++) begin
      ready_prob[p] = 100;
      cfg[p*CFG_W+:CFG_W] = 128'h1001;
    end

    idle(4);
    rst = 1'b0;
    tx_enable = '1;

    if (test == "directed") begin
      // First transfer in the first cycle after reset
      for (int p = 0; p < NUM_PORTS; p++) send_frame(p, time_now + 300);
      drain("first transfer after reset");
      malformed_packets();
      mode_capture();
      lead_boundary();
      backpressure();
      all_ports_at_once();
      disable_mid_traffic();
      disable_during_job();
      time_set_every_stage();
    end else begin
      random_traffic(frames);
    end

    check(frames_out_total > 0, "no frame came out");
    $fdisplay(dump, "end %0d", frames_out_total);
    $fclose(dump);
    $display("tb_txq: %s, NUM_PORTS=%0d, %0d frames out, %0d resets in traffic, %0d checks, %0d errors",
             test, NUM_PORTS, frames_out_total, resets, checks, errors);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("tb_txq: port %0d: %0d frames, %0d malformed, %0d refused", p, frames_out[p],
               total_malformed[p] + seen_malformed[p], total_refused[p] + seen_refused[p]);
    end
    if (errors != 0) $error("tb_txq: failed");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_txq: watchdog expired");
  end

endmodule
