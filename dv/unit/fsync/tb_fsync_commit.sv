// Frame synchronization across a mode commit taken in lock at a frame end

`include "cvt_defs.vh"

module tb_fsync_commit;

  localparam SYMBOL_CYCLES = 60;
  localparam WATCHDOG = 2000000;
  localparam SLOT_BPSK = 269;
  localparam SLOT_QPSK = 141;
  localparam AMPLITUDE_BPSK = 16170;
  localparam AMPLITUDE_QPSK = 11180;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                     enable = 1'b0;
  logic [   `CVT_CFG_W-1:0] cfg = '0;
  logic [  `CVT_TIME_W-1:0] time_now = '0;
  logic                     result_queued = 1'b0;
  logic                     result_valid = 1'b0;
  logic                     result_ok = 1'b0;
  logic                     s_valid = 1'b0;
  logic [`CVT_SAMPLE_W-1:0] s_i = '0;
  logic [`CVT_SAMPLE_W-1:0] s_q = '0;
  logic [   `CVT_TAG_W-1:0] s_tag = '0;

  wire                      frame_start;
  wire                      frame_end;
  wire                      frame_abort;
  wire                      frame_boundary;
  wire  [  `CVT_LOCK_W-1:0] lock_state;
  wire                      ev_loss;
  wire                      ev_discard;
  wire                      restart_request;

  // Loops settle 512 symbols after the enable, a restart or a loss of lock
  logic [              9:0] settle_symbols = '0;
  wire                      loops_settled = (settle_symbols == 10'd512);

  always @(posedge clk) begin
    if (rst || !enable || restart_request || ev_loss) settle_symbols <= '0;
    else if (s_valid && !loops_settled) settle_symbols <= settle_symbols + 1'b1;
  end

  always @(posedge clk) time_now <= time_now + 1'b1;

  cvt_fsync u_dut (
      .clk               (clk),
      .rst               (rst),
      .enable            (enable),
      .cfg               (cfg),
      .time_now          (time_now),
      .time_set_event    (1'b0),
      .result_queued     (result_queued),
      .result_valid      (result_valid),
      .result_ok         (result_ok),
      .loops_restart     (restart_request),
      .loops_restart_next(1'b0),
      .acquire_start     (1'b0),
      .loops_settled     (loops_settled),
      .signal_present    (1'b1),
      .timing_steady     (1'b1),
      .s_valid           (s_valid),
      .s_i               (s_i),
      .s_q               (s_q),
      .s_tag_i           (s_tag),
      .s_frac_i          (16'd0),
      .s_tag_q           (s_tag),
      .s_frac_q          (16'd0),
      .sym_valid         (),
      .sym_i             (),
      .sym_q             (),
      .sym_index         (),
      .frame_start       (frame_start),
      .frame_stamp       (),
      .frame_tset        (),
      .frame_drift       (),
      .frame_end         (frame_end),
      .frame_unconf      (),
      .frame_evm_err     (),
      .frame_evm_ref     (),
      .frame_abort       (frame_abort),
      .frame_boundary    (frame_boundary),
      .lock_state        (lock_state),
      .ev_frame          (),
      .ev_loss           (ev_loss),
      .ev_discard        (ev_discard),
      .restart_request   (restart_request)
  );

  `include "tb_check.svh"

  // Scenario
  int mod_to;
  int log2f_to;
  int first_symbol;
  int commit_frame;
  int new_phase;
  int fail_delay;
  bit old_fail;
  int rival_copy;
  int new_frames;

  // Received stream, one entry per symbol: rails, whether it ends a header
  // of the new mode, and whether it starts one
  int rx_i[$];
  int rx_q[$];
  bit rx_new_header_end[$];
  bit rx_new_header_first[$];
  bit rx_new[$];

  function automatic int random_sign();
    return $urandom_range(1) ? 1 : -1;
  endfunction

  // BPSK frames from symbol first_symbol of frame 0, the closing idle
  // header after the payload of commit_frame, a short gap and then frames of
  // the new mode. With the default first_symbol the slot phase of the BPSK
  // headers is 250, and the phase wraps to 0 at the first symbol after the
  // commit, so the headers of the new mode end at phase new_phase. With
  // first_symbol 150 the BPSK headers are at phase 132, the phase runs on
  // from 119 at the commit, and new_phase 153 puts the new headers at 132.
  int commit_symbol;

  task automatic build();
    int gap;
    for (int f = 0; f <= commit_frame; f++)
      for (int k = (f == 0) ? first_symbol : 0; k < SLOT_BPSK; k++) begin
        bit copy = (f == commit_frame) && rival_copy >= 0 && k >= rival_copy && k < rival_copy + 13;
        int value;
        if (k < 13) value = header_symbol(k, 1'b0);
        else if (copy) value = header_symbol(k - rival_copy, 1'b0);
        else value = random_sign();
        rx_i.push_back(value * AMPLITUDE_BPSK);
        rx_q.push_back(0);
        rx_new.push_back(1'b0);
        rx_new_header_end.push_back(1'b0);
        rx_new_header_first.push_back(1'b0);
      end
    // The last payload symbol of commit_frame
    commit_symbol = rx_i.size() - 1;
    for (int k = 0; k < 13; k++) begin
      rx_i.push_back(header_symbol(k, 1'b1) * AMPLITUDE_BPSK);
      rx_q.push_back(0);
      rx_new.push_back(1'b0);
      rx_new_header_end.push_back(1'b0);
      rx_new_header_first.push_back(1'b0);
    end
    gap = new_phase - 12 - 13;
    if (gap < 0) gap += SLOT_QPSK;
    for (int k = 0; k < gap; k++) begin
      rx_i.push_back(random_sign() * AMPLITUDE_QPSK / 8);
      rx_q.push_back(random_sign() * AMPLITUDE_QPSK / 8);
      rx_new.push_back(1'b0);
      rx_new_header_end.push_back(1'b0);
      rx_new_header_first.push_back(1'b0);
    end
    for (int f = 0; f < new_frames; f++)
      for (int k = 0; k < SLOT_QPSK; k++) begin
        int value_i = (k < 13) ? header_symbol(k, 1'b0) : random_sign();
        int value_q = (k < 13) ? value_i : random_sign();
        rx_i.push_back(value_i * AMPLITUDE_QPSK);
        rx_q.push_back(value_q * AMPLITUDE_QPSK);
        rx_new.push_back(1'b1);
        rx_new_header_end.push_back(k == 12);
        rx_new_header_first.push_back(k == 0);
      end
  endtask

  // Driver
  int driven = -1;
  int first_new_cycle = -1;
  int first_new_end_cycle = -1;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Header code and decoder. With old_fail the frames taken before the
  // commit fail, so the old lock decodes nothing.
  `include "tb_fsync_common.svh"

  task automatic drive_stream();
    for (int k = 0; k < rx_i.size(); k++) begin
      @(negedge clk);
      if (rx_new_header_first[k] && first_new_cycle < 0) first_new_cycle = cycle;
      if (rx_new_header_end[k] && first_new_end_cycle < 0) first_new_end_cycle = cycle;
      s_valid = 1'b1;
      s_i     = 16'(rx_i[k]);
      s_q     = 16'(rx_q[k]);
      s_tag   = 32'(k);
      driven  = k;
      @(negedge clk);
      s_valid = 1'b0;
      repeat (SYMBOL_CYCLES - 2) @(negedge clk);
    end
  endtask

  // The receive port takes a pending commit at the frame boundary pulse in
  // lock, and the unit sees the new mode from the next cycle
  int commit_cycle = -1;
  bit committed = 1'b0;

  always @(posedge clk) begin
    if (!rst && enable && frame_boundary && !committed && driven == commit_symbol) begin
      committed <= 1'b1;
      commit_cycle <= cycle;
      check(lock_state == `CVT_LOCK_LOCKED, "commit not taken in lock");
      // The copy in the last BPSK payload is followed as a rival at the
      // commit, at BPSK slot phase 181
      if (rival_copy >= 0)
        check(u_dut.rival_valid_reg && u_dut.rival_phase_reg == 9'd181, $sformatf(
              "rival at phase %0d (valid %0b) at the commit, expected the copy at 181",
              u_dut.rival_phase_reg,
              u_dut.rival_valid_reg
              ));
      cfg[`CVT_CFG_MOD]   <= 2'(mod_to);
      cfg[`CVT_CFG_LOG2F] <= 3'(log2f_to);
    end
  end

  // Results after fail_delay cycles
  bit current_new = 1'b0;

  always @(posedge clk) begin
    if (!rst && enable) begin
      if (frame_start) current_new <= rx_new[driven] && rx_new_header_end[driven];
      if (frame_end) begin
        queue_pending <= 1'b1;
        result_due.push_back(cycle + fail_delay);
        result_good.push_back(current_new || !old_fail);
      end
    end
  end

  // Losses, and the first lock after the loss that follows the commit
  int losses = 0;
  int discards = 0;
  int loss_cycle = -1;
  int relock_cycle = -1;
  bit relock_true = 1'b0;
  logic [`CVT_LOCK_W-1:0] last_lock_state = `CVT_LOCK_SEARCH;

  always @(posedge clk) begin
    if (!rst && enable) begin
      if (ev_loss) begin
        losses++;
        if (committed && loss_cycle < 0) begin
          loss_cycle = cycle;
          $display("tb_fsync_commit: loss at symbol %0d, %0d symbols after the commit", driven,
                   (cycle - commit_cycle) / SYMBOL_CYCLES);
        end
      end
      if (loss_cycle >= 0 && relock_cycle < 0 && lock_state == `CVT_LOCK_LOCKED &&
          last_lock_state != `CVT_LOCK_LOCKED) begin
        relock_cycle = cycle;
        relock_true  = rx_new[driven] && rx_new_header_end[driven];
      end
      if (ev_discard) discards++;
    end
    last_lock_state <= lock_state;
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("mod_to=%d", mod_to)) mod_to = 1;
    if (!$value$plusargs("log2f_to=%d", log2f_to)) log2f_to = 0;
    if (!$value$plusargs("first_symbol=%d", first_symbol)) first_symbol = 32;
    if (!$value$plusargs("commit_frame=%d", commit_frame)) commit_frame = 6;
    if (!$value$plusargs("new_phase=%d", new_phase)) new_phase = 50;
    if (!$value$plusargs("fail_delay=%d", fail_delay)) fail_delay = 300 * SYMBOL_CYCLES;
    if (!$value$plusargs("new_frames=%d", new_frames)) new_frames = 16;
    if (!$value$plusargs("old_fail=%d", old_fail)) old_fail = 1'b1;
    if (!$value$plusargs("rival_copy=%d", rival_copy)) rival_copy = -1;
    cfg[`CVT_CFG_MOD]   = `CVT_MOD_BPSK;
    cfg[`CVT_CFG_LOG2F] = 3'd0;
    build();

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    enable = 1'b1;
    drive_stream();
    repeat (100) @(negedge clk);

    // The scenario: a lock takes the commit at a frame end and ends before
    // any header of the new mode is found in lock. With old_fail its frames
    // all failed, and the result of the last one closed is the fourth
    // failure. With a rival copy the old rival position lies past the new
    // slot, so it is dropped within a slot, and the headers of the new
    // stream, all outside the lock's window, are a rival grid that ends the
    // lock at the fourth of them in a row, the fifth header at the latest.
    check(committed, "no commit taken");
    if (rival_copy >= 0)
      check(
          loss_cycle >= 0 && first_new_end_cycle >= 0 &&
            loss_cycle - first_new_end_cycle <= (4 * SLOT_QPSK + 1) * SYMBOL_CYCLES,
          $sformatf(
          "loss %0d symbols after the first header of the new mode, limit %0d",
          (loss_cycle - first_new_end_cycle) / SYMBOL_CYCLES,
          4 * SLOT_QPSK + 1
          ));
    check(discards == 0, $sformatf("%0d frames discarded without a turned header", discards));
    check(losses == 1 && loss_cycle >= 0, $sformatf(
          "%0d losses, expected one after the commit", losses));

    // The bar after four failures covers the lock's header position, up to
    // two symbols either side, for four slots. A header anywhere else is
    // searched as usual, so the stream of the new mode is verified one slot
    // after the first header that the bar and the 512-symbol wait let through.
    check(relock_cycle >= 0 && relock_true, "no lock on the stream of the new mode");
    check(relock_cycle >= 0 && relock_cycle - loss_cycle <= 6 * SLOT_QPSK * SYMBOL_CYCLES,
          $sformatf(
          "lock %0d symbols after the loss, limit %0d",
          (relock_cycle - loss_cycle) / SYMBOL_CYCLES,
          6 * SLOT_QPSK
          ));

    // Recovery: the first good result within 12 slots of the first frame of
    // the new stream
    check(
        first_good_cycle >= 0 && first_new_cycle >= 0 &&
          first_good_cycle - first_new_cycle <= 12 * SLOT_QPSK * SYMBOL_CYCLES,
        $sformatf(
        "first good result %0d cycles after the first frame of the new mode, limit %0d",
        first_good_cycle - first_new_cycle,
        12 * SLOT_QPSK * SYMBOL_CYCLES
        ));

    if (errors != 0) $fatal(1, "tb_fsync_commit: %0d of %0d checks failed", errors, checks);
    $display(
        "tb_fsync_commit: PASS, %0d checks, loss %0d symbols after the commit, lock %0d after the loss",
        checks, (loss_cycle - commit_cycle) / SYMBOL_CYCLES,
        (relock_cycle - loss_cycle) / SYMBOL_CYCLES);
    $finish;
  end

  initial begin
    #(WATCHDOG);
    $fatal(1, "tb_fsync_commit: watchdog expired");
  end

endmodule
