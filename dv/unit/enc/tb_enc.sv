// Shared encoder: corner and random payloads, syndrome check and dump for the model

module tb_enc;

  `include "tb_code.svh"

  localparam WATCHDOG = 400000;
  localparam LATENCY = 83;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                s_valid = 1'b0;
  logic                s_ready;
  logic [  INFO_W-1:0] s_info = '0;
  logic [         1:0] s_tag = '0;
  logic                m_valid;
  logic [PARITY_W-1:0] m_parity;
  logic [         1:0] m_tag;

  cvt_enc u_dut (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_info  (s_info),
      .s_tag   (s_tag),
      .m_valid (m_valid),
      .m_parity(m_parity),
      .m_tag   (m_tag)
  );

  `include "tb_check.svh"

  int frames = 200;
  int gap_prob = 30;
  int dump;
  string outdir = ".";
  string test = "random";
  int expected_done = 0;

  // Jobs in flight
  typedef struct {
    logic [INFO_W-1:0] info;
    logic [1:0]        tag;
    longint            start;
  } job_t;

  job_t   pending[$];
  job_t   stimulus[$];
  longint cycle = 0;
  longint latency_max = 0;
  longint last_accept = 0;
  longint accept_gap_sum = 0;
  int     accept_gap_count = 0;
  bit     measure = 1'b0;
  int     done_count = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Results
  always @(posedge clk) begin
    if (!rst && m_valid) begin
      job_t job;
      logic [CODE_N-1:0] word;
      check(pending.size() > 0, "result without a job");
      if (pending.size() > 0) begin
        job = pending.pop_front();
        word = {m_parity, job.info};
        check(m_tag == job.tag, $sformatf("tag %0d, expected %0d", m_tag, job.tag));
        check(syndrome_zero(word), $sformatf("nonzero syndrome for info %h", job.info));
        if (cycle - job.start > latency_max) latency_max = cycle - job.start;
        $fdisplay(dump, "%044h %020h", job.info, m_parity);
        done_count++;
      end
    end
  end

  // Input side
  always @(posedge clk) begin
    if (!rst && s_valid && s_ready) begin
      job_t job;
      job.info  = s_info;
      job.tag   = s_tag;
      job.start = cycle;
      pending.push_back(job);
      if (measure) begin
        accept_gap_sum += cycle - last_accept;
        accept_gap_count++;
      end
      last_accept = cycle;
    end
  end

  // Inputs change at the falling edge
  // s_ready is read at the rising edge, as the encoder sees it, because a
  // reset released in the same falling edge has not reached it yet.
  task automatic send(input logic [INFO_W-1:0] info, input bit no_gap);
    if (!no_gap && ($urandom_range(99) < gap_prob)) begin
      repeat ($urandom_range(1, 100)) @(negedge clk);
    end
    s_valid = 1'b1;
    s_info  = info;
    s_tag   = 2'($urandom);
    do @(posedge clk); while (!s_ready);
    @(negedge clk);
    s_valid = 1'b0;
  endtask

  real per_frame;

  initial begin
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("outdir=%s", outdir));
    void'($value$plusargs("test=%s", test));
    dump = $fopen({outdir, "/enc_dump.txt"}, "w");
    if (dump == 0) $fatal(1, "tb_enc: cannot open %s/enc_dump.txt", outdir);

    repeat (4) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);

    if (test == "reset") begin
      reset_sweep();
    end else begin
      random_run();
    end
    while (pending.size() != 0) @(negedge clk);
    repeat (LATENCY + 10) @(negedge clk);

    check(done_count == expected_done, $sformatf("%0d results for %0d jobs", done_count, expected_done));
    $fdisplay(dump, "end %0d", done_count);
    $fclose(dump);
    $display("tb_enc: %0d frames, %0d checks, %0d errors", done_count, checks, errors);
    if (errors != 0) $error("tb_enc: failed");
    $finish;
  end

  task automatic random_run();
    // Corners
    send('0, 1'b0);
    send('1, 1'b0);
    for (int i = 0; i < INFO_W; i++) send(INFO_W'(1) << i, 1'b1);

    // Back-to-back run for the frame rate
    send(random_info(), 1'b1);
    measure = 1'b1;
    for (int i = 0; i < 19; i++) send(random_info(), 1'b1);
    measure = 1'b0;

    // Random payloads with random gaps
    for (int i = 0; i < frames; i++) send(random_info(), 1'b0);
    while (pending.size() != 0) @(negedge clk);
    expected_done = 2 + INFO_W + 20 + frames;

    per_frame = real'(accept_gap_sum) / accept_gap_count;
    $display("tb_enc: %0.1f cycles per frame back to back, %0d cycles from accept to result",
             per_frame, latency_max);
    check(per_frame <= 90.0, "frame rate below the 90-cycle target");
  endtask

  // Reset at every cycle of a job, held one to three cycles
  // A job cut by reset must never return, and one that returned before the
  // reset is counted. The next job may start in the first cycle out of reset.
  task automatic reset_sweep();
    for (int length = 1; length <= 3; length++) begin
      for (int offset = 0; offset <= LATENCY + 2; offset++) begin
        send(random_info(), 1'b1);
        repeat (offset) @(negedge clk);
        check((pending.size() == 0) == (offset >= LATENCY),
              $sformatf("job with reset %0d cycles after it %s", offset,
                        pending.size() == 0 ? "returned early" : "has not returned"));
        if (pending.size() == 0) expected_done++;
        pending.delete();

        rst = 1'b1;
        repeat (length) @(negedge clk);
        rst = 1'b0;
        repeat ($urandom_range(3)) @(negedge clk);
      end
    end

    // Normal traffic afterwards
    for (int i = 0; i < frames; i++) send(random_info(), 1'b0);
    while (pending.size() != 0) @(negedge clk);
    expected_done += frames;
  endtask

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_enc: watchdog expired");
  end

endmodule
