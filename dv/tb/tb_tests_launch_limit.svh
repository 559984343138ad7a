// New-stream limit with several frames queued behind the old stream's tail

bit limit_watch = 1'b0;
longint limit_tready_low = 0;

always @(posedge clk) begin
  if (limit_watch && !rst && s_axis_tx_tready[0] !== 1'b1) limit_tready_low++;
end

// A QPSK frame at F = 1 is on the air when the old stream is ended by a transmit
// disable and enable, by a time set, or by frames of another mode (BPSK at F = 1).
// Three frames follow at once, launched at lim - 5, lim and lim + one slot, with
// lim = E + FLUSH + LEAD. The first fails the limit and must be refused as soon as
// it reaches the head of the queue, well before E, and the other two must leave on
// their samples. Once the first is refused only two places are held, so tready must
// stay high through the tail.
task automatic test_launch_limit_queue();
  /*verilator no_inline_task*/
  longint slot, first, first_index, stream_end, limit, taken;
  int sent_before, refused_before, sent, refused;
  cvt_tb_frame frame;
  string cause;
  watchdog_cycles = 4_000_000;
  reset_dut();
  channels_on = 1'b0;
  for (int round = 0; round < 3; round++) begin
    cause = (round == 0) ? "transmit disable and enable" : (round == 1) ? "time set" : "mode change";
    configure_port(0, MOD_QPSK, 0);
    slot = slot_length(MOD_QPSK, 0);
    read_counter(0, PREG_TX_SENT, sent_before);
    read_counter(0, PREG_TX_REFUSED, refused_before);
    enable_port(0, 1'b1, 1'b0);
    first = launch_ahead(0, 2);
    queue_stream(0, 1, first);
    wait_source_empty(0);
    first_index = index_of_time(first);

    // End the stream while its only data frame is on the air
    wait_index(first_index + 8);
    if (round == 0) begin
      enable_port(0, 1'b0, 1'b0, 1'b0);
      enable_port(0, 1'b1, 1'b0);
    end else if (round == 1) begin
      set_time(tb_time + 250_000);
    end else begin
      configure_port(0, MOD_BPSK, 0);
    end
    check(strobe_index < first_index + slot / 4, $sformatf("%s: the old stream ended late, at sample %0d", cause,
                                                           strobe_index - first_index));
    stream_end = first_index + slot + time_offset;
    limit = stream_end + flush_of(MOD_QPSK, 0) + lead_of(tx_mode[0], 0);
    slot = slot_length(tx_mode[0], 0);

    frame = refused_frame(0);
    frame.launch = limit - 5;
    queue_frame(frame);
    queue_frame(new_frame(0, limit));
    queue_frame(new_frame(0, limit + slot));
    wait_source_empty(0);
    taken = strobe_index;
    $display("tb_top: %s: three frames taken %0d samples before E = %0d, limit %0d", cause,
             index_of_time(stream_end) - taken, stream_end, limit);

    // The refusal comes at the head of the queue, and from then on two places are free
    wait_index(taken + 64);
    limit_tready_low = 0;
    limit_watch = 1'b1;
    wait_index(index_of_time(stream_end) - 64);
    read_counter(0, PREG_TX_REFUSED, refused);
    check(refused == refused_before + 1,
          $sformatf("%s: TX_REFUSED rose by %0d, expected 1, for the frame at lim - 5 %0d samples after it was taken and 64 before E",
                    cause, refused - refused_before, strobe_index - taken));
    wait_index(index_of_time(stream_end) + flush_of(MOD_QPSK, 0) + 2);
    limit_watch = 1'b0;
    check(limit_tready_low == 0,
          $sformatf("%s: tready low on %0d cycles between 64 samples after the third frame and the end of the old stream's tail",
                    cause, limit_tready_low));

    // Both frames that meet the limit leave on their samples, which the DAC monitor checks
    wait_index(index_of_time(limit) + 2 * slot + 64);
    read_counter(0, PREG_TX_SENT, sent);
    read_counter(0, PREG_TX_REFUSED, refused);
    check(sent == sent_before + 3 && refused == refused_before + 1,
          $sformatf("%s: TX_SENT +%0d and TX_REFUSED +%0d, expected +3 (the frame before the end and the two at the limit) and +1",
                    cause, sent - sent_before, refused - refused_before));
    check(dac_monitor[0].pending_frames() == 0,
          $sformatf("%s: %0d frames not yet seen at the DAC", cause, dac_monitor[0].pending_frames()));
    enable_port(0, 1'b0, 1'b0);
    wait_samples(8);
  end
  check_port_counters(0, 1'b0);
endtask
