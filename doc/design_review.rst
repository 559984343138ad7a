Design review
=============

The plan was reviewed twice before its RTL was written, by reviewers who had no
part in it. Each row is a case that broke the plan, what we changed, and the
tests that cover it now. The known-issues list in the verification plan says
which of these tests still fail.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 8 40 40 24

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - 1
     - high
     - A compare channel that fired only on equality stayed armed for good after a
       time set past its value, a launch minus LEAD that was negative after reset,
       or a load that met the strobe. The queue then filled with nothing sent and
       nothing counted.
     - The channel evaluates the signed difference at every strobe, fires on zero
       and reports late on negative. A disable or a time set clears it.
     - tbase_directed, mod_tbase_launch, mod_tbase_timeset, tb_launch_armed,
       tb_launch_one_ahead
   * - 2
     - high
     - A transmit mode change waited for an idle modulator, so a frame armed under
       one F left late under another, and back-to-back traffic never let the
       change apply.
     - The mode is captured with each frame at ingest and the modulator switches
       with the frame that carries a new one. A commit bit applies a multi-word
       mode at once.
     - mod_mode, txq_directed, regs_random, tb_mode_change
   * - 3
     - high
     - Launches at arbitrary samples broke the receiver's slot-based lock and
       corrupted the previous frame's tail.
     - A continuous stream on a fixed grid, with idle frames in empty slots. A
       frame off the grid is refused.
     - mod_refuse, mod_off_grid, mod_random, tb_tx_launch, tb_idle_gaps
   * - 4
     - high
     - An LLR slot abandoned half written was never freed, and a slot refilled
       during decoding gave the packet the next frame's timestamp and sequence
       number.
     - Slots are free, filling, queued or decoding. An abandoned slot is released
       and the decoder copies the metadata when it loads a frame.
     - dec_slots, dec_reset, tb_reset_halves, tb_backpressure
   * - 5
     - high
     - With OQPSK locked at 90 or 270 degrees the in-phase header arrives on the
       quadrature interpolants, half a symbol from the stamped tag.
     - The timing unit hands on both rails' tags, and the frame synchronizer stamps
       from the rail that carries the transmitter's in-phase header.
     - fsync_oqpsk_r0 to fsync_oqpsk_r3, tim_oqpsk, tb_oqpsk_phases
   * - 6
     - high
     - The Luise estimator at 1 to 3-sample lags is biased and noisy through the
       matched filter's correlated noise, so a 1% offset could not be acquired.
     - Symbol-spaced lags, M = 10, chosen on the floating-point model.
     - model_luise, cfc_offset, cfc_loop
   * - 7
     - high
     - The zero-crossing detector ahead of the phase loop has a carrier-phase
       dependent S-curve and locks off the symbol centre.
     - The phase loop closes ahead of the timing loop.
     - tim_lock, ffc_lock, tb_static_phase
   * - 8
     - medium
     - A time set during reception moved the timestamps of frames tagged before it.
     - Such frames carry the TSET flag, and a time set refuses queued transmit
       frames.
     - fsync_qpsk_r0 (time set during a header), tb_tset_rx

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 8 40 40 24

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - 1
     - high
     - Coded bits were not whitened, so an all-zero payload gave identical
       payload symbols. DC removal then took out most of the signal and the timing
       detector saw few transitions.
     - Coded bits are whitened with PN9 before mapping, and the demapper flips the
       LLR signs back.
     - model_code, mod_launch, demap_random, tb_zero_payload
   * - 2
     - high
     - A mode change to a larger F was accepted with the old mode's spacing, so the
       new mode's longer LEAD cut off the old frame.
     - The new frame must launch so that its launch minus the new mode's LEAD is at
       or after the old stream's last data frame's end plus the old mode's flush.
     - mod_mode (the exact case), tb_mode_change
   * - 3
     - medium
     - A repeated payload that contains the Barker pattern could hold frame sync in
       a false lock forever.
     - Four syndrome failures in a row return the port to search, and the failed
       header position is barred from the next search for four slots.
     - fsync_beacon_qpsk, fsync_beacon_oqpsk, fsync_beacon_bpsk
   * - 4
     - medium
     - Disabling a transmit half left its job in the shared encoder, which later
       filled the re-enabled queue with a flushed frame.
     - The job is marked cancelled and its result discarded, even if the half was
       enabled again meanwhile.
     - txq_directed, txq_random
   * - 5
     - medium
     - A time set backwards left queued frames waiting for hours behind an armed or
       streaming launch.
     - A time set refuses and counts every frame accepted under the old time and
       clears the compare channel.
     - txq_directed, tbase_directed, mod_timeset, mod_tbase_timeset

Third review
------------

The changes to the receive rules and the converter timing (decoder results
reported to the frame synchronizer, frames closed at the next header, the held
rotation, the restart on a loss, the recovery bound, the registered converter
inputs and the coarse loop's line test) were reviewed from the specification and
the design descriptions alone, by a reviewer who had no part in them.

.. list-table::
   :header-rows: 1
   :widths: 4 8 40 40 24

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - 1
     - high
     - A port that has not locked cannot lose lock, so nothing restarted its
       coarse loop. The loop acquired a signal at +2% of the symbol rate, that
       signal stopped before lock, and a clean signal at -1% of the same power
       was never decoded, because the residual turned every header by 140
       degrees and no header reached the search threshold.
     - A port not locked within three slots after its lock wait pulses the same
       restart as a loss, which clears the coarse word and starts a new wait. It
       is not counted as a loss.
     - fsync_dark_restart_qpsk, fsync_dark_restart_oqpsk, tb_rec_unlocked_far
   * - 2
     - medium
     - Locked on a false header, with the first true header up to one slot
       after the wait and a decoder lag of 0.8 slot (large build, three other
       ports busy), the first good packet can leave 12.2 slots after the clean
       signal starts, against a bound of 12.
     - No fault. The estimate took both decoder lags at 0.8 slot, but a job
       of 16 iterations takes 0.2 slot, so the lags are at most 0.8 and 0.62
       slot, and they cannot both be at their maximum. With the coarse
       loop's three acquisition blocks inside the 512-symbol lock wait,
       every term at its maximum gives 11.84 slots. The case measures 9.40
       slots with the true header 0.94 slot after the wait in
       tb_rec_barker_late_true, and 9.69 slots in
       tb_rec_barker_payload_busy (large build, seed 7, receive back end
       description, Recovery).
     - tb_rec_barker_late_true (large build, three other ports busy),
       tb_rec_barker_payload_busy, tb_rec_barker_payload
   * - 3
     - medium
     - A receive disable during the 13 symbols in which a complete frame waits
       for its next header lost the frame, where the specification said it was
       delivered.
     - The specification now calls a frame complete only once it is closed at
       the next header position. A disable abandons a waiting frame and its
       sequence-number gap is listed.
     - tb_reset_halves (a disable in mid-frame, not at this position)
   * - 4
     - medium
     - A frame taken one to four cycles before a time set could leave its
       compare value loaded in the new time base.
     - No fault. The load requires the held frame and is blocked in the cycle of
       the time set, and the held frame is refused in that cycle.
     - mod_tbase_timeset_take
   * - 5
     - low
     - Failures were counted in header order, but a discard counted when it was
       made, so the two rules disagreed when a good result was still pending.
     - The specification states one order for the failure count's events.
     - fsync_fail_runs_qpsk, fsync_fail_runs_oqpsk
   * - 6
     - low
     - The specification did not say whether the frame of the header that
       brings the fourth failure is received in lock.
     - The specification now says what happens to that frame.
     - none
   * - 7
     - low
     - "End of a frame" for a mode commit became ambiguous once frames close at
       the next header.
     - None yet. The commit is taken at the last payload position.
     - tb_commit_rx
   * - 8
     - low
     - The specification does not say where the 12-slot recovery count starts
       after a reset or a receive enable.
     - None yet. The recovery tests count from the first slot after the lock
       wait.
     - none
   * - 9
     - low
     - The specification does not say what the plant delay of an arrival is
       measured from, now that a DAC sample appears one edge after its strobe.
     - None yet. The testbench counts the delay from the DAC sample index.
     - range runs
   * - 10
     - low
     - The design descriptions disagreed on the loops' gears during the lock
       wait, and the first review named 12 lags where the design uses 10.
     - Both texts now follow the synchronization design.
     - none
   * - 11
     - high
     - A frame before a missing header was delivered with an unconfirmed
       rotation, so a 180 degree slip just after its header, followed by a
       missing header, delivered the complement of the payload with SYN_OK.
     - A frame waits across one missing header for a later found header that
       confirms its rotation, or for a missing header split by a half turn
       whose first symbols still show it. At the second missing header in a
       row it is handed on unconfirmed, so that the last frame of a stream is
       still delivered. Residual: a slip just after the header of a frame
       followed by two or more missing headers, the last frame of every
       stream included, still delivers the complement with SYN_OK.
     - tb_rec_slip_missing_header, tb_rec_slip_last_frame (fails on the
       residual), tb_rec_missing_headers, tb_tset_rx, tb_rec_slip180,
       fsync_slip_miss_qpsk, fsync_slip_miss_bpsk, fsync_slip_miss2_oqpsk,
       fsync_slip_miss3_qpsk, fsync_split_qpsk, fsync_split_oqpsk,
       fsync_split_bpsk
   * - 12
     - high
     - A repeated payload that carries the idle header at one place locked
       frame synchronization on it for good. An idle header starts no frame,
       so no decoder result ended the lock, and no true frame was received,
       against the recovery bound.
     - While the lock finds no data header, the port follows one rival
       position that holds a header at 25 of 26 rail values (13 of 13 for
       BPSK). Four such headers in a row return the port to search as a loss
       of lock, with the lock's own position barred for four slots. A true
       idle stream scores at most 18 off its header, so its lock holds.
     - fsync_beacon_idle_qpsk, fsync_beacon_idle_oqpsk,
       fsync_beacon_idle_bpsk, fsync_idle_run_qpsk, fsync_idle_run_qpsk_noisy,
       fsync_idle_run_bpsk, tb_rec_idle_payload

Fourth review
-------------

The closing header and the transmit stream-end rules (the closing idle header
after every stream, the larger FLUSH, the end of a stream by each of its three
causes, the transmit enable and disable timing, the counting of sent, refused
and malformed frames, the position of a mode commit, and the unconfirmed frame
at the receiver) were reviewed from the specification and the design
descriptions alone, by a reviewer who had no part in them. The RTL was not
read and nothing was simulated.

.. list-table::
   :header-rows: 1
   :widths: 4 8 40 40 24

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - 1
     - medium
     - The modulator's design description was not changed with the
       specification. It still derives ``FLUSH = 17F - 5`` under the table that
       now gives ``69F - 5`` (12 against 64 at F = 1), its slot boundary ends
       the stream without a closing header, and mod_mode expects a frame at
       F = 16 launched at 10,924 after a QPSK F = 1 frame ending at 10,564 to
       be sent, where the limit is now 10,564 + 64 + 348 = 10,976.
     - The derivation places the closing header's last symbol 48F samples
       after E, which gives ``FLUSH = 69F - 5`` (2F more for OQPSK). The slot
       boundary sends the closing header where it ends a stream. mod_mode uses
       10,975 (refused) and 10,976 (sent).
     - mod_mode, mod_launch, mod_timeset, mod_disable
   * - 2
     - medium
     - A frame of another mode that reaches the head late, while the idle frame
       on the air ends before ``L - LEAD(new)``, has no defined waveform. QPSK
       F = 1, E = 10,564, the idle frame of slot 10,564 has begun when a BPSK
       F = 1 frame at L = 11,160 reaches the head. That idle frame fails the
       test (10,564 + 564 + 64 > 11,142), so the specification cuts it at
       11,142, but it ended at 11,128. Samples 11,129 to 11,142 are not
       specified. The design's boundary would start a closing header there and
       cut it after 14 samples.
     - The specification says that the old stream sends its closing header
       after the frame on the air, and that the new stream's start cuts
       whatever of the old stream is on the air at ``L - LEAD(new)``.
     - mod_mode (new case), tb_stream_end_late_mode (new)
   * - 3
     - medium
     - The specification starts a frame at its compared sample ``G - LEAD``,
       while the design starts it when its first symbol enters the filter, at
       ``G - LEAD + 1``. A transmit disable whose first disabled cycle falls
       between the strobes of these two samples counts the frame in TX_SENT by
       the specification and in TX_REFUSED by the design, and none of that
       frame reached the DAC. A time set whose set strobe is the strobe of
       ``G - LEAD + 1`` sends the frame of slot G whole by the specification
       and refuses it by the design.
     - A frame starts on the strobe of sample ``G - LEAD + 1``, at which its
       first symbol enters the filter. TX_SENT, the cut at a disable and the
       frame being sent at a time set all use this strobe, and a set strobe
       that is the start strobe of slot G refuses that frame.
     - mod_disable (new cases), mod_timeset (new case), tb_stream_end_disable
       (new)
   * - 4
     - low
     - A packet cut by a transmit disable is counted twice. Words 0 to 2 are
       taken and TX_EN is cleared, so the partial packet is discarded and
       counted in TX_REFUSED. The host must keep word 3 valid, so after the
       enable words 3 to 7 arrive as a five-word packet and count in
       TX_MALFORMED. This breaks the rule that every packet is counted once.
     - No change to the port. The specification tells the host to expect
       one cut packet to show as two counts, one refused and one malformed.
       Dropping words up to ``tlast`` after the enable would silently drop the
       next whole packet of a host that resets its source with the disable.
     - tb_disable_mid_packet (new)
   * - 5
     - none
     - FLUSH and the mode-change limit recomputed at every LOG2F. The closing
       header's last symbol reaches ``48F + 16F + 5(F - 1)`` past E, which
       gives 64, 133, 271, 547 and 1,099 samples (66 to 1,131 for OQPSK), as
       the table says. When the frame of the new mode is at the head in time,
       the last idle frame that passed its test leaves
       ``G + FLUSH(old) <= L - LEAD(new)`` for the closing header at G, and
       with no idle frame the limit gives the same at E.
     - No fault. The examples (11,128 + 64 <= 11,282 and 10,976) are right.
     - tb_mode_limit
   * - 6
     - none
     - An idle frame cut by a late frame of another mode. In the design's
       example (QPSK F = 2, E = 22,514, BPSK F = 1 at 23,733) the header at E
       ends its energy by 22,647, before the compare at 23,715, so the last
       data frame is confirmed.
     - No fault.
     - mod_random, tb_stream_end_late_mode (new)
   * - 7
     - none
     - A time set during a data frame, during an idle frame (also one before
       an armed frame of another mode), during a closing header and during its
       tail. The armed frame is refused, the frame on the air is sent whole,
       and the next limit counts from the end of the last frame, which keeps
       the closing header whole.
     - No fault.
     - tb_stream_end_tset (new)
   * - 8
     - none
     - A transmit disable in a data frame, in a closing header and just after
       one, and a re-enable soon after. The waiting frame goes out unconfirmed
       with UNCONF, and a disable at ``E + FLUSH + 1`` or later leaves the
       confirming header whole. The first word after the enable is taken at
       edge W + 1 with the half out of reset.
     - No fault.
     - tb_stream_end_disable (new), tb_probe_tx_cut
   * - 9
     - none
     - A 180 degree slip in the first symbols of a stream's last frame. The
       closing header is found turned by 180 degrees and the frame is
       discarded. A cut frame confirmed by a new stream's header on the old
       grid is checked against that header's rotation too. No path was found
       that delivers a complemented payload with SYN_OK and UNCONF clear.
     - No fault. The residual of the third review's case 11 now carries
       UNCONF.
     - tb_rec_slip_last_frame, tb_stream_end_slip (new)
   * - 10
     - none
     - Back-to-back streams at the minimum spacing. At QPSK F = 1 the new
       header comes 82 samples after E, off the old grid, and the first
       missing position (E + 564) lies in the new stream's first slot, so the
       recovery count is the same as for a signal without a closing header.
       A new stream on the old grid at E + slot keeps the lock, because
       ``564F - LEAD(new) >= FLUSH(old)`` at every mode.
     - No fault.
     - tb_rec_midstream_loss, tb_mode_change
   * - 11
     - high
     - A 180 degree slip in the first symbols of a stream's last frame,
       then a transmit disable before its closing header. The disable cuts
       the closing header, so no header confirms the frame. It is handed on
       at the second missing header with SYN_OK and a complemented payload,
       marked only by UNCONF.
     - A transmit disable ends the stream as a time set does. The frame on
       the air is sent whole and followed by the closing header and the
       filter tail, and the half is held in reset only from
       ``E + FLUSH + 1``.
     - tb_stream_end_slip (new)

Findings of the tests
---------------------

These cases were not found by a review. The top-level tests, the seed sweep
and the traces of the measurement runs found them after the fourth review, and
each row gives the change and the tests that cover it now.

.. list-table::
   :header-rows: 1
   :widths: 4 8 40 40 24

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - 1
     - high
     - In the range run at 8 dB one OQPSK frame just after the lock was
       delivered with SYN_OK and an arrival time 2.2 samples off. The phase
       loop swung towards a quarter turn and back, the header was taken at a
       rotation a quarter turn away, and the stamp came from the rail half a
       symbol away. After a carrier transient the slip detector was left
       disarmed, the timing loop slid instead of swapping, and first frames
       were stamped up to 1.3 samples off.
     - Status bit TDRIFT marks a frame whose timing loop the hardware saw
       off its settling level, whose OQPSK slip detector was unsteady, or
       whose OQPSK header turned the rotation by a quarter, and the arrival
       bound holds for packets without it. The OQPSK integrator holds while
       the rails look mixed, and a disarmed detector swaps at a mean clearly
       half a symbol off.
     - fsync_drift_qpsk, fsync_drift_oqpsk, tb_rec_freq_transient,
       ``make sim TEST=range``
   * - 2
     - high
     - BPSK frames after a silent gap at 8 dB were delivered with SYN_OK and
       arrival times 0.13 to 0.49 symbol off. A burst of another mode in the
       gap moved the strobes, and the BPSK loop rang for several slots while
       it pulled them back. The drift flag was decided at the header, before
       the loop's 32-symbol mean could show the error.
     - The drift flag covers every symbol from a frame's header to the header
       that closes it, and a frame whose settling was lost to a silence and
       has not come back 72 symbols after the signal returns is flagged. The
       timing integrator is restored at the end of a signal to a mean of
       eight copies and held for 511 symbols of each signal after a silence.
     - tb_bpsk_gaps (new), tb_first_frames (new), fsync_drift_qpsk
   * - 3
     - medium
     - BPSK lost several times the model's frames at 4.15 dB. The presence
       measure dipped below its absent threshold inside frames about once in
       two frames, which held headers to the search threshold. Data headers
       with three symbol errors fell below the lock threshold of 18, and idle
       headers one symbol early took the grid.
     - BPSK's presence mean runs over 128 samples with lower thresholds. In
       lock a BPSK header of the last header's kind passes at 14 at its
       nominal position, and a header of the other kind needs 18 there and
       the search threshold one symbol off.
     - tim_presence (new), fsync_bpsk_early_idle (new),
       fsync_bpsk_three_errors (new), ``make sim TEST=fer MOD=BPSK``
   * - 4
     - medium
     - The lock after four acquisition blocks and 64 settled symbols came two
       frames later than before, so short tests lost frames and recovery
       tests missed their bounds. A commit that a searching port took at once
       did not restart its loops.
     - Three acquisition blocks as a running mean, the settling count from the
       last block, the fixed wait kept as a second condition, and restarts out
       of lock on a new signal and on a mode commit.
     - fsync_early_settle_qpsk (new), tb_rules_commit_wait,
       tb_loopback_qpsk_f16, tb_probe_rx_disable, tb_rec_unlocked_far,
       ``make sim TEST=acq``
   * - 5
     - medium
     - With the earlier lock the false-header recovery tests no longer set
       up a false lock and passed without testing their case.
     - The receive enable is timed from the 512-symbol lock wait, and each
       test checks that the false lock, a loss of lock and a second lock at
       another position happened.
     - tb_rec_barker_payload, tb_rec_idle_payload,
       tb_rec_barker_payload_busy, tb_rec_barker_late_true
   * - 6
     - low
     - The regression matched a known issue by test name alone, so a test
       listed for one build also passed as known in the other.
     - A known issue may name its build, and is then taken as known in that
       build only.
     - ``make test`` (dv/regress.py), ``make coverage``
   * - 7
     - high
     - A frame slipped by 180 degrees in its first symbols and followed by a
       cut in the link was confirmed by noise and delivered as the
       complement of its payload with SYN_OK. Just after the cut the presence
       measure still read a signal, so noise at the next header position was
       held to the lock threshold, and a split header on noise closed the
       frame too. ``tb_rec_slip_cut`` saw it in 4 of 63 BPSK trials.
     - A header confirms the waiting frame only when its soft correlation
       with the header found, at the held rotation, reaches a share of the
       frame's payload magnitude (10/16, BPSK 9/16). A split header passes the
       frame on to the next position, where a header at the half turn then
       confirms it.
     - tb_rec_slip_cut (new), fsync_noise_lock_qpsk, fsync_noise_lock_bpsk,
       fsync_noise_split_qpsk, fsync_noise_split_bpsk, fsync_noise_loud_qpsk,
       fsync_noise_loud_bpsk, fsync_noise_random_qpsk,
       fsync_noise_random_bpsk, fsync_shift_qpsk, fsync_shift_oqpsk,
       fsync_shift_bpsk (all new), fsync_split_qpsk, fsync_split_oqpsk,
       fsync_split_bpsk
   * - 8
     - medium
     - After a carrier step from +1 % to -1 % the headers in lock came and
       went, so the four failures took twice as long, and the bar that
       followed them blocked the true header position. The recovery took
       13.2 slots against the bound of 12.
     - A missing header with a signal present adds to the failure count, and
       a lock that decoded a good frame leaves its position open after four
       failures. A false lock decodes nothing, so it is still barred.
     - tb_rec_freq_far, tb_rec_freq_far_busy, tb_probe_bpsk_failures,
       tb_rec_barker_late_true, fsync_qpsk_spin, fsync_fail_runs_qpsk
   * - 9
     - medium
     - The first BPSK header after a silent gap in lock came before the
       128-sample presence measure rose again, so it was held to the search
       threshold and missed, and after two silent positions the lock was lost
       with it.
     - A BPSK header window whose EVM sum is below a fixed bound counts as
       signal while the presence measure still reads none.
     - tb_bpsk_gaps
   * - 10
     - low
     - The testbench's scoreboard placed a failed packet by its sequence
       number alone, so a noise frame on an empty slot took the next frame
       sent, and a good packet was then reported as carrying no payload sent.
     - A good packet takes its frame back from such a failed packet, and a
       failed packet with a trusted stamp is placed by its stamp.
     - the scoreboard's self-check, tb_bpsk_gaps, tb_first_frames
