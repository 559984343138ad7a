// Header search alone on a stream that changes signal while the port waits out of lock

`include "cvt_defs.vh"

module tb_fsync_search;

  localparam POS_W = 9;
  localparam SYMBOL_CYCLES = 60;
  localparam RECOVERY_SLOTS = 12;
  localparam CLOSE_SYMBOLS = 13;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic             decide = 1'b0;
  logic [POS_W-1:0] slot_length = '0;
  logic [POS_W-1:0] phase_next = '0;
  logic             hit = 1'b0;
  logic             sign_i = 1'b0;
  logic             sign_q = 1'b0;
  logic             sign_q_last = 1'b0;
  logic             header = 1'b0;
  logic             lock_next = 1'b0;
  logic             search_next = 1'b0;

  wire              search_hit;
  wire              verify_due;
  wire              candidates_waiting;

  cvt_fsync_search #(
      .POS_W (POS_W),
      .MODE_W(`CVT_LOG2F_W + `CVT_MOD_W)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .mode              ('0),
      .decide            (decide),
      .bpsk              (1'b0),
      .slot_length       (slot_length),
      .locked            (1'b0),
      .lock_next         (lock_next),
      .search_next       (search_next),
      .hit               (hit),
      .hit_odd           (1'b0),
      .hit_shifted       (1'b0),
      .sign_i            (sign_i),
      .sign_q            (sign_q),
      .sign_q_last       (sign_q_last),
      .header            (header),
      .bar               (1'b0),
      .bar_phase         ('0),
      .phase_next        (phase_next),
      .search_hit        (search_hit),
      .verify_due        (verify_due),
      .candidates_waiting(candidates_waiting)
  );

  `include "tb_check.svh"

  string stream_file;
  int    fd;
  int    slot;
  int    true_phase;
  int    first_frame;
  int    deadline;
  int    symbol;
  int    lock_symbol;
  int    stream_hit;
  int    stream_i;
  int    stream_q;
  int    settled;

  initial begin
    if (!$value$plusargs("stream_file=%s", stream_file)) $fatal(1, "tb_fsync_search: no +stream_file");
    fd = $fopen(stream_file, "r");
    if (fd == 0) $fatal(1, "tb_fsync_search: cannot open %s", stream_file);
    if ($fscanf(fd, "%d %d %d", slot, true_phase, first_frame) != 3)
      $fatal(1, "tb_fsync_search: %s has no leading line", stream_file);
    slot_length = POS_W'(slot);

    // The first frame of the new signal closes a slot and 13 symbols after
    // its lock, and must be decoded within 12 slots of its arrival
    deadline = first_frame + (RECOVERY_SLOTS - 1) * slot - CLOSE_SYMBOLS;

    repeat (4) @(negedge clk);
    rst = 1'b0;
    lock_symbol = -1;
    symbol = 0;

    // One decision a symbol. A due candidate that the search lets verify
    // locks at the header found there once the loops have settled, and the
    // search restarts when nothing is found or waiting.
    while (lock_symbol < 0) begin
      if ($fscanf(fd, "%d %d %d %d", stream_hit, stream_i, stream_q, settled) != 4) break;
      repeat (SYMBOL_CYCLES - 2) @(negedge clk);
      hit = stream_hit[0];
      sign_q_last = sign_q;
      sign_i = stream_i[0];
      sign_q = stream_q[0];
      phase_next = POS_W'(symbol % slot);
      decide = 1'b1;
      #0;
      header = verify_due && search_hit && settled[0];
      lock_next = header;
      search_next = !header && !candidates_waiting && !search_hit;
      @(negedge clk);
      if (header) lock_symbol = symbol;
      decide = 1'b0;
      header = 1'b0;
      lock_next = 1'b0;
      search_next = 1'b0;
      symbol++;
    end
    $fclose(fd);

    check(lock_symbol >= 0, $sformatf("no lock in %0d symbols", symbol));
    if (lock_symbol >= 0) begin
      $display("tb_fsync_search: lock at symbol %0d, slot phase %0d", lock_symbol, lock_symbol % slot);
      check(lock_symbol % slot == true_phase, $sformatf(
            "lock at slot phase %0d, the new signal's header is at %0d", lock_symbol % slot, true_phase));
      check(lock_symbol <= deadline, $sformatf("lock at symbol %0d, after %0d", lock_symbol, deadline));
    end
    if (errors != 0) $fatal(1, "tb_fsync_search: %0d of %0d checks failed", errors, checks);
    $display("tb_fsync_search: PASS, %0d checks", checks);
    $finish;
  end

endmodule
