// FIFO wrapper: random push and pop against a queue model, several depths

module tb_common_fifo;

  localparam WIDTH = 16;
  localparam NUM_FIFOS = 6;
  localparam CYCLES = 20000;
  localparam WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [NUM_FIFOS-1:0] s_valid;
  logic [NUM_FIFOS-1:0] s_ready;
  logic [NUM_FIFOS-1:0] m_valid;
  logic [NUM_FIFOS-1:0] m_ready;
  logic [    WIDTH-1:0] s_data  [NUM_FIFOS];
  logic [    WIDTH-1:0] m_data  [NUM_FIFOS];
  int                   level   [NUM_FIFOS];
  int                   depth   [NUM_FIFOS];

  // Devices under test
  localparam int DEPTHS[NUM_FIFOS] = '{1, 2, 3, 4, 5, 12};

  for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_fifo
    wire [$clog2(DEPTHS[f]+1)-1:0] level_out;

    cvt_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTHS[f])
    ) u_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid[f]),
        .s_ready(s_ready[f]),
        .s_data (s_data[f]),
        .m_valid(m_valid[f]),
        .m_ready(m_ready[f]),
        .m_data (m_data[f]),
        .level  (level_out)
    );

    assign level[f] = int'(level_out);
    assign depth[f] = DEPTHS[f];
  end

  // Reference queues
  logic [WIDTH-1:0] model[NUM_FIFOS][$];
  `include "tb_check.svh"

  int pushes[NUM_FIFOS];
  int pops[NUM_FIFOS];
  int full_seen[NUM_FIFOS];
  int push_prob = 50;
  int pop_prob = 50;

  // Drive on the falling edge, check on the rising edge
  task automatic drive();
    for (int f = 0; f < NUM_FIFOS; f++) begin
      if (!s_valid[f] || s_ready[f]) begin
        s_valid[f] = ($urandom_range(99) < push_prob);
        s_data[f]  = WIDTH'($urandom);
      end
      m_ready[f] = ($urandom_range(99) < pop_prob);
    end
  endtask

  task automatic sample ();
    for (int f = 0; f < NUM_FIFOS; f++) begin
      check(level[f] == model[f].size(), $sformatf(
            "fifo %0d level %0d, model %0d", f, level[f], model[f].size()));
      check(m_valid[f] == (model[f].size() != 0), $sformatf(
            "fifo %0d m_valid %0b with %0d held", f, m_valid[f], model[f].size()));
      check(s_ready[f] == (model[f].size() < depth[f]), $sformatf(
            "fifo %0d s_ready %0b with %0d held", f, s_ready[f], model[f].size()));
      if (model[f].size() == depth[f]) full_seen[f]++;
      if (m_valid[f] && m_ready[f]) begin
        check(m_data[f] == model[f][0], $sformatf(
              "fifo %0d popped %h, expected %h", f, m_data[f], model[f][0]));
        void'(model[f].pop_front());
        pops[f]++;
      end
      if (s_valid[f] && s_ready[f]) begin
        model[f].push_back(s_data[f]);
        pushes[f]++;
      end
    end
  endtask

  task automatic run(input int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (c % 500 == 0) begin
        push_prob = $urandom_range(10, 95);
        pop_prob  = $urandom_range(10, 95);
      end
      drive();
      @(posedge clk);
      sample ();
    end
  endtask

  // Reset with the queues busy: nothing may be taken or offered in that cycle
  task automatic reset_in_traffic();
    @(negedge clk);
    drive();
    rst = 1'b1;
    @(posedge clk);
    for (int f = 0; f < NUM_FIFOS; f++) begin
      check(!s_ready[f] && !m_valid[f], $sformatf("fifo %0d handshake open in reset", f));
      model[f].delete();
    end
    @(negedge clk);
    rst = 1'b0;
    drive();
    for (int f = 0; f < NUM_FIFOS; f++) s_valid[f] = 1'b1;
    @(posedge clk);
    for (int f = 0; f < NUM_FIFOS; f++) begin
      check(s_ready[f], $sformatf("fifo %0d not ready in the first cycle after reset", f));
    end
    sample ();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    s_valid = '0;
    m_ready = '0;
    for (int f = 0; f < NUM_FIFOS; f++) s_data[f] = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    run(CYCLES / 2);
    reset_in_traffic();
    run(CYCLES / 2);

    for (int f = 0; f < NUM_FIFOS; f++) begin
      check(pushes[f] > 1000 && pops[f] > 1000, $sformatf(
            "fifo %0d saw only %0d pushes, %0d pops", f, pushes[f], pops[f]));
      check(full_seen[f] > 0, $sformatf("fifo %0d never filled", f));
    end
    if (errors != 0) $fatal(1, "tb_common_fifo: %0d of %0d checks failed", errors, checks);
    $display("tb_common_fifo: PASS, %0d checks", checks);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_common_fifo: watchdog expired");
  end

endmodule
