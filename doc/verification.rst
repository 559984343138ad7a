Top-level verification
======================

The top-level testbench (``tb_top``) drives ``cvt_top`` through its pins only. It
is written from the interface specification and knows nothing of the units'
internals, except that it taps the LLR frames on the wires between the
demappers and the decoder in ``cvt_top`` so that the model's decoder can check
every decoded packet bit for bit. It runs in the simulator and in Verilator, and
it takes the parameters ``NUM_PORTS`` and ``NUM_LANES`` of the build.

Environment
-----------

Every test builds the same environment around the design and differs only in
its stimulus and in what it allows.

========================= =========================================================================
part                      what it does
========================= =========================================================================
strobe                    one cycle every 15, optionally every 15 plus a random few, and a single
                          strobe 14 cycles after the previous one on request
time base model           counts strobes and applies time sets, so that the testbench knows the
                          time of every DAC and ADC sample (the first strobe after reset is sample 1)
transmit host             one AXI4-Stream master per port, eight-word packets with random gaps
                          between beats, malformed lengths and padding on request
receive host              AXI4-Stream sink with random ``tready``, long stalls and a hold
register host             AXI4-Lite master with random delays on every channel and AW and W in
                          either order, register offsets typed from the specification
1PPS source               edges at a random phase within a cycle, of random width
DAC monitor               one per port, checks that every data frame leaves on its launch sample
channel                   one per receiving port, from the DAC of the linked port to its ADC
scoreboard                one per receiving port, checks every decoded packet
dumps                     decoded packets and the LLR frames at the decoder's input, per run
========================= =========================================================================

Each test ends with one line that gives the number of checks. Any mismatch is
reported with ``$error``, and a cycle watchdog set by each test fails a run that
hangs. Seeds come from the simulator's seed.

Channel
~~~~~~~

The channel works in strobe counts since the start of the run, so a time set
does not disturb it. The DAC waveform of the linked port (port ``p`` by default,
cross-wiring is selectable) first passes an amplifier with Rapp compression of
smoothness 2. It is then resampled at ``n - D(n)`` with a 32-tap
Blackman-windowed sinc (cut off at 0.45 of the sample rate, 256 phases with linear
interpolation between them), where ``D(n)`` is the delay plus the sample-clock
error times the elapsed count plus the delay jumps inserted so far (a sample
skip is -1, a stuff +1, half a symbol at F = 1 is 2). The delay must be at least 17 samples, because the ADC sample
of strobe ``n`` is computed from DAC samples up to ``n - 1``. The carrier then
rotates the signal by a forced phase, a frequency offset and a Doppler ramp,
with phase slips and phase-continuous frequency steps at chosen samples. Power
steps scale it, and gaps remove it for a chosen number of samples while the
noise stays. The noise is white
and complex, with ``N0 = Es / (b R 10^(Eb/N0 / 10))``, where ``Es`` is the
nominal DAC power times ``4F`` samples per symbol, ``b`` is 1 for BPSK and 2
otherwise and ``R = 175/256``. The header is not counted, as in the model. The
nominal power follows from the modulator's output scale (a single symbol peaks
at 1,400 codes on its rail) and the root-raised-cosine pulse, and at the end of
a run the measured power of the active DAC samples, taken ahead of the
amplifier, must agree with it within 10%. Power steps do not change the noise.
The ADC rounds to 12 bits and clips.

The true arrival time of a reference point launched at ``L`` is the solution of
``k - D(k) = L``, moved back into the time base. The scoreboard compares
arrival timestamps against it.

DAC monitor
~~~~~~~~~~~

The monitor keeps the last 65,536 DAC samples of its port. For every data frame
that the host handed over and that must launch, it builds the ideal waveform
(the frame's symbols through a root-raised-cosine pulse of rolloff 0.35 at
``4F`` samples per symbol, the OQPSK Q rail ``2F`` samples late) and correlates
it with the DAC output at lags -6 to +6 around the launch sample. The frame
passes when the peak lies at lag 0, a parabolic fit through the peak puts it
within half a sample, the normalized correlation at lag 0 is at least 0.9, and
the DAC output through a root-raised-cosine matched filter, taken at each symbol
centre, has the sign of every symbol of the frame on both rails. The first three
conditions place the header, and the last checks every coded bit, the whitening
and the mapping. Idle frames in the empty slots of a stream are checked the same
way against the alternate header and the whitened zero payload. The correlation
threshold allows for the halfband filters and the 12-bit DAC. Forcing one parity
bit of the encoder's output to zero was seen to fail both this check and the
encoder checker.

The monitor also follows each port's stream and expects its closing header. A
frame of another mode ends the stream after the idle frames that fit before it,
so the closing header goes to the first slot G after the last data frame with
``G + slot length + FLUSH(old) > L - LEAD(new)``. A time set or a transmit
disable ends it at the first slot G whose start strobe (sample ``G - LEAD + 1``)
is the set strobe or the first strobe sampled at or after the CTRL write's edge,
or later. The closing header is checked like a frame, with the last eight symbols
of the frame before it (the data frame of that slot, or an idle frame) placed
ahead of it, because their tails reach into its window. Its fit starts two
symbols before the header and each lag is normalized by its own signal energy,
which keeps the peak unbiased although the window starts where the signal is
large. After the tail the DAC must then be exactly zero from sample
``E + FLUSH + 1`` for 256 samples, or up to the start strobe of the next stream
where that comes first. A frame of another mode that a test marks as reaching the
head late, after the old stream's idle frame began, cuts the old stream, and no
closing header is expected for it.

The monitor runs in every test and in every measurement run, and no option
turns it off. A frame stays on its list until it has been checked. A reset takes
off unchecked the frames that had not left the DAC whole by then. A time set and a
transmit disable take off the frames whose start strobe is the set strobe or comes
after the disable, because the specification refuses them, and the frame on the
air stays on the list and must leave whole. The run prints how many frames, idle
frames and closing headers were checked and how many frames were taken off this
way, and how many frames that a test marked as ones the specification may refuse
were not launched. A frame fails when any sample that its check reads
has left the history. At the end of a run the testbench waits for the frames
still on the list to leave the DAC, checks them, and fails every frame that is
still unchecked. DAC outputs that are unknown after the first reset fail the run
as well, and so does a DAC output that changes on any edge other than the one
after a strobe's edge, unless it changes to zero in reset or with the port's
TX_EN cleared, and a nonzero DAC sample of a disabled port from ``E + FLUSH + 1``
on. The testbench follows TX_EN from the CTRL writes it sees at the pins, and its
enable task waits after a transmit disable until the tail has passed, unless a
test asks for an enable during the tail.

The DAC is read two edges after each strobe's edge, and the sample is filed
under the index of that strobe, so the history runs on across resets and nothing
the test does between a strobe and the read can shift it. The monitor used to be
rebuilt after each reset with its count set to the strobe count. When the reset was released one cycle after a strobe,
that could happen just before the sample of that strobe was stored, and the
history then lay one sample late. The channel, which reads the same history,
moved the ADC by one sample as well. This showed as every frame one sample late
in two of 40 acquisition trials (``make sim BUILD=small TEST=acq FOFF=0.01
SEEDS=40``). With that reset phase forced in every trial, the old testbench
found every frame late, and the present one finds every frame on time in 40
trials.

Before every test the testbench checks its own models: the reference encoder
gives a zero syndrome under all 255 rows, the monitor passes an ideal frame,
refuses it one sample late and fails it once its samples have left the history,
the channel moves a frame by a delay of 37.42 samples to within 0.15 of a
sample, and the scoreboard takes a counted gap and refuses a repeated and a
reordered packet.

Scoreboard
~~~~~~~~~~

Every frame that the host handed over completely and that must launch is
expected on the ports that hear its transmitter. A decoded packet must carry the
port in its status word and its MOD field, no more than MAX_ITER iterations,
zero reserved bits and a nonzero EVM reference sum. A packet with SYN_OK must
carry a payload that was sent on the link. A payload sent more than once, as in
tb_zero_payload, is matched to the frame whose true arrival lies nearest the
packet's timestamp. The first packet after lock may skip
the frames sent before lock (at most four in the tests). After that each packet
is the next expected frame, unless its sequence number jumps by ``g``, in which
case exactly ``g`` frames were dropped (the first number after reset is 0). At
the end the gaps must add up to at least RX_OVERFLOW plus DEC_HOSTDROP and to no
more than that plus RX_LOSS, because a frame that the receive half discards (at
a loss of lock, or before a header that turned the rotation) keeps its number.
Tests that disturb the link allow a stated number of lost frames, which carry no
sequence number.
The arrival timestamp must lie within 0.1 of a symbol (``0.4F`` samples) of the
plant's true arrival, except on a packet with TSET or TDRIFT. The log lists
every packet with TDRIFT and its arrival error, which no bound applies to, and
the range run counts them per port. UNCONF must be clear,
except on as many packets as the test expects frames to be followed by two
missing headers or by the end of their stream. Only
``tb_rec_slip_two_missing`` lets such a packet carry the complement of a frame
sent. Packets of all ports must
also leave in the order in which their LLR frames reached the decoder, with
dropped ones left out.

At the end of a test the port counters are read and compared: TX_SENT with the
frames the monitor saw, TX_MALFORMED and TX_REFUSED with what the test sent,
DEC_SYNFAIL with the packets without SYN_OK, DEC_FRAMES with the packets plus
the host drops, RX_FRAMES against DEC_FRAMES plus RX_OVERFLOW, RX_UNCONFIRMED
with the packets with UNCONF plus at most the host drops, and RX_LOSS against
what the test allows.

Bus checkers
~~~~~~~~~~~~

Two checkers are bound into the design. The top checker holds the AXI4-Lite
and AXI4-Stream rules on every channel, that nothing is accepted or offered
while ``rst`` is high, that a disabled transmit half has ``tready`` low, that
handshake outputs are known outside reset, that responses follow requests, and
that ``m_axis_rx`` packets have ``tlast`` on every twelfth word, one ``tid`` each
and the port of the ``tid`` in their status word. It also checks the copies of
``adc_strobe`` and ``rst`` that ``cvt_top`` registers for its units: outside
reset every copy equals its pin one edge earlier, so the copies of one pin
agree, and in a reset held over two edges every reset copy is high. A reset
shorter than two cycles fails it too. The encoder checker follows
every job of the shared encoder by its ports and asserts that the accepted
information bits and the returned parity form a codeword with zero syndrome
under all 255 rows of the cyclic matrix, and that the tag comes back with it.

Tests
-----

All tests run on the small build unless the table says otherwise. Names are make
targets ``run-NAME``.

============================= ======================================================= ==============================
test                          stimulus and checks                                     covers
============================= ======================================================= ==============================
tb_smoke                      a read presented in the first cycle after reset         reset rule of the
                              returns ID; reset values of every global and port       specification, register map
                              register; SLVERR for unmapped addresses and absent
                              port pages; byte strobes; TIME against the strobe
                              count; a time set carrying into the high word; a
                              second TSET_HI write while a set is pending replaces
                              it; reads meeting writes of IRQ_ENABLE return the old
                              value when accepted in the same cycle (seen in five or
                              six of eight attempts); an invalid commit sets ERROR
                              MODE; IRQ_STATUS and irq
tb_pps                        twelve 1PPS edges at random phases, captures against    time base, 1PPS
                              the time of the last strobe (either of two counts for
                              an edge in the cycle that ends with a strobe), IRQ PPS
tb_strobe_error               one strobe 14 cycles after the previous one sets        strobe rule
                              ERROR STROBE and IRQ ERROR, both clear
tb_tx_launch                  for every MOD and LOG2F: frames back to back, two       launch gate, frame grid,
                              slots apart, off the grid and behind the grid (both     minimum launch lead,
                              refused), the idle frames of the empty slots checked    review findings 1 and 3
                              symbol by symbol; a new stream LEAD_MIN - 1 ahead,
                              refused and counted within four samples, and one
                              exactly LEAD_MIN ahead with the encoder free, sent
                              on its sample; malformed packets of 7 and 9 words and
                              with padding; counters and IRQ REFUSED; DAC zero
                              while disabled
tb_launch_one_ahead           three frames launched one sample ahead are refused,     corner case: launch one
                              counted, raise IRQ REFUSED and leave ``tready`` high;   sample ahead
                              the port then launches normally
tb_launch_armed               a launch below LEAD right after reset at F = 16, and    review finding 1
                              armed frames cut by a time set forward, a time set
                              back and a transmit disable; all refused and counted,
                              nothing on the DAC, then normal launches
tb_mode_change                three frames each of QPSK F = 1, QPSK F = 2 and OQPSK   review finding 2
                              F = 1 back to back, every new stream at the earliest
                              launch that FLUSH and LEAD allow, every header on its
                              sample
tb_mode_limit                 four mode changes (QPSK F = 1 to F = 2, QPSK F = 2 to   mode change boundary
                              OQPSK F = 1, OQPSK F = 1 to BPSK F = 4, BPSK F = 2 to
                              OQPSK F = 8), each after two old-mode frames: the
                              new-mode frame one sample before the limit
                              ``E + FLUSH(old) + LEAD(new)`` is refused and
                              counted, at the limit it is sent on its sample, and
                              both old frames pass the DAC monitor every time
tb_zero_payload               fourteen frames back to back, six with an all-zero      whitening
                              payload, four all ones and four alternating, at
                              Eb/N0 10 dB with a carrier offset of at most 0.05% of
                              the symbol rate, for QPSK, OQPSK and BPSK at F = 1;
                              every frame passes the DAC monitor, and every frame
                              after lock decodes, first good frame within four
                              frames; DAC power per mode; model decoder check
tb_loopback_M_fF              one port in loopback at Eb/N0 10 dB for M in BPSK,      requirements: end to end,
                              QPSK, OQPSK and F in 1 to 16 (15 tests); every frame    timestamps, decoder
                              after lock decodes, first good frame within four        bit-exact
                              frames, scoreboard and counters, model decoder check;
                              every arrival time without TSET or TDRIFT within 0.1
                              of a symbol. At F = 1 and 2 a test sends 48 frames
                              and must stamp 40 or more, and it judges the bias
                              (at most 0.01 of a symbol) and RMS error (at most
                              0.03). At F = 4 and 8 (8 frames)
                              and F = 16 (6 frames) a test must stamp one frame or
                              more and does not judge bias or RMS, and no
                              measurement run does either, as the range run works
                              at F = 1
tb_idle_gaps                  frames one to three slots apart through an amplifier    review finding 3
                              compressing at 2,500 codes; lock holds, idle frames
                              never decoded, no loss of lock
tb_reset_halves               transmit disable in an idle slot with three frames      reset of each half in
                              held (refused and counted, ``tready`` low, DAC zero),   mid-traffic, review finding 4
                              enable with a frame already waiting; receive disable
                              in the middle of a frame, twice, earlier frames
                              delivered, then traffic decodes; CTRL read back with
                              no delay after each disable; finally a global reset
                              in mid-traffic with a read in the first cycle after,
                              registers and DAC cleared, then traffic decodes
tb_smoke_random_start         tb_smoke with every register of the design started      reset clears every register
                              from a random value (the simulator's random start of
                              ``cvt_top``, seeded by the run's seed); the DAC
                              outputs must be known before the first clock edge,
                              which shows that the random start took effect
tb_reset_halves_random_start  tb_reset_halves from the same random start              reset clears every register
tb_backpressure               30% ``tready`` and stalls of 20,000 to 80,000 cycles;       host drops, order
                              drops counted in DEC_HOSTDROP against sequence gaps,
                              order kept, at least one drop; the stalls begin with
                              the stream, so the first good frame within four is
                              judged by its decode as in tb_probe_hostdrop_ports
tb_skip_stuff_header          a sample skip and later a stuff inside a header after   corner case
                              lock; at most those two frames lost, timestamps
                              follow the moved delay
tb_power_step                 a 20 dB power step up and later down, each in the       corner case
                              middle of a frame; at most those two frames lost
tb_slip180                    a 180 degree carrier slip in the middle of a frame      corner case, architecture's
                              after lock; at most that frame lost                     phase resolution per header
tb_oqpsk_phases               OQPSK with the carrier forced to 0, 90, 180 and 270     review finding 5
                              degrees; timestamps within 0.1 of a symbol
tb_static_phase               QPSK at a static 45 degree phase, then with a           review finding 7
                              frequency offset, a Doppler ramp and a sample-clock
                              error of 150 ppm
tb_tset_rx                    a time set two samples after a header reaches the ADC;  review finding 8
                              that packet carries TSET, the stream ends, a new
                              stream in the new time base decodes
tb_commit_rx                  a commit of MAX_ITER = 1 without early termination in   accesses that meet: COMMIT
                              the middle of a received frame; packets of later        while the receive half is
                              headers run exactly one iteration                       in a frame
tb_large_smoke                large build, four ports cross-wired (port p hears       large build, cross-wiring
                              port p + 1), six frames each
tb_throughput                 large build, every port with 40 back-to-back OQPSK      requirements: throughput of
                              frames at F = 1, MAX_ITER 16 without early              the large build (short form)
                              termination; every packet shows 16 iterations, no
                              RX_OVERFLOW or DEC_HOSTDROP
tb_ports_finish_stall         large build, all ports launch together over equal       corner case: all ports
                              channels, so their frames complete in one cycle, while  finishing in one cycle while
                              the host holds ``tready`` low for five slots; drops     the host stalls
                              counted, port order kept
tb_launch_sweep               both builds; six events placed on every phase against   launch timing against the
                              the strobe, for every modulation and F (see below);     strobe; time set, reset,
                              each of 225 steps sends a frame before and one after    enable and commit phases
                              a time set, both checked by the DAC monitor, with
                              TX_SENT 2 and TX_REFUSED 0 per step
tb_launch_sweep_random_start  both builds; the sweep from random register values,     random start
                              the phases of each event in an order drawn from the
                              seed
tb_launch_tset_limit          both builds; for the four mode pairs of tb_mode_limit,  launch after a time set ends
                              a time set while the last frame of a stream is on the   a stream
                              DAC, then a frame of the new mode in the new time
                              base, its first word taken three or more edges after
                              the edge of the strobe that gets the set: one sample
                              before ``E + FLUSH(old) + LEAD(new)`` it is refused and
                              counted, at that limit it is sent on its sample, and
                              the old frames pass the DAC monitor every time
tb_rec_barker_payload         QPSK stream whose first 20 frames repeat one payload,   recovery bound: lock on a
                              its whitened bits carrying the Barker header at payload false header
                              symbol 40 (payload from the model's encoder and
                              whitening); the receive half is enabled so that the
                              false header is the first it may lock to after the
                              512-symbol lock wait; counted from the first slot
                              after that wait; the test checks that the false lock,
                              a loss of lock and a second lock at another position
                              happened
tb_rec_rotation               90 degree carrier jumps after lock, in a payload, just  recovery bound: wrong rotation
                              after a header and inside a header, 16 frames apart;
                              the frame before the first header a quarter turn off
                              may carry UNCONF
tb_rec_oqpsk_pairing          OQPSK with the plant delay jumping by half a symbol at  recovery bound: wrong OQPSK
                              the same three places                                   pairing
tb_rec_freq_far               OQPSK locked at -1% of the symbol rate, then the        recovery bound: loops settled
                              carrier steps to +1% and later back, phase continuous;  on another signal
                              a failed packet may carry UNCONF, a good one not
tb_rec_freq_transient         OQPSK locked at -1%, the carrier at -5% for two slots   recovery bound: loops pulled
                              to pull the coarse estimate far off, then back at -1%   off by a transient
tb_rec_unlocked_far           OQPSK signal A at +2% of the symbol rate on the air     recovery bound: unlocked
                              when the receive half is enabled, stopped by a signal   port with its coarse loop
                              gap at the end of the 512-symbol lock wait, so the      on another signal
                              port never locks to A (A stopped early, its frames
                              are ordinary), then signal B at -1% at the same power
                              from the next whole frame. The restart of the loops
                              must not count in RX_LOSS, so RX_LOSS is at most a
                              quarter of DEC_SYNFAIL (a lock to B before the restart
                              may end after four failed frames). The first good
                              frame may come after the frames of A plus 12
tb_rec_slip180                180 degree carrier slips at the same three places       recovery bound, corner case:
                                                                                      180 degree slip after lock
tb_rec_slip_missing_header    a 180 degree slip just after a header with the next     inverted payload before a
                              header taken off the air, twice                         missing header
tb_rec_slip_two_missing       a 180 degree slip just after a header with the next two UNCONF and RX_UNCONFIRMED on
                              headers taken off the air, twice; each slipped frame    a frame before two missing
                              leaves with UNCONF, its complement payload allowed, and headers
                              RX_UNCONFIRMED is 2
tb_rec_slip_last_frame        a 180 degree slip just after the header of the last     inverted payload of the last
                              frame of a stream, which a time set ends; a new stream  frame of a stream
                              follows and must decode
tb_rec_slip_cut               both builds, every port with a plant of its own; in     inverted payload confirmed
                              lock, a 180 degree slip at payload symbol 1, 2 or 10,   by noise at a header
                              then the link cut for two slots from the frame's last   position
                              payload symbol, from its next header or 1 to 12
                              symbols into it, two thirds of the trials at the
                              first two points; 63 trials per modulation and Eb/N0
                              (8 and 4 dB), 16 per port in the large build; no
                              packet with SYN_OK and UNCONF clear carries a
                              complement or a payload not sent, arrival bound at
                              8 dB; outcomes of the slipped frames counted per
                              modulation
tb_rec_step20                 noise set for 10 dB at a gain of -20 dB, a 20 dB step   recovery bound, corner case:
                              up in a payload and later down inside a header; the     20 dB power step
                              frame before the header after each step may leave with
                              UNCONF, as may any failed packet
tb_rec_midstream_loss         the signal gone from the ADC for 6 slots and later for  recovery bound after missing
                              20, the noise kept                                      headers
tb_rec_failure_count          payload symbols 30 to 69 of chosen frames turned by 180 four failures in a row, a good
                              degrees, which the loops do not see and which leaves no frame clears the count
                              codeword; three failed frames and a good one, three
                              times, keep the lock (RX_LOSS 0, lock state 2, the good
                              frames decoded), four in a row end it once (RX_LOSS 1,
                              IRQ LOSS), then recovery within the bound
tb_rec_missing_headers        headers of chosen frames taken off the air, the noise   three missing headers in a row
                              kept; two in a row keep the lock (RX_LOSS 0, lock state
                              2), three in a row end it once (RX_LOSS 1, IRQ LOSS),
                              recovery within the bound after each
tb_rec_barker_payload_busy    large build; tb_rec_barker_payload with ports 1 to 3    recovery bound with the
                              carrying clean streams at 16 iterations without early   decoder busy with three
                              termination, see Recovery tests                         other ports
tb_rec_freq_far_busy          the same for tb_rec_freq_far                            the same
tb_rec_barker_late_true       large build; the false header at payload symbol 19 and  recovery bound, false header
                              ports 1 to 3 launched 150 and, in a second run, 170     with the true header just
                              samples ahead of port 0, so that the wait after the     after the wait
                              four failures ends just after a true header; STATUS is
                              read back to back, the end of the wait is taken from
                              the frame synchronizer, and one run must lock 0.85
                              slot or more after it
tb_acquisition_plus           small and large build, 20 acquisition trials at +1%,    requirements: acquisition
                              see Short target runs                                   (short form)
tb_acquisition_minus          the same at -1%                                         requirements: acquisition
                                                                                      (short form)
tb_fer_short                  small and large build, 300 frames at one Eb/N0, see     requirements: FER (short form)
                              Short target runs
tb_range_short                small and large build, the range measurement run on     requirements: arrival time
                              fixed seeds at -200, 0 and +200 ppm on every port, see  bias and RMS (short form)
                              Short target runs
tb_probe_regs                 both builds; every writable field read back after       register map, access timing,
                              writing all ones, zero and its old value; writes to     64-bit reads
                              read-only registers, and a write without byte strobes,
                              change nothing; address bits 1:0 ignored; unmapped
                              addresses and every absent port page up to 0xF00 answer
                              SLVERR and reach no port; byte strobes on the W1C bits
                              of IRQ_STATUS and ERROR; irq one edge after the write
                              that changes IRQ_ENABLE or IRQ_STATUS; TIME_HI as
                              captured by TIME_LO across a carry of the low word;
                              TIME_LO with its address taken at each of the 15
                              phases against the strobe, also with strobes 15 to 25
                              cycles apart; IRQ ERROR set by an ERROR bit newly set
                              and not by a close strobe while STROBE is still set
tb_probe_pps                  both builds; a 1PPS edge first sampled at each of the   1PPS capture, time set
                              15 phases against the strobe, a strobe on that edge
                              counted before it; edges sampled one edge before, on
                              and one after the strobe that takes a time set; PPS_HI
                              as captured by PPS_LO across a carry; two edges exactly
                              16 cycles apart, both captured
tb_probe_tset_ports           both builds; four frames on every port (QPSK, OQPSK,    time set with frames queued on
                              BPSK at F = 1 and QPSK at F = 2) and a time set while   every port
                              the first is on the DAC: it ends whole, the DAC is zero
                              after its FLUSH, STATUS shows no stream and the other
                              three are refused and counted once; a new stream on
                              every port; then per port a frame with its first word
                              on edge S + 2 of the set's strobe S (refused, nothing
                              on the DAC) and one on S + 3 (launched in the new time
                              base)
tb_probe_rx_disable           both builds, last port, 16 iterations without early     receive disable around the
                              termination; receive disabled 30 samples after a        decision on the next header
                              frame's last payload symbol reaches the converter (that
                              frame abandoned, the one before delivered) and 200
                              samples after the next header ends (that frame
                              delivered, the next abandoned); lock state 0 and
                              counters kept at each disable; no lock within 500
                              symbols of the enable; the first number after it skips
                              exactly the abandoned frame; RX_FRAMES is DEC_FRAMES
                              plus the two abandoned frames and RX_LOSS stays 0
tb_probe_tset_inflight        both builds; a time set 100 samples after the last      TSET, 64-bit arrival time
                              launch of a stream, over delays of 40 to 160 samples
                              (two runs in the small build), so that some headers
                              reach the converter before it and some after; those
                              after carry no TSET and a stamp in the new time base;
                              then a stream on the same grid whose stamps carry into
                              bit 32
tb_probe_silent_slots         both builds; six time sets in lock, each while a        lock and stamps across silent
                              stream's last frame is on the DAC, and new streams on   slots
                              the old grid after one or two silent slots; no frame
                              lost, every stamp within the bound
tb_probe_bad_commit           commits with MOD 3, LOG2F 5 and 7 and MAX_ITER 0 and 17 invalid commit ignored
                              while frames run at MAX_ITER 3 without early
                              termination; ERROR MODE set each time, frames still
                              launched and decoded in the old mode, every packet with
                              3 iterations
tb_probe_mode_ports           large build; port 2 changes from QPSK F = 1 to OQPSK    mode change beside traffic
                              F = 2 while the other ports carry 30 frames each; those
                              lose nothing, keep RX_LOSS 0 and every header on its
                              sample, and port 2 decodes its new frames after at most
                              8
tb_probe_port_rates           large build; every port in loopback at its own          every port at its own F
                              modulation and F (BPSK F = 1, QPSK F = 4, BPSK F = 8,
                              OQPSK F = 16)
tb_probe_disable_busy         large build, every port at 16 iterations without early  receive disable against a busy
                              termination; the receive half of port 1 disabled 2 to   decoder
                              300 cycles after a frame of it is handed to the
                              decoder, six times, while the job queue holds frames of
                              the other ports; the handed frame is delivered and the
                              next abandoned, the first number after the enable skips
                              only that one, RX_FRAMES is DEC_FRAMES plus six, and no
                              port has RX_OVERFLOW or RX_LOSS or loses a frame
tb_probe_tx_disable_encoder   both builds; every port hands three frames to the       transmit disable while the
                              encoder at once, and port 2 (port 0 in the small build) encoder holds jobs
                              is disabled 0 to 1,200 cycles after its last word, nine
                              times; its frames are refused and counted once each, a
                              frame sent right after the enable goes out whole, and
                              the other ports send every frame on its sample
tb_probe_encoder_race         large build; all ports present a frame in the same      encoder round robin, a frame
                              cycles, LEAD_MIN ahead plus 0 to 3 or 80 samples, with  that falls behind the encoder
                              no stream running; frames that fell behind waiting for
                              the encoder are refused and counted, never sent late,
                              the first one taken and every one 80 samples beyond
                              LEAD_MIN is sent; after port q alone was granted, the
                              frame of port q + 1 exactly LEAD_MIN ahead is sent when
                              all ports ask together
tb_probe_axil                 both builds; a second read presented while the first    one read and one write in
                              read's data waits 40 cycles, and a second write while   flight, AW and W apart
                              the first write's response waits, are not accepted
                              until then; W taken 30 cycles before AW and AW 30
                              cycles before W, with irq changing one edge after the
                              later handshake and not between them
tb_probe_tx_packets           both builds; on every port at once, malformed packets   malformed packets
                              of 1, 2, 3, 9, 16 and 17 words and one with padding,
                              each followed by a good frame with the same launch, and
                              packets of 2 and 9 words whose launch is long past;
                              each malformed packet counts once in TX_MALFORMED and
                              never in TX_REFUSED, and every good frame is sent on
                              its sample
tb_probe_port_iterations      large build; MAX_ITER 1, 16, 7 and 2 on ports 0 to 3    decoder settings per port
                              without early termination, then each port commits 5, 3,
                              16 and 1 in the middle of its own frame; every packet
                              runs exactly the MAX_ITER captured with its header
tb_probe_bpsk_failures        both builds, BPSK F = 1; payload symbols 30 to 69 of    failure count, and no bar
                              chosen frames turned by 180 degrees; three failures and after a lock that decoded,
                              a good frame keep the lock, four in a row end it once   BPSK
                              (RX_LOSS 1, IRQ LOSS); the lock decoded good frames, so
                              its header position is not barred: a verify at the
                              lock's slot phase and the lock come before the fifth
                              header after the packet that failed fourth (verifies
                              at other phases come from payloads); recovery within
                              the bound
tb_probe_slip_modes           both builds; a 180 degree slip in the middle of a       180 degree slips in every
                              payload and one just after a header, in BPSK, OQPSK and modulation
                              QPSK at F = 1 (all ports at once in the large build);
                              each slipped frame is discarded, never delivered as
                              sent or as its complement, and keeps its sequence
                              number; RX_LOSS 2, the lock state stays 2, every other
                              frame decodes
tb_probe_reset_traffic        both builds; reset while every port sends and receives  reset in mid-traffic with a
                              and the host has taken 3 to 9 words of a packet, with a packet half taken
                              read in the first cycle after it; every register back
                              at its reset value, no packet and no DAC sample of the
                              old traffic afterwards, then new traffic decodes on
                              every port
tb_probe_failure_discard      both builds, port 0; frames 8 to 10 fail and frame 11   failure count with a discard
                              slips by 180 degrees, so the discard is the fourth      as its first or fourth event
                              failure and frame 12, started in lock, is abandoned;
                              later frame 26 slips back and frames 27 to 29 fail, so
                              a result is the fourth failure; RX_LOSS 2 each time,
                              the four frames never delivered and each a sequence
                              gap, RX_FRAMES is DEC_FRAMES plus four, recovery within
                              the bound
tb_probe_commit_capture       both builds, last port; a commit from QPSK to BPSK      transmit mode captured with
                              taking effect 3 edges before to 5 edges after the edge  the first word
                              that takes a frame's first word, with no stream
                              running; the frame goes out in BPSK for a commit edge
                              before the first word's and in QPSK from that edge on,
                              checked symbol by symbol at the DAC
tb_probe_strobe_gaps          both builds; strobes 15 to 40 cycles apart with a pause irregular strobe spacing
                              of 100 to 600 cycles every 100 to 400 samples, while
                              each port sends and receives at its own mode (QPSK
                              F = 1, OQPSK F = 2, BPSK F = 1, QPSK F = 4); every
                              frame on its sample, decoded, with its arrival time in
                              bound
tb_probe_grid_lead_min        both builds, ports in turn; in a running stream of QPSK minimum launch lead in a
                              F = 1 and 16, OQPSK F = 1 and 2, BPSK F = 1 and 4, a    running stream
                              frame for slot 2 of the grid one sample short of
                              LEAD_MIN (refused, an idle frame in its slot) and one
                              for slot 3 exactly LEAD_MIN ahead (sent in place of the
                              idle frame); the idle frames of slots 1, 2 and 4
                              checked too
tb_probe_hostdrop_ports       both builds, every port receiving QPSK or OQPSK; the    host drops per port and their
                              host ready 30% of the time with stalls of 15,000 to     interrupt bits
                              60,000 cycles; each port's sequence gaps equal its
                              DEC_HOSTDROP, its HOSTDROP bit, cleared halfway in a
                              spell without stalls, is set again exactly when it
                              dropped after the clear, and no other bit of the port
                              is set; the first frame decoded good, delivered or
                              dropped for the host, within four frames (a host drop
                              counts as good unless DEC_SYNFAIL shows a failed one)
tb_probe_tx_cut               both builds, port 1 in the large build beside streaming transmit disable in the middle
                              ports; transmit disabled 200 samples into a QPSK, OQPSK of a frame
                              or BPSK frame with one more armed: the frame ends whole
                              with its closing header, the DAC is zero from E + FLUSH
                              + 1 until the next stream, the armed frame is refused,
                              the frame counts in TX_SENT, and a frame exactly
                              LEAD_MIN ahead handed over right after the enable goes
                              out on its sample; the other ports lose nothing
tb_probe_rx_disable_missing   both builds, last port; the header after frame 8 and    receive disable around the
                              after frame 18 taken off the air; receive disabled 30   close of a frame before a
                              samples after frame 8's last payload symbol (abandoned, missing header
                              frame 7 delivered) and 200 samples after the header
                              found one slot after the missing one, which closes
                              frame 18 154 symbols after its last payload symbol
                              (delivered); RX_LOSS 0
tb_probe_commit_unlocked      both builds; three slots of noise in QPSK F = 1 with    commit while the receive half
                              both halves enabled, then every port commits OQPSK      is not locked
                              F = 2, BPSK F = 1, QPSK F = 4 or OQPSK F = 1, which the
                              searching receive half takes at once; its frames decode
                              from the fourth on, with arrival times in bound
tb_probe_evm                  both builds, every port, QPSK, OQPSK and BPSK at F = 1, EVM sums
                              at Eb/N0 10 and 16 dB; the mean of EVM error sum over
                              reference sum lies within a factor of 1.3 of N0/Es at
                              10 dB and falls by 2.5 to 6 times from 10 to 16 dB
tb_probe_ingest_pause         both builds, last port, no stream running; a frame      a frame that falls behind in
                              LEAD_MIN + 2 samples ahead at its second word, whose    its own ingest
                              host pauses after its third word for 0, 1, 40 or 200
                              samples; without a pause it is sent on its sample,
                              after 40 or 200 it has fallen behind and is refused and
                              counted with the DAC zero throughout, after one sample
                              either outcome is taken
tb_rules_regs                 both builds, last port, no link; IRQ_ENABLE written     IRQ_ENABLE of absent ports,
                              with all ones and byte by byte reads back the bits of   writes without byte strobes
                              the present ports, PPS and ERROR only; a COMMIT write
                              without byte strobes, or without byte 0, leaves an
                              invalid pending MODE uncommitted (ERROR stays clear)
                              and a valid one unused (the next frame leaves in QPSK
                              at the DAC), and one of byte 0 alone commits; a TSET_HI
                              write without byte strobes leaves TIME counting on and
                              TSET_HI unchanged, and one of byte 0 alone sets the
                              time
tb_rules_rx_sequence          both builds, last port, QPSK F = 1; receive disabled in numbering across a receive
                              an idle slot after a frame's close, and 30 samples      disable
                              after the last payload symbol of a frame, which is
                              abandoned; the first packet after reset has number 0,
                              the first number after each enable follows the last
                              number given before the disable, the abandoned frame is
                              not delivered, RX_FRAMES is the last number plus one
                              and RX_LOSS stays 0
tb_rules_missing_header       both builds, last port, QPSK F = 1; the headers of      a frame whose own header is
                              frames 8 and 15, and of frames 20 and 21 in a row,      missing
                              taken off the air in lock; those four frames are not
                              delivered and every other frame from frame 7 on is,
                              with SYN_OK; the numbers of consecutive packets step by
                              the frames between them that had a header; RX_FRAMES is
                              the last number plus one, RX_LOSS stays 0 and exactly
                              four frames are lost
tb_rules_silent_slots         both builds, last port, QPSK F = 1; fifteen time sets,  a silent slot after a time set
                              each during the last frame of a stream, from half a     as a missing header
                              symbol before its arrival to 25 symbols after it,
                              forward by 1,000,000 and back by 40 or 100,000 samples,
                              and a next stream on the old grid after one silent
                              slot; no packet may carry a frame that was not sent,
                              every frame after the first good one is delivered with
                              SYN_OK, RX_FRAMES is the last number plus one and
                              RX_LOSS stays 0
tb_rules_decision_latency     both builds, last port, QPSK F = 1 with and without     decision latency at the pins
                              early termination, BPSK F = 1 and OQPSK F = 16 at 16
                              iterations; the header after frame 6 taken off the air,
                              and the stream ended by a time set during its last
                              frame; every packet's first word leaves after the last
                              symbol of the header position that decides its frame
                              and within one slot of it; in the large build also
                              every port at QPSK F = 1 with 16 iterations and no
                              early termination
tb_rules_tset_point           both builds, last port; after a lock of its own, a time TSET, 64-bit arrival time
                              set during the last frame of a stream, from half a
                              symbol before its arrival to 25 symbols after it at
                              QPSK F = 1, backward by 40 and by 100,000 samples 2 to
                              15 symbols after it, and at the edges of the rule at
                              BPSK F = 1, OQPSK F = 4 and QPSK F = 16; TSET and the
                              time base of the stamp as in the table of the
                              specification, and every stamp without TSET exact in
                              the time base that counted its arrival
tb_rules_commit_wait          both builds, last port; the port's own QPSK F = 1       lock wait after a commit to a
                              stream runs on with idle frames while its receive half  port that is not locked
                              searches at F = 2, then F = 1 is committed and the port
                              must not lock within 512 symbols; in a second run, a
                              commit that changes only MAX_ITER, made while the port
                              is not yet locked after its wait, must not delay the
                              lock past 512 symbols
tb_rules_recovery_start       both builds, last port; a stream started while the      start of the recovery count,
                              receive half searches noise (QPSK at +1 and -1% of the  reference of the plant delay
                              symbol rate, BPSK at -1%, OQPSK at +1%), and a receive
                              enable at a random point of a running QPSK stream; the
                              first good packet leaves by A + 12 slots, A being the
                              arrival of the first frame of the signal or the first
                              after the enable, and every later frame decodes; plants
                              of 40, 40.5 and 41.25 samples give an arrival bias
                              within 1% of a symbol
============================= ======================================================= ==============================

Launch phase sweep
~~~~~~~~~~~~~~~~~~

The phase of an event is the number of clock cycles from the edge that samples
``adc_strobe`` high to the edge that samples the event, so 0 is the strobe edge
itself and 14 the edge just before the next strobe. The sweep places six events
and measures each phase again at the pins:

================= =================================================================
event             edge
================= =================================================================
reset release     first edge that samples ``rst`` low
transmit enable   later of the AW and W handshakes of the CTRL write that sets TX_EN
mode commit       later handshake of the COMMIT write, both before the first frame
                  and while it is on the DAC
ingest            handshake of the first frame's last word (its second word is
                  accepted six edges earlier, back to back)
launch            the strobe of the compared sample ``L - LEAD``, counted from the
                  ingest edge. One strobe interval between them is stretched by 0
                  to 14 cycles to set it, because strobes may be further apart than
                  15 cycles.
time set          later handshake of the TSET_HI write, made while the first frame
                  is on the DAC
================= =================================================================

Each step resets the design, commits a mode, enables the transmit half and sends
a frame LEAD_MIN to LEAD_MIN + 2 samples ahead of the time base that the launch
check sees at the edge that takes its second word. While that frame is on the DAC, the next mode (another modulation, F = 1 or
2) is committed and the time is set to a random 48-bit value. Once the first
frame and its flush are out, a frame of the new mode starts a new stream in the
new time base, again LEAD_MIN to LEAD_MIN + 2 ahead. Both frames must leave on
their samples.

For each of the 15 pairs of modulation and F there are fifteen steps, and in them
each event takes every phase once, so every phase of every event meets every
modulation and every F. In the fixed plan, event k at step j of pair q has phase
``(j + c_k + s_k q) mod 15`` with c = 0, 5, 10, 3, 8, 13 and s = 0, 1, 2, 4, 7, 11,
so the events move against each other by a different amount for each pair. The
random variant draws the order of the phases of each event and pair from the
seed. The test fails when a phase measured at the pins differs from the planned
one or when a combination of event phase, modulation and F was not reached. The
joint phases of two or more events are not swept exhaustively (15^6
combinations). The large build runs the same steps, rotating over its ports.

Every loopback-style test also runs the model check: the LLR frames dumped at
the decoder's input are decoded by the model's decoder with the build's
staleness constant K, and each packet's payload, iteration count and SYN_OK must
match. The check fails when K is not given for the build or the dump holds
fewer packets than the test expects.

Cover points
~~~~~~~~~~~~

================================ ==================================================
cover point                      where
================================ ==================================================
modulation x SYN_OK              decoded packets
iterations (0, 1-4, 5-15, 16)    decoded packets
sequence gap seen                decoded packets
MOD x LOG2F launched             frames checked by the DAC monitor
transmit backpressure            top checker, each port
receive backpressure, packets    top checker
encoder jobs back to back        encoder checker
================================ ==================================================

Recovery tests
~~~~~~~~~~~~~~

The ``tb_rec`` tests check the recovery bound of the specification on both
builds. Each runs port 0 in loopback at Eb/N0 10 dB with a random delay and
phase, disturbs the link after lock, and cuts the stream into clean stretches.
A stretch begins with the first frame whose slot starts after the disturbance,
and its first slot starts at the plant's true arrival of that frame's reference
point. The first packet with SYN_OK that carries a frame of the stretch must
leave on ``m_axis_rx`` (its first word) no later than 12 slots after that
point, and every later frame of the stretch must then decode. The frames after
the receive enable form a stretch too. The log gives each stretch's recovery in
frames and slots on a line that starts with ``recovery:``. The one exception is
``tb_rec_unlocked_far``, which never locks before its disturbance. Its receive
half is enabled one slot into signal A, and its only stretch is signal B.

The ``_busy`` tests of the large build repeat three of them with the decoder
kept busy. Ports 1 to 3 carry clean streams of their own at Eb/N0 10 dB with
MAX_ITER 16 and early termination off, over the delay of port 0, each launched
12p samples ahead of port 0 (p being the port). Their frames reach the decoder
just ahead of port 0's, so every frame of port 0 waits behind three jobs of 16
iterations, which adds about half a slot to its recovery. The busy ports keep
every check of a loopback test and must decode every frame from their first
good one on.

The scoreboard's checks stay on, with three changes. Packets without SYN_OK are
allowed, they are not held to the timestamp bound because a disturbed frame may
be found off its arrival, and each stretch may lose 12 frames. The model check
runs as in the loopback tests. In the large build only port 0 carries traffic,
and the other ports must deliver nothing.

Short target runs
~~~~~~~~~~~~~~~~~

Three targets of the requirements have short fixed-seed forms that ``make test``
runs on each build. Their limits come from the targets as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - test
     - run
     - pass limit and where it comes from
   * - ``tb_acquisition_plus``, ``tb_acquisition_minus``
     - 20 trials at +1% and 20 at -1% of the symbol rate, Eb/N0 6 dB, OQPSK
       F = 1, random delay and phase, the port reset and enabled before each
       trial and the frames launched from two slots after the enable
     - At least 19 of 20 trials have their first good frame among the first
       eight frames sent. The target is 95% of 200 trials, and 95% of 20 is 19.
       A failed packet may carry UNCONF, since noise at 6 dB can hide two
       headers in a row; a good packet may not.
   * - ``tb_fer_short``
     - 304 frames of OQPSK F = 1 at Eb/N0 4.15 dB, random delay and phase, no
       carrier offset
     - The FER over the frames from the first good one on is at most 1e-2, so
       300 frames allow 3 errors. The target puts the receiver's 1e-2 point
       within 0.3 dB of the floating-point model's with ideal synchronization.
       The model's min-sum decoder (16 iterations, ``cvt_fer.fer_point``,
       40,000 frames per point) gives 1.01e-2 at 3.85 dB and 8.2e-3 at 3.90
       dB, so its 1e-2 point is 3.85 dB, and the receiver must reach 1e-2 by
       4.15 dB.

   * - ``tb_range_short``
     - ``make sim TEST=range`` with CHECK=1, EBN0=8, PPM=-200,0,200, SEEDS=3
       and FRAMES=20: three trials from reset per ppm value, each with a fresh
       random delay and carrier phase on every port of the build, OQPSK F = 1,
       the timing loop at 0.5% of the symbol rate. The simulations and the
       arithmetic are those of the measurement run.
     - Bias at most 0.01 and RMS at most 0.03 of a symbol for every ppm value
       and port, every ppm value, every port and overall, as the measurement
       run prints them. Every port and trial stamps at least 13 of its 20
       frames, so its first good frame is among the first eight (the
       acquisition target). From the first good frame on every frame must
       decode with SYN_OK and none may be lost, with no loss of lock, and the
       port counters must agree with the scoreboard. The model's min-sum
       decoder with ideal synchronization (``cvt_fer.fer_point``, 16
       iterations) has no frame error in 20,000 frames at 5 dB nor at 8 dB,
       where the run has about 150 frames (small build) or 620 (large).

These runs screen for a miss and do not measure the targets. A receiver exactly
at the acquisition target passes 20 trials with a probability of 0.74, and one
exactly at the FER target passes 300 frames with a probability of about 0.65.
Their seeds are fixed, so a result does not change between runs of one design.
The measurements stay with ``make sim TEST=acq`` and ``make sim TEST=fer``.

Measurement runs
----------------

``make sim TEST=range|acq|fer|throughput`` sends frames through the channel
model and prints the results against the targets of the requirements. A run is
split into simulations that run side by side, JOBS of them and at most four,
each with its own simulator seed (1,000 times SEED plus the number of the
part), and ``dv/tb/sim_run.py`` merges their output into one result. The runs
keep the scoreboard's order and payload checks, but not its per-frame
timestamp bound or its demand that every frame decodes, so they fail only on
wrong data or when a simulation cannot run or report.

Every trial or link starts from reset with its own random delay (20 to 200
samples, or DELAY when it is not negative) and carrier phase (or PHASE), and
the first frame is launched two slots after the receive half is enabled, so
the receiver sees noise first. The channel gain puts signal plus noise at a
quarter of full scale RMS per rail at the converter, so it does not clip at
the low Eb/N0 of these runs (GAIN sets it instead). Each trial line gives the
channel, the result, the port counters and the clipped converter samples.

=========== ================================================================================
run         trials and what it prints
=========== ================================================================================
acq         SEEDS trials (200 by default) at Eb/N0 6 dB unless EBN0 is given, each with 12
            data frames and then idle frames for 16 slots. It prints per trial the frame
            that first decodes, the count of trials per frame, and the share of trials
            within eight frames with its 95% interval.
fer         the points of EBN0 (``start:step:stop`` or one value), each with FRAMES counted
            frames (1,000 by default) in links of up to 250 frames. Frames before a link's
            first good frame are acquisition and are not counted, and a link that never
            decodes counts every frame as an error. A point left short of FRAMES gets more
            links once. It prints each point's FER and 95% interval next to the model's
            floating-point min-sum and bit-exact decoders with ideal synchronization (5,000
            frames a point or more, QPSK symbols, which have the same bit error rate per
            Eb/N0 as the other modulations), the Eb/N0 from which each FER stays below
            1e-2, and their gap against the 0.3 dB target. Each point also gives the
            packets with SYN_OK whose payload was not sent (undetected frames, which the
            FER counts as decoded and the scoreboard fails) and the packets that failed
            their syndrome, both counted from reset with the acquisition frames.
range       SEEDS trials (20 by default) per PPM value (a comma list), on every port of
            the build, FRAMES frames (20 by default) per port and trial at Eb/N0 8 dB unless
            EBN0 is given, with the timing loop gains of the synchronization design for a
            noise bandwidth of 0.5% of the symbol rate. Every decoded frame counts. It
            prints bias and RMS error per value and port, per value, per port and overall.
throughput  tb_throughput with FRAMES frames per port (2,000 by default) and the receive
            host ready half of the time, printing each port's decoded frames and drops. It
            keeps every check of tb_throughput.
=========== ================================================================================

MOD selects BPSK, QPSK or OQPSK (the default), and FOFF the carrier offset as a
fraction of the symbol rate. RX_LATE enables the receive half that many samples
after the first frame reaches the converter, which takes the noise-first start
out of an acquisition run. CHECK=1 turns a range run into a test. It then fails
on a bias or RMS figure above its target, on a port and trial with fewer than
FRAMES - 7 timestamps, and on any frame from the first good one on that does
not decode with SYN_OK or is lost, and it checks the port counters after each
trial. ``tb_range_short`` is such a run.

The model reruns the same trials. ``dv/sim/acq_compare.py`` reads the trial
lines and packets of an acquisition run, runs the floating-point chain of
``dv/model/cvt_chain.py`` (the documented AGC, loops, frame synchronizer,
demapper and decoder) on the same channel, delay, phase and launch, and
compares the two trial by trial, with the EVM and timestamp error of every
frame. ``dv/sim/fer_chain.py`` gives the model chain's own FER, counted as the
FER run counts it, and ``dv/sim/agc_bias.py`` its timestamp bias across the
input level.

Not yet covered
---------------

Counter saturation, a W1C write meeting an event and a counter read meeting an
increment have no top-level test, because the pins do not show the cycle of the
event. The 2,000-frame throughput run takes long and is a measurement run, not
part of the regression.

Decoder state
-------------

The decoder's unit testbench (``tb_dec``) checks more than the packets. In the
CHECK cycle after the load and after every iteration, when the posterior store
is back at offset zero, it dumps the 255 posteriors and the 80 words of the
message RAM, read hierarchically from ``cvt_dec_core``. The model's fixed-point
decoder returns its state at the same points (``decode_batch`` with ``trace``),
and ``dv/model/check_dec.py`` compares every posterior and every row's m1s,
m2s, idx and sgn exactly. This covers every job the core takes, including those
whose packet the host drops, and a job cut short by a reset is compared up to
the reset. The job must also finish with the model's iteration count and
SYN_OK, and the dump must hold at least one state. In ``dec_random`` the check
also demands states of every frame kind (noisy codewords, saturated frames,
erased frames and random codes) and at least one posterior at the saturation
level. The model's own trace is compared with the row-by-row reference decoder
of ``dv/unit/model`` in ``model_decoder``, on noisy, saturated and erased frames
at K = 2 and 6.

The following figures come from ``make run-dec_random BUILD=small SEED=7`` and
``BUILD=large``.

======= ====== ================ ========== ======== ====== ============= ==========
build   jobs   states compared  saturated  erased   random posteriors at mismatches
                                                    codes  ±255
======= ====== ================ ========== ======== ====== ============= ==========
small   120    1,127            116        76       155    26,946        0
large   240    2,177            215        157      315    46,685        0
======= ====== ================ ========== ======== ====== ============= ==========

The other decoder tests run the same comparison (in the large build,
``dec_jobq`` 128 states of 96 jobs, ``dec_slots`` 673, ``dec_reset`` 307 and
``dec_rate`` 816), all without a mismatch.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The faults in this table are deliberate test bugs. Each one is applied by its
command to a copy of the tree in ``build/planted``, never to the design, and
the command passes only when the named test catches the fault in the way the
table gives.

================= ============================== ================================= ========================================
fault             change in the copy             command                           result
================= ============================== ================================= ========================================
posterior         ``POST_MAX`` 255 becomes 254   ``make dec-planted-saturation``   small build: ``dec_random`` fails with
saturation level  in ``cvt_dec_post``            ``BUILD=small``                   37 of 120 jobs differing in the
                                                                                   posterior, while every payload,
                                                                                   iteration count and SYN_OK matches
================= ============================== ================================= ========================================

In the large build (``BUILD=large``) the same fault makes 69 of 240 jobs differ
in the posterior and also changes 8 payload bits of one packet, so there the
packet comparison alone would catch it too, and the command reports that a
decision changed.

The posterior's saturation level changes no decision in these frames, because
Q is clamped to 63 on its way into the row and a saturated posterior stays far
above that. Before the state check the same fault passed every test.

Results
-------

The regression figures come from ``make test BUILD=small SEED=7`` and ``make
test BUILD=large SEED=7`` on the committed design. The measurement runs ran
with SEED=7. The rows marked "committed RTL" were measured on the RTL as it is
committed. The other rows name the main commit they ran on and are kept to
show how the figures moved with the receive changes; the launch sweep and
single-delay range rows ran on RTL whose transmit side is unchanged since.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - run
     - result
   * - ``make test BUILD=small SEED=7`` and ``BUILD=large``, in ``.ci/run`` on
       the landed commit
     - In ``.ci/run`` on commit 5571513: the small build 210 passed, and
       ``tb_fer_short`` and ``cfc_offset`` failed as listed in the known
       issues; the large build 56 passed
   * - ``make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200 JOBS=2``, commit
       2472bfd (the committed RTL)
     - 195 of 200 trials (97.5%, 95% interval 94.3 to 98.9%) decode within
       eight frames, target 95%: met. The first good frame came at frame 4 in
       115 trials and at frame 5 in 63, as on the RTL before the signal test
   * - ``make sim BUILD=large TEST=acq FOFF=-0.01 SEEDS=200 JOBS=2``, commit
       2472bfd
     - 198 of 200 trials (99.0%, 95% interval 96.4 to 99.7%): met, frame 4 in
       105 trials and frame 5 in 72
   * - ``make sim BUILD=large TEST=range EBN0=8 PPM=-200,-180,0,200 SEEDS=20
       JOBS=3``, commit 209f267 (the same RTL)
     - 5,407 timestamps: bias 0.00010 and RMS 0.0172 of a symbol overall, and
       every port and ppm value within 1% and 3% (worst RMS 0.0183, port 1 at
       0 ppm). Five further stamps carried TDRIFT and were left out, one or two
       in four of the 80 trials. The run before this revision reported none,
       because its scoreboard returned before counting flagged stamps
   * - ``make sim BUILD=small TEST=fer EBN0=3.75:0.25:4.5 FRAMES=2000 JOBS=2``,
       commit 2472bfd
     - FER 0.0396, 0.0151, 0.0090 and 0.0005 at 3.75, 4.0, 4.25 and 4.5 dB
       over 1,990 to 2,001 frames a point. The receiver reaches 1e-2 at 4.20 dB
       and the model with ideal synchronization at 3.86 dB, a gap of 0.33 dB:
       missed in this run alone, as on the RTL before
   * - ``make sim BUILD=small TEST=fer EBN0=4.0:0.25:4.25 FRAMES=4000 JOBS=3``,
       commit 2472bfd, merged with the run above by ``dv/tb/fer_table.py FILE
       --k 2``
     - The simulator seeds of a run's links follow their order, so half of
       this run's links (8 of 16 at each point) repeat the first run's, with
       the same counts. Only its other half is merged. Merged, 4.0 dB holds
       55 errors in 4,011 frames (0.0137) and 4.25 dB 25 in 4,006 (0.0062),
       and the receiver reaches 1e-2 at 4.10 dB, a gap of 0.24 dB: met. This
       run alone gives 4.10 dB too
   * - ``make sim BUILD=large TEST=fer EBN0=3.75:0.25:4.5 FRAMES=2000 JOBS=2``,
       commit 2472bfd
     - FER 0.0406, 0.0220, 0.0045 and 0.0015: 1e-2 at 4.12 dB against 3.86 dB,
       a gap of 0.26 dB: met. One link at 3.75 dB delivered a packet with
       SYN_OK and a codeword that was not sent (see the known issues)
   * - ``make sim BUILD=small TEST=fer MOD=QPSK EBN0=3.75:0.25:4.25
       FRAMES=2000 JOBS=2``, commit 2472bfd
     - FER 0.0320, 0.0170 and 0.0065: 1e-2 at 4.14 dB against the model's
       3.86 dB, a gap of 0.27 dB
   * - ``make sim BUILD=small TEST=fer MOD=BPSK EBN0=3.75:0.25:4.25
       FRAMES=2000 JOBS=2``, commit 2472bfd
     - FER 0.0254, 0.0115 and 0.0060: 1e-2 at 4.05 dB, a gap of 0.19 dB
       (4.00 dB before the signal test)
   * - ``make sim BUILD=large TEST=fer MOD=QPSK`` and ``MOD=BPSK``, the same
       points, commit 2472bfd
     - QPSK FER 0.0405, 0.0175 and 0.0070, 1e-2 at 4.15 dB (a gap of
       0.29 dB); BPSK FER 0.0304, 0.0090 and 0.0045, 1e-2 at 3.98 dB (a gap
       of 0.11 dB)
   * - ``make sim TEST=throughput BUILD=large JOBS=1``, commit 209f267
     - 1,997 packets per port of 2,000 frames at 16 iterations (the first
       three frames of each port arrive before lock), no RX_OVERFLOW and no
       DEC_HOSTDROP: met
   * - ``make synth BUILD=large``, commit 209f267, one run
     - 358,386 cells (98,051 registers, area 52,117.9), the clock estimated
       missed by 24 ps. The latest path runs from the timing unit's
       ``error_reg`` into its multiplier, whose RTL did not change; the signal
       test added about 6,800 cells to the build. The spare of 100 ps is not
       met (see the known issues)
   * - ``make unit-cvt_fsync BUILD=small NUM_CORES=1 JOBS=1``, commit 5571513
       (the RTL of 209f267)
     - 15,048 cells, every net routed, no router violation, worst setup
       54.8 ps (slow corner), worst hold 10.1 ps (fast corner). Proved equal in
       three proofs: the signal test (``cvt_fsync_level``) against its RTL, the
       rest of the unit with it as a black box, and the routed netlist against
       the synthesized one. A first run on 209f267 as one proof (15,367 cells,
       53.0 ps) ended undecided at its 1,800 s budget on the loaded machine, so
       the signal test became a part of its own in ``syn/units.mk``
   * - ``make gate BUILD=small``, commit 209f267
     - 126,375 cells; the reset test's 1,608 checks, ``tb_smoke`` (171 checks)
       and ``tb_launch_one_ahead`` (72) pass with both checkers bound
   * - ``python3 dv/regress.py --build large --seed 7 --jobs 1
       tb_launch_sweep``, commit 5be70be
     - passed, every header on its programmed sample
   * - ``python3 dv/regress.py --build <build> --seed <n> --jobs 2 --out build/seed<n>_<build> <tests>``
       with the first-frame and ``tb_rec`` tests, seeds 1 to 8, main fd01669 (the RTL
       before the lock, presence and drift-flag changes)
     - 278 of 312 runs pass (see the seed sweep below). Four runs deliver a
       frame with SYN_OK and an arrival time off by more than 0.1 of a symbol
       (data corruption, see the known issues)
   * - ``python3 dv/regress.py --build large --seed 7 --jobs 2`` with the three ``_busy`` tests, main 41fe3ce
     - ``tb_rec_barker_payload_busy`` and ``tb_rec_missing_headers_busy``
       pass (89 and 63 s), recovery in at most 9.69 and 4.69 slots.
       ``tb_rec_freq_far_busy`` fails on the arrival time of its first frame
       in lock (below), with recovery in at most 10.69 slots
   * - ``python3 dv/regress.py --build small --seed 7 --jobs 2`` with the 23 ``tb_probe`` tests of the small build, main 41fe3ce
     - 22 pass in 3 to 41 s each, ``tb_probe_silent_slots`` fails as listed
       below
   * - ``python3 dv/regress.py --build large --seed 7 --jobs 2`` with the 27 ``tb_probe`` tests of the large build, main 41fe3ce
     - 25 pass in 2 to 99 s each. ``tb_probe_silent_slots`` and
       ``tb_probe_evm`` fail as listed below, each on the arrival time of one
       frame
   * - ``make run-tb_probe_evm BUILD=large SEED=7``, main 41fe3ce
     - mean EVM error sum over reference sum against N0/Es of the plant: at
       10 dB QPSK 0.0775 (0.0731), OQPSK 0.0798 (0.0731), BPSK 0.1439
       (0.1463); at 16 dB QPSK 0.0224 (0.0184), OQPSK 0.0293 (0.0184), BPSK
       0.0397 (0.0367)
   * - ``make run-tb_range_short BUILD=small SEED=7``, main 41fe3ce
     - 155 timestamps over 9 trials: bias 0.0009 and RMS 0.0173 of a symbol
       overall: passes in 30 s with another simulation running
   * - ``make run-tb_range_short BUILD=large SEED=7``, main 41fe3ce
     - 616 timestamps over 9 trials on four ports: bias 0.0013 and RMS 0.0177
       of a symbol overall, worst ppm value and port RMS 0.0210, but one first
       frame in lock fails its syndrome: fails (a known issue below), 137 s
       with another simulation running
   * - ``python3 dv/regress.py --build large --seed 7 --jobs 2`` with the 12 ``tb_rec`` tests, main 41fe3ce
     - all 12 pass, in 32 to 92 s each with another simulation running
   * - ``make run-tb_range_short BUILD=large SEED=7``, with the timing loop's slip detector
     - 616 timestamps: bias 0.0013 and RMS 0.0177 of a symbol overall, every
       figure met and no first frame in lock off, but the first frame in lock
       of port 2 (0 ppm, trial 0) still fails its syndrome: fails
   * - ``make run-tb_rec_oqpsk_pairing`` and ``make run-tb_rec_freq_transient``, both builds, ``SEED=1`` to ``8``, with the timing loop's slip detector
     - pairing passes 16 of 16 runs (0 of 16 before the slip detector),
       transient 13 of 16 (7 of 16 before); see the known issues. These runs
       were made one step before the committed version, whose carrier wait
       clears the timing integrator where this one froze it. The seed sweep
       below repeats both tests on the committed version.
   * - ``make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200 JOBS=3``, main 41fe3ce
     - 194 of 200 trials (97.0%, 95% interval 93.6 to 98.6%) decode within
       eight frames, target 95%: met
   * - ``make sim BUILD=large TEST=acq FOFF=-0.01 SEEDS=200 JOBS=3``, main 41fe3ce
     - 194 of 200 trials (97.0%, 95% interval 93.6 to 98.6%): met
   * - the same two runs on main 10581f7, before the timing loop's slip
       detector and the frame synchronizer's confirmation rule
     - 192 of 200 (96.0%) and 191 of 200 (95.5%)
   * - ``make sim BUILD=small TEST=fer EBN0=3.5:0.25:5.5 JOBS=4``, main 41fe3ce
     - about 1,000 frames a point: FER 0.32, 0.13, 0.063, 0.037, 0.024,
       0.009, 0.0060, 0.0010 and 0 from 3.5 to 5.5 dB. The receiver reaches
       1e-2 at 4.72 dB and the model with ideal synchronization at 3.86 dB, a
       gap of 0.87 dB against 0.3 dB: missed
   * - the same run on main 10581f7, before the timing loop's slip detector
       and the frame synchronizer's confirmation rule
     - FER 0.23, 0.17, 0.070, 0.043, 0.019, 0.016, 0.0040, 0.0010 and 0.0010;
       1e-2 at 4.83 dB, a gap of 0.98 dB
   * - ``make sim BUILD=large TEST=range EBN0=8 PPM=-200,-180,0,200 SEEDS=20 JOBS=3``, main 41fe3ce
     - OQPSK, 20 trials per ppm value, four ports, 5,528 timestamps: bias
       0.00073 and RMS 0.0180 of a symbol overall: met. Worst ppm value and
       port: bias 0.0031 (-200 ppm, port 3), RMS 0.0251 (-200 ppm, port 2).
       Three stamps are more than 0.1 symbol off, two of them first frames in
       lock (-1.39 and +1.04 samples). On main 10581f7 the same run gave bias
       0.00066 and RMS 0.0191 over 5,519 stamps, with nine such stamps
   * - ``make sim TEST=throughput BUILD=large JOBS=1``, main 41fe3ce
     - 1,997 packets per port of 2,000 frames at 16 iterations (the first three
       frames of each port arrive before lock), receive host ready half of the
       time, no RX_OVERFLOW and no DEC_HOSTDROP: met
   * - ``make synth BUILD=large JOBS=4``, commit d593ff3, two runs
     - 347,876 cells (95,649 registers), the clock estimated missed by 16 ps
       on a path inside the modulator's launch control, from the launch grid
       to the high half of its distance (see the known issues)
   * - ``make run-tb_launch_sweep BUILD=small SEED=7``
     - 225 steps, 450 frames on their samples, every event phase with every
       modulation and F; 30 s alone, 120 s with another simulation running
   * - ``make run-tb_launch_sweep BUILD=large SEED=7``
     - the same on ports 0 to 3 in turn; 345 s with another simulation running
   * - ``make run-tb_launch_sweep_random_start BUILD=small SEED=7``
     - 225 steps, 450 frames on their samples; 95 s with another simulation
       running (the random start runs the design two-state, which is faster)
   * - ``make run-tb_launch_sweep_random_start BUILD=large SEED=7``
     - 225 steps, 450 frames on their samples; 83 s with another simulation
       running
   * - ``make run-tb_launch_tset_limit``
     - four mode pairs, refused one sample early and sent at the limit; 12 s
       (small) and 19 s (large)
   * - ``make sim TEST=range BUILD=small EBN0=8 PPM=-180 DELAY=37.42 JOBS=1``
     - OQPSK, 20 trials, 354 timestamps: bias 0.00071 and RMS 0.02068 of a
       symbol; all 400 frames on their samples at the DAC monitor
   * - ``make sim TEST=range BUILD=large EBN0=8 PPM=-180 DELAY=37.42 JOBS=2``
     - OQPSK, 20 trials per port, 1,412 timestamps: bias -0.00008 and RMS
       0.02456 of a symbol over all ports, port 1 RMS 0.03002 against the
       target of 0.03; all 1,600 frames on their samples at the DAC monitor
   * - ``make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200 JOBS=4``, main 42a54d5
     - 198 of 200 trials (99.0%, 95% interval 96.4 to 99.7%) decode within
       eight frames, target 95%: met. First good frame 3 in 59 trials, 4 in
       69, 5 in 44, 6 to 8 in 26, 9 and 10 in 2. The model of the documented
       chain (``python3 dv/sim/acq_compare.py``) decodes 198 of the same 200
       trials, and each misses two that the other decodes
   * - ``make sim BUILD=small TEST=fer EBN0=3.5:0.25:5.5 JOBS=4``, main 42a54d5
     - about 1,000 counted frames a point: FER 0.30, 0.15, 0.093, 0.053,
       0.025, 0.012, 0.0079, 0.0010 and 0.0010 from 3.5 to 5.5 dB. The
       receiver reaches 1e-2 at 4.86 dB and the model with ideal
       synchronization at 3.86 dB, a gap of 1.00 dB against 0.3 dB: missed
   * - ``make sim BUILD=large TEST=acq FOFF=-0.01 SEEDS=200 JOBS=4``, main 42a54d5
     - 198 of 200 trials (99.0%, 95% interval 96.4 to 99.7%): met
   * - ``make sim BUILD=large TEST=acq MOD=QPSK FOFF=0.01 SEEDS=200 JOBS=4``, main 42a54d5
     - 200 of 200 trials (100%, 95% interval 98.1 to 100%): met
   * - ``make sim BUILD=large TEST=acq MOD=BPSK FOFF=0.01 SEEDS=200 JOBS=4``, main 42a54d5
     - 191 of 200 trials (95.5%, 95% interval 91.7 to 97.6%): met, with 4
       trials that find no good frame in 12
   * - ``make sim BUILD=small TEST=fer MOD=QPSK EBN0=4.15 JOBS=4``, main 42a54d5
     - 39 errors in 1,008 frames (FER 0.039) at the model's 1e-2 point plus
       0.3 dB, where the model with ideal synchronization has 0.003: missed
   * - ``make sim BUILD=small TEST=fer MOD=BPSK EBN0=4.15 JOBS=4``, main 42a54d5
     - 12 errors in 1,004 frames (FER 0.012, 95% interval 0.007 to 0.021)
       against the model's 0.003, at the limit of 1e-2
   * - ``make sim BUILD=large TEST=fer EBN0=3.5:0.25:5.5 JOBS=3``, main de14b12
     - about 1,000 counted frames a point: FER 0.29, 0.13, 0.082, 0.029,
       0.010, 0.0100, 0.0060, 0.0099 and 0.0099. The FER stays near 1e-2 from
       4.5 to 5.5 dB, so the crossing at 4.50 dB (a gap of 0.64 dB against
       0.3 dB: missed) rests on points at the limit
   * - ``make sim BUILD=small TEST=fer EBN0=3.5:0.25:5.5 JOBS=3``, main de14b12
     - FER 0.22, 0.10, 0.057, 0.050, 0.026, 0.021, 0.0030, 0.0030 and
       0.0010, 1e-2 at 4.84 dB, a gap of 0.99 dB: missed
   * - ``make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200 JOBS=3``, main de14b12
     - 193 of 200 trials (96.5%, 95% interval 93.0 to 98.3%): met. The model
       decodes 196 of the same trials
   * - ``make sim BUILD=large TEST=range EBN0=8 PPM=-200,-180,0,200 SEEDS=20 JOBS=4``, main 42a54d5
     - OQPSK, 20 trials per ppm value, four ports, 5,728 timestamps: bias
       0.0008 and RMS error 0.0211 of a symbol overall, targets 0.01 and 0.03:
       met. Worst ppm value and port: bias 0.0022 (-200 ppm, port 1), RMS
       0.0260 (+200 ppm, port 0). On main de14b12 the same run gave 0.0006
       and 0.0187
   * - ``make sim TEST=throughput BUILD=large JOBS=1``, main de14b12
     - 1,998 packets per port of 2,000 frames at 16 iterations (the first two
       frames of each port arrive before lock), receive host ready half of the
       time, no RX_OVERFLOW and no DEC_HOSTDROP: met
   * - ``python3 dv/sim/fer_chain.py --ebn0 3.75,4.0,4.25,4.5 --links 4 --frames 120``
     - the model's own chain (its AGC, loops and frame synchronizer, lock rules
       of de14b12) gives FER 0.13, 0.40, 0.045 and 0.036, against 0.017,
       0.005, 0.0012 and 0.0002 with ideal synchronization, so the documented
       loops miss the FER target by themselves (about 480 frames a point, one
       link at 4.0 dB with seven losses of lock)
   * - ``python3 dv/sim/agc_bias.py --runs 12 --frames 24``
     - model timestamp bias with the AGC loop at 8 dB, OQPSK, 12-bit converter,
       signal from -54 to -9 dBFS RMS per rail: +0.10% to +0.53% of a symbol,
       each within 0.23% (95%), with no trend against the level. A settled AGC
       gives +0.32%, so the AGC adds no bias that these 192 timestamps a level
       can resolve

Seed sweep of the first-frame and recovery tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the first-frame tests and the ``tb_rec`` tests at seeds 1 to 8 on the
committed RTL. Every build, list and seed is one regression of two
simulations at a time (three for the first five seeds of the small build's
first-frame list), run as four lists side by side:

.. code-block:: bash

   FIRST="tb_zero_payload tb_probe_evm tb_probe_silent_slots tb_rec_freq_far tb_rec_freq_transient
          tb_range_short tb_acquisition_plus tb_acquisition_minus"
   RECOVERY="tb_rec_rotation tb_rec_oqpsk_pairing tb_rec_slip180 tb_rec_slip_missing_header tb_rec_step20
             tb_rec_unlocked_far tb_rec_midstream_loss tb_rec_failure_count tb_rec_missing_headers
             tb_rec_slip_two_missing"
   run() { python3 dv/regress.py --build $1 --seed $2 --jobs 2 --out build/seed$2_$1_$3 ${@:4}; }
   for S in 1 2 3 4 5 6 7 8; do run small $S FIRST $FIRST; done
   for S in 1 2 3 4 5 6 7 8; do run large $S FIRST $FIRST tb_rec_freq_far_busy; done
   for S in 1 2 3 4 5 6 7 8; do run small $S RECOVERY $RECOVERY; done
   for S in 1 2 3 4 5 6 7 8; do
     run large $S RECOVERY $RECOVERY tb_rec_missing_headers_busy tb_rec_barker_late_true
   done

A cell reads pass when the test's recipe passed, simulation and dump check
both, and every cell was read from the test's own logs. Of the 312 runs,
303 pass. The small build's first-frame list ran on the testbench of
commit feaee7c and the other three lists on that of 744d453. Both came before
the testbench let a failed packet of the carrier-step and power-step tests
carry UNCONF in any number and let the frame before the header after the
20 dB step up carry it (commits 6914ad2, 65224c8 and 283b4e4). On the
committed testbench ``tb_rec_step20`` passes at small seeds 7 and 8 and large
seed 7, where the sweep failed it on those checks. The sweep on commit 47fd607,
the RTL before the signal test, the failure count and the BPSK header window,
passed 301 of 312 runs, and ``tb_rec_freq_far`` then missed its recovery
bound in four of them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - failing check
     - meaning
   * - UNCONF on a failed packet
     - A packet with SYN_OK clear carried UNCONF beyond the number that the
       test then allowed. A failed packet claims no payload, and the signal
       test makes headers next to a disturbance count as missing.
   * - UNCONF on a good packet
     - A good packet carried UNCONF beyond the number the test then allowed,
       after the header that followed a 20 dB power step.
   * - a frame after the step failed
     - Of the 14 frames after the first good one after the 20 dB step up,
       one failed its syndrome (as on commit 47fd607 at the same seeds).
   * - RX_LOSS without four failures
     - A loss of lock came with fewer than four failed frames, as missing
       headers with a signal present now add to the count (as on commit
       47fd607 at the same seed).
   * - codeword not sent (decoder)
     - A frame whose payload the test turned over symbols 30 to 69 was
       decoded to another codeword with SYN_OK, and the model's decoder ends
       on the same word (see the known issues).

.. list-table::
   :header-rows: 1
   :widths: 20 6 9 9 9 9 9 9 9 9

   * - test
     - build
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ``tb_zero_payload``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_probe_evm``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_probe_silent_slots``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_freq_far``
     - small
     - pass
     - pass
     - UNCONF on a failed packet
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_freq_transient``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_range_short``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_acquisition_plus``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_acquisition_minus``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_zero_payload``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_probe_evm``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_probe_silent_slots``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_freq_far``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_freq_transient``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_range_short``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_acquisition_plus``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_acquisition_minus``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_freq_far_busy``
     - large
     - pass
     - UNCONF on a failed packet
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_rotation``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_oqpsk_pairing``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_slip180``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_slip_missing_header``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_step20``
     - small
     - pass
     - pass
     - UNCONF on a good packet
     - pass
     - UNCONF on a good packet; a frame after the step failed
     - pass
     - pass
     - UNCONF on a failed packet; UNCONF on a good packet
   * - ``tb_rec_unlocked_far``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_midstream_loss``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_failure_count``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_missing_headers``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_slip_two_missing``
     - small
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_rotation``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_oqpsk_pairing``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_slip180``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_slip_missing_header``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_step20``
     - large
     - pass
     - UNCONF on a good packet; a frame after the step failed
     - pass
     - pass
     - pass
     - pass
     - UNCONF on a failed packet; UNCONF on a good packet
     - pass
   * - ``tb_rec_unlocked_far``
     - large
     - pass
     - RX_LOSS without four failures; UNCONF on a failed packet
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_midstream_loss``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_failure_count``
     - large
     - pass
     - codeword not sent (decoder)
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_missing_headers``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_slip_two_missing``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_missing_headers_busy``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``tb_rec_barker_late_true``
     - large
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass

Coverage
~~~~~~~~

We measure line and branch coverage of the RTL in Verilator, because the
project's simulator counts none. ``make coverage`` runs the tests of ``make
test`` on both builds, through each test's own recipe, but for the tests listed
in ``dv/cov/left_out.txt`` (see Tests left out below). ``make release-regress``
runs every test, those included, into ``build/release``. Only the simulation
step of a recipe is replaced. A recipe that starts its simulations from
``dv/tb/sim_run.py`` (``tb_range_short``) hands the replaced step on to every
part, and lists the parts under ``make -n``, so they are planned and counted
like any other simulation. The testbench is built once in Verilator for each file list,
top and parameter set, with ``--timing --assert --coverage-line
--coverage-user``, and run with the test's plusargs and
``+verilator+seed+$(SEED)``. Stimulus generators and the Python checks of a
recipe run as they do under ``make test``. A unit test that does not depend on
the build runs the same recipe in both builds, so it runs once and counts for
both. A test that starts the design from random register values gets
``+verilator+rand+reset+2`` instead, which randomizes every variable of the
Verilator model, the testbench's included, at time zero. The target is 90% of
the lines and 90% of the branches of the RTL.

Each model is verilated first and then compiled with make. Verilator groups
its generated files into as many as the build has compiler processes, and a
build counts as that many of the ``JOBS`` cores: four for the top-level
testbench, two for the bare design and one for a unit testbench, never more
than ``JOBS``. A test counts as one core. Verilator's own runtime
(``verilated.cpp`` and the files beside it) is the same for every model
compiled with the same flags, so the first model to finish leaves its objects
in ``models/runtime_*`` and the later ones copy them in after verilating. A
unit testbench then compiles only its own code (``tb_common_ram`` took 25 s of
processor time with the runtime and 4 s without).

Ready work starts longest path first. A build is ranked by its own time plus
that of its longest test, or of all its tests spread over ``JOBS`` cores when
that is more, and a test by its own time. The times come from
``durations.json`` of the previous run in the same output folder, or else
from ``dv/cov/times.txt`` when one is committed.
Work that neither has timed gets fixed first estimates, which start the
top-level testbench's builds first and its tests ahead of the unit builds. The
times decide only the order of work. A test starts as soon as all its models are
built. New tests join through ``make list-tests`` with no change to the
coverage scripts.

The testbenches are compiled at ``-O1``. The top level took over 20 minutes
to compile with Verilator's default ``-Os``, and at ``-O0`` the testbenches
simulate seven to ten times slower (``tb_loopback_qpsk_f1`` took 90 s of
processor time at ``-O0`` and 9 s at ``-O1``, ``fsync_qpsk_r1`` 7.5 s and
1.1 s). The bare design only runs for no time and is compiled at ``-O0``.

Verilator inlines a task or function into every call unless it carries the
``/*verilator no_inline_task*/`` pragma, and it never splits a coroutine into
several functions. Every task of ``tb_top`` and its tests carries the pragma,
and so do ``check()`` and ``fail()``. A new task must carry it too. Verilator
then warns (IMPURE) that these tasks read and write the module's variables,
which ``tb_top.sv`` waives. The pragma is a comment to the project's simulator.

Without the pragma, the test-selection ``initial`` block held every test with
every task inlined, ``check()`` 5,232 times and ``axil_write()`` 565 times. The
small build then had about 80,000 variables and 400,000 references to them,
against 9,600 and 65,000 with the pragma. Verilator's gate
pass looks for duplicate logic, and for each variable written at one place
only it walks every read in the block that writes it. Over that one block the
pass took 670 of the 735 s of the small build's conversion (stage
``077_gate`` in the file that ``--stats`` writes), a time that grows with the
square of the testbench. With ``-fno-dedup`` the same conversion took 73 s,
and the pass found nothing to merge in any case. The C++ came to 50 MB, of
which 577,000 of 763,000 lines were the tests.

Four test tasks stay inlined, because they write ``strobe_close`` or
``strobe_stretch`` with a blocking assignment while the strobe process clears
them with a non-blocking one, and Verilator refuses that mix (BLKANDNBLK) in a
task it does not inline. They are ``probe_regs()``, ``probe_strobe_gaps()``,
``test_strobe_error()`` and ``test_launch_sweep()`` with ``sweep_step()``, and
with them ``run_test()`` and ``run_probe_test()``, which call them.
``run_test()`` starts each test through ``TB_TEST_FORK``, which in Verilator
is a fork of its own, so that an inlined test compiles as a function of its
own. In the project's simulator it is a plain call, because a forked process
draws from a random generator of its own and would change the stimulus of the
seed. Verilator's random stream differs from the simulator's anyway, so each
test sees other stimulus there. Handing the caller's random state to the fork
was tried, but Verilator does not compile ``process::self()`` inside the
test-selection task.

The table gives the builds of ``tb_top`` with the tasks inlined (commit
7f8e529) and with the pragma, each in a coverage run with two jobs (``make
coverage COV_BUILDS=small JOBS=2`` with a handful of tests, and the same for
the large build). Conversion is Verilator's processor time as its report in
``models/*.log`` gives it. Compile is the processor time of the
C++ at ``-O1`` with two compiler processes, Verilator's runtime left out,
taken by running the model's make again under ``/usr/bin/time`` while the
machine was shared with other work (load average 13 to 17). With the machine
mostly idle the two builds with the pragma compiled in 136 s and 227 s. Wall
is the whole build as ``durations.json`` records it, and the coverage runs with
the tasks inlined shared the machine too (load average about 15).

======= ========= ============ ========= ======== =========
build   tasks     conversion   compile   wall     C++
======= ========= ============ ========= ======== =========
small   inlined   653 s        948 s     1,108 s  50 MB
small   pragma    9 s          177 s     85 s     12 MB
large   inlined   636 s        1,145 s   1,092 s  64 MB
large   pragma    14 s         285 s     126 s    25 MB
======= ========= ============ ========= ======== =========

The tests also run faster in Verilator. In the small build
``tb_rules_decision_latency`` took 346 s before and 56 s after,
``tb_stream_end_slip`` 340 s and 49 s, and ``tb_slip180`` 28 s and 8 s, and in
the large build ``tb_stream_end_slip`` took 410 s and 107 s.

The change left every top-level test's ``sim.log`` in the simulator the same
at seed 7, line for line but for the source line numbers in messages (139
tests of both builds, ``dv/regress.py --jobs 2``). In Verilator the tests of
the table's runs (``tb_smoke``, ``tb_slip180``, ``tb_probe_regs``,
``tb_rules_regs``, ``tb_rules_decision_latency`` and ``tb_stream_end_slip`` in
the small build, ``tb_probe_regs`` and ``tb_stream_end_slip`` in the large)
printed the same logs and wrote the same packet and LLR dumps before and after,
and hit the same coverage points of the RTL. Only the counts of some
combinational blocks of the register file and a FIFO went up about threefold,
because Verilator now evaluates them more often.

The modulator's unit testbench had the shape of the old ``tb_top`` (one
function of 207,000 lines, built in 2,430 s in a coverage run on the loaded
machine) and forks each scenario call (``TB_MOD_FORK``). Its build then took
119 s with two processes.

The launch tests (``tb_tx_launch`` and the two launch sweeps) take most of
their time at F = 8 and 16, and in Verilator the small build's sweep took 960
s even when cut to F = 1 to 4. The coverage run therefore passes
``LAUNCH_ARGS=+log2f_max=2`` to every recipe, so these tests sweep F = 1, 2
and 4 under coverage. The loopbacks still launch every modulation at every F,
so the launch cover point keeps all its bins.

.. code-block:: bash

   make coverage                      # both builds, seed 7
   make coverage COV_BUILDS=small     # one build
   make coverage COV_TESTS="dec_random tb_smoke"
   make release-regress               # every test, none left out

Tests left out
^^^^^^^^^^^^^^

Every test runs in the simulator, in CI or in the release regression, so the
coverage run needs only the tests that reach the figures and every bin of the
cover points. Each test it leaves out has a line in ``dv/cov/left_out.txt``
with its reason. A line that names a test which its build no longer has stops
the run, and a new test of ``make test`` joins the coverage run until the list
is ranked again.

The list is ranked from the data of a finished run of every test under
coverage, which ``make release-regress`` gives:

.. code-block:: bash

   make release-regress SEED=7
   python3 dv/cov/rank.py --run build/release           # prints the curve
   python3 dv/cov/rank.py --run build/release --write   # rewrites the list
   python3 dv/cov/rank.py --run build/release --check   # fails if the list differs

``rank.py`` reads the points of each passing test through the coverage
script's own merge, so a point counts exactly as in the summary, and it
figures the percentages over the bare designs and the kept tests as the
coverage run will. It takes tests one at a time, each time the one that adds
the most points not yet hit per second of cost. The points are the line and
branch points of the RTL and the bins of the test plan's cover points. One bin
weighs more than all line and branch points together, so a test that hits a
missing bin always comes ahead of one that adds only lines and branches. The
cost of a test is the processor time that Verilator reports for its
simulations plus the rest of its recipe's time, so the load of the machine
does not stretch it. The first test that needs a testbench model also pays
that model's build, and the builds of the two bare designs are always paid. A
unit test that runs the same recipe in both builds is a single candidate.

The list stops at the first test after which lines and branches are both at
93% or more and every bin is hit. That is three points over the goal, so that
a small change of the RTL does not take CI below it. ``--stop`` sets another
figure. The build of the top-level testbench costs more than most tests, so
the first test taken decides which build a ranking pays for, and the rest
follows from it. The ranking is therefore made three times, over the tests of
the small build, of the large build and of both (the unit tests that run the
same recipe in both builds take part in each), and the cheapest list that
meets the rule is kept. Every curve is printed in full.

Each test left out gets the points and bins that it adds beyond the kept
tests, with its cost in seconds. Known issues of either list are never taken,
because their points would not count, and neither is a test whose recipe runs
no simulation that the coverage run can see. These are the model's self-tests.
``tb_range_short`` is left out because the runs of the committed ranking could
not see its simulations. They count now, and alone in the small build it passes
under coverage with its 3 simulations in 50 s, reaching 90.6% of lines and
90.3% of branches (``make coverage COV_BUILDS=small COV_TESTS=tb_range_short
JOBS=1``). It has not been ranked since.
A test that the run did not measure keeps its earlier line, or stays in the
coverage run if it had none. A test that failed there does the same, but a
left-out one gets its failure as the reason. More than one run can be given
with ``--run``, and a later run takes the place of the earlier ones for the
tests it ran, so that tests lost from a long run can be measured alone with
``make coverage COV_TESTS=...``. The header of the list names the command and
every run with its commit and the time it ended.

The committed list was ranked from ``make release-regress SEED=7 JOBS=8`` on
commit 7f8e529. In that run the tests of the earlier list were stopped before
they finished, so they were measured again on the same RTL with ``make coverage
SEED=7 COV_BUILDS=... COV_TESTS=...`` in three runs, which the list's header
names. Of the 214 passing tests that could be taken, the ranking keeps 18 of
the small build:

============================== ===== ================================================
kept test                      s     adds beyond the other kept tests
============================== ===== ================================================
``tb_probe_slip_modes``        116   8 points, BPSK at 0 degrees
``tb_smoke_random_start``      1     15 points
``tb_probe_regs``              3     7 points, a read of WO and a write of RO
``tb_power_step``              33    5 points, ET ran out
``tb_stream_end_disable``      62    locked to search
``tb_stream_end_tset``         25    2 points
``tb_rec_slip_two_missing``    77    2 points, QPSK at 0 degrees, 5 to 15 iterations,
                                     an unconfirmed frame
``tb_loopback_oqpsk_f4``       71    2 points, OQPSK launched at F = 4
``tb_commit_rx``               38    2 points
``tb_probe_hostdrop_ports``    52    14 points, a packet dropped
``tb_oqpsk_phases``            77    4 points, OQPSK at 0 degrees
``tb_loopback_qpsk_f4``        83    QPSK launched at F = 4
``tb_launch_tset_limit``       196   OQPSK launched at F = 8
``tb_loopback_qpsk_f8``        137   2 points, QPSK launched at F = 8
``tb_loopback_bpsk_f8``        254   BPSK launched at F = 8
``tb_probe_grid_lead_min``     355   QPSK launched at F = 16
``tb_rules_decision_latency``  388   6 points, OQPSK launched at F = 16
``tb_loopback_bpsk_f16``       407   2 points, BPSK launched at F = 16
============================== ===== ================================================

The cost is in seconds of those runs, and the first test also pays the small
build's testbench (1,209 s). No other testbench is built. The kept tests reach
1,111 of 1,146 lines (96.9%), 1,701 of 1,750 branches (97.2%) and all 55 bins,
where every passing test together reaches 98.4% and 99.1%. Lines and branches
pass 93% after the fourth test. The other fourteen are taken for bins, the last
six (1,737 s together) for the launch bins at F = 8 and 16. The estimate for
the whole run is 3,729 s, of which 1,353 s are builds (the testbench and the
two bare designs, as wall time of builds that hold up to four cores) and
2,376 s tests. The earlier list came to 13,194 s on the same terms. The large
build alone never hits QPSK launched at F = 8 or BPSK at F = 16, and the
ranking over both builds starts with ``tb_zero_payload`` of the large build,
pays both testbenches and keeps 14 tests for an estimated 5,791 s.

Three points exist only in the large build, the last stage of the decoder's
row tree at sixteen lanes (``cvt_dec_rows.v`` line 298), and the kept tests
miss them. Every other point of the large build is also a point of the small
build. No test under coverage now runs more than one port, while the
regression in the simulator still runs every test of the large build.

The list was checked with ``make coverage SEED=7 JOBS=4 COV_OUT=build/cov`` on
commit 7f6966c, run under ``/usr/bin/time -v`` while other work loaded the
machine (load average 11 to 25). It met every check with exactly the figures
of the ranking: 1,111 of 1,146 lines (96.9%), 1,701 of 1,750 branches (97.2%)
and all 55 bins. It took 2,059 s of wall time and 4,214 s of processor time.
Of the wall time, the testbench's build took 1,088 s and the longest test
(``tb_loopback_bpsk_f16``) 538 s.

The tests added with the receive changes (``tb_bpsk_gaps``,
``tb_first_frames``, ``tim_presence`` and five ``fsync`` unit tests) were
weighed on commit 47fd607 against the kept tests, without a new run of every
test. ``make coverage SEED=7 JOBS=1`` measured the kept tests, and the new
tests were then run one at a time in the small build (``make coverage
COV_BUILDS=small COV_TESTS=... JOBS=1``). ``tb_bpsk_gaps`` is a known issue and
is not taken. The table gives each of the others with its cost as ``rank.py``
counts it and the points it adds.

=========================== ===== ============= ================================
test                        s     build s       points beyond the kept tests
                                                (with ``fsync_early_settle_qpsk``)
=========================== ===== ============= ================================
``fsync_early_settle_qpsk`` 2     32 (fsync)    9
``fsync_drift_qpsk``        2     32 (fsync)    7 (0)
``fsync_drift_oqpsk``       2     32 (fsync)    7 (0)
``fsync_bpsk_early_idle``   3     32 (fsync)    5 (0)
``fsync_bpsk_three_errors`` 2     32 (fsync)    5 (0)
``tim_presence``            8     31 (tim)      1 (1)
``tb_first_frames``         209   none          18 (12)
=========================== ===== ============= ================================

By points per second, ``fsync_early_settle_qpsk`` comes first and is kept. It
raises the estimate of the run from 691 s to 726 s, or 5%. The next is
``tb_first_frames``, which would add another 30%, and so it is left out with
the rest. Its points are the rival grid's count in the frame synchronizer
(``cvt_fsync.v`` line 658), a run count of the coarse unit (``cvt_cfc.v`` line
328) and entries of the demapper's reciprocal table. We ran the older
``fsync``, ``tim``, ``cfc_loop`` and ``demap_random`` unit tests under coverage
in the small build too (46 tests, every one passed), and they reach every
point that the new tests add.
No new test therefore reaches a point that nothing else does, and none was
kept beyond the cost.

Both runs of ``make coverage SEED=7 JOBS=1`` on commit 47fd607 shared the
machine with other work (load average 20 to 29) and were timed with
``/usr/bin/time -v``.

=========================== ============ ============ ====== ====== =========
list                        lines        branches     bins   wall   processor
=========================== ============ ============ ====== ====== =========
18 tests, before            1,146/1,179  1,763/1,814  55/55  719 s  674 s
                            (97.2%)      (97.2%)
19 tests, with              1,149/1,179  1,769/1,814  55/55  858 s  800 s
``fsync_early_settle_qpsk`` (97.5%)      (97.5%)
=========================== ============ ============ ====== ====== =========

The second run met the figures that the ranking predicted. Most of its extra
time is the load, because the same 18 tests took 370 s of Verilator's
processor time against 322 s and the same three builds 351 s against 294 s.
The kept test itself took 1.4 s and the fsync testbench's build 30 s.

What counts
^^^^^^^^^^^

Verilator places its points at source positions and names their kind. We take
them as follows.

============ =============================================================================
figure       points
============ =============================================================================
lines        Verilator's ``line`` points: each block of statements that runs as a unit,
             such as the body of an ``always`` block, of an ``if`` or ``else`` arm, or of
             a ``case`` item
branches     Verilator's ``branch`` points, which are both arms of every ``if`` (an ``if``
             without ``else`` still has its empty arm) and of every ``?:``, and every
             ``case`` item and ``default``
============ =============================================================================

Verilator files a ``case`` item under ``line`` only, so we count it in both
figures.

Only files under ``rtl/`` count. A point is identified by its file, line,
column and kind, so the instances of a module, its parameter sets and all the
tests share it, and it is hit when any of them hit it. Every point of
``cvt_top`` at the parameters of each build is also counted, taken from a build
of the bare design that is run for no time, so a module that no passing test
reaches shows as missed instead of dropping out of the total. Points that exist
only at the parameters of a unit testbench count as well. Code in a generate
branch that neither build nor any unit testbench elaborates has no points and
is not seen.

Coverage comes from passing tests only. A simulation passes when the binary
exits with 0, prints no ``%Error``, reaches ``$finish`` and writes its data,
and a test passes when all its simulations and the rest of its recipe pass. Tests
without a simulation (the model's self-tests) are listed and not run.

Pass and fail
~~~~~~~~~~~~~

The run fails when a testbench does not build in Verilator, when a test fails
in Verilator, when a data file or a line of the exclusion or cover-point lists
cannot be read, when a cover point of the test plan is missing from the data,
when a bin of one of them is missed, or when lines or branches are below 90%.
A line of ``dv/cov/left_out.txt`` that cannot be read or names a test that its
build does not have stops the run too. A test listed in
``dv/known_issues.txt`` that fails is reported as known and does not fail the
run, and so is a test listed in ``dv/cov/known_issues.txt``, which holds the
tests that fail in Verilator only, each with its reason. A testbench that does
not build always fails the run. The last line of the
summary gives every reason for a failure, or says that the run passed.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/cov/exclusions.txt`` with its reason. A rule
names a path pattern, or a file and line together with text that must still be
found on that line, so a rule whose line has moved stops the run instead of
hiding another line. Verification code under ``dv/`` is excluded as a whole,
and so is the ``std`` package that Verilator compiles into a testbench that
uses its classes. Every point outside ``rtl/`` must be matched by a rule, or
the run stops.

Cover points
~~~~~~~~~~~~

The covergroups of ``tb_top`` and of ``dv/checkers/cvt_cover_points.sv`` and
the ``cover property`` statements of the checkers are collected with
``--coverage-user``. The cover-point checkers are bound in the top-level
testbench only, to unit ports where these show the point: the frame
synchronizer's lock state and first payload symbol, the decoder core's take
and finish, the decoder's events and the register file's AXI4-Lite channels.
The carrier rotation is read from the frame synchronizer's rotation register,
because no port carries it.

``dv/cov/cover_points.txt`` lists the cover points of the test plan, each with
a pattern for its bins and their number. The summary gives each point's bins as
hit or missed, and a point whose bins are not all found in the data fails the
run. A missed bin fails it too, because the shortened list of tests must still
reach every bin. All other bins and
properties are listed after them with their counts. Note that
``get_coverage()`` returns 0 in Verilator and ``binsof`` is ignored, so the
figures are read from the data files and not from the testbench.

==================================== ============================================== ======
cover point                          bins                                           source
==================================== ============================================== ======
launch modes by F                    MOD x LOG2F of frames the DAC monitor checked  tb_top
lock states                          search, verify, locked                         fsync
lock transitions                     search to verify, verify to search, verify to  fsync
                                     locked, locked to search
ambiguity hypotheses                 QPSK and OQPSK at 0, 90, 180 and 270 degrees,  fsync
                                     OQPSK at 90 and 270 with its rails swapped;
                                     BPSK at 0 and 180 listed apart
decoder iteration counts             0, 1 to 4, 5 to 15, 16                         decoder
early termination                    ET off, ET stopped before MAX_ITER, ET ran out decoder
host drops                           packet written, packet dropped                 decoder
register access types                reads and writes of RO, RW, W1C, WO and        registers
                                     unmapped addresses, writes with all or some
                                     byte strobes
==================================== ============================================== ======

Output
~~~~~~

=========================== ====================================================
file in ``build/cov``       contents
=========================== ====================================================
``summary.txt``             per-module and total figures, cover points,
                            exclusions, every test with its result, and the
                            tests left out with their reasons
``merged.dat``              merged data of the passing tests and the bare design
``annotate/``               sources annotated by ``verilator_coverage``
``models/``                 one Verilator build per testbench, with its log
``durations.json``          each build's and test's time, to order the next run
``small/run``                each test's logs, dumps and ``coverage.dat``
``large/run``                the same for the large build
=========================== ====================================================


Continuous integration
----------------------

``.ci/run`` runs on a clean clone, as root and with an empty ``HOME``. It
installs NumPy, SciPy and galois with pip and then runs the steps below in
order, each with as many jobs as ``nproc`` gives. ``nproc`` counts only the
cores the run may use, so ``taskset -c 0,1 bash .ci/run`` runs every step with
two jobs. As each step ends the script prints its wall time and the processor
time of its processes, and at the end a table of both. The first step that
fails ends the run with its exit code.

The regression starts the slowest tests first, so that no long test is left
running alone at the end. It takes their times from ``durations.json`` in its
output folder, and in a clean clone from ``dv/test_times.txt``, which
``dv/regress.py --save-times`` writes. The coverage run orders its work the
same way from ``dv/cov/times.txt``, which ``run_cov.py --save-times`` writes
(``make coverage COV_OPTIONS=--save-times``). No such file is committed yet, so
a clean clone orders the coverage run by its fixed first estimates. The times
decide only the order, never a result.

CI runs the whole regression of the small build in the simulator, the large
build's tests in which its ports meet or that need its sixteen lanes (37 of
its 160, see Release regression below), and under coverage the 19 tests of the
small build that ``dv/cov/left_out.txt`` keeps (see Tests left out). The
table gives each step's wall time and the processor time of its processes as
``.ci/run`` printed them, on clean clones of commit 8b013cb with an empty
``HOME``. The two runs were made side by side on a machine of eight cores, one
confined to two cores (``taskset -c 0,1 bash .ci/run``) and the other to the
remaining six (``taskset -c 2-7``), with every other process of the machine
moved off cores 0 and 1 first.

=========== ============= ============= ============= ============= ===========================================
step        two cores     two cores     six cores     six cores     note
            wall          processor     wall          processor
=========== ============= ============= ============= ============= ===========================================
packages    4 s           4 s           3 s           3 s           pip, with the packages already installed
tables      13 s          14 s          14 s          15 s
lint        11 s          10 s          11 s          10 s
elab        1 s           1 s           1 s           1 s
formal      53 s          69 s          51 s          68 s          both proofs side by side
test-small  984 s         1,778 s       576 s         2,162 s       176 passed, 11 failed as known issues
test-large  631 s         1,255 s       308 s         1,672 s       36 passed, 1 failed as a known issue
mutants     49 s          91 s          26 s          117 s         27 killed, 2 waived
coverage    456 s         818 s         220 s         876 s         18 tests, one testbench build
total       2,202 s       4,040 s       1,210 s       4,924 s
=========== ============= ============= ============= ============= ===========================================

On two cores the whole took 37 minutes against the aim of 90, and on six
cores 20 minutes against the aim of 30 for eight. No run on all eight cores
was made on this commit. An earlier rehearsal on eight cores, on commit
c1cd9e7 with the large build's list at 31 tests and other runs loading
the machine, passed in 1,467 s (24 minutes) with 4,667 s of
processor time. Every step takes its jobs from ``nproc``, so a run on eight
cores should take no longer than the one on six. Before these changes the script took
about 78 minutes on eight cores and about 340 minutes of processor time, most
of it in the coverage run.

Three changes brought it within the aims. The large build's regression keeps
only the tests in which its ports meet (Release regression below). The
coverage run keeps the fewest tests that reach its goals, ranked from measured
data (Tests left out). The top-level testbench's build in Verilator, which
spent twelve minutes per build in Verilator's gate pass and about twenty in
all, now takes about one minute (68 s in the six-core run, see Coverage).
No check inside a test was changed. The small build's
regression now holds most of the time, and its longest tests
(``tb_launch_sweep`` at 76 s and ``tb_rules_tset_point`` at 50 s with two
jobs) set the least wall time of its step on many cores.

``.ci/run`` on a clean clone of commit 1e53311, with the receive changes,
the new tests and the test lists of this revision, passed in 1,033 s on eight
cores with 5,949 s of processor time: test-small 376 s (2,650 s of processor
time), test-large 315 s (2,136 s), mutants 73 s and coverage 190 s (877 s).
The machine was busy with measurement runs during the first steps. Its
coverage run reached 1,146 of 1,179 lines (97.2%) and 1,763 of 1,814 branches
(97.2%) and hit all 55 bins. No run on two cores was made of this revision.
By its processor time it should take about 50 minutes there.

``.ci/run`` on a clean clone of commit 5571513, with the signal test of the
frame close and its tests, passed in 885 s on eight cores with about 5,360 s
of processor time: test-small 308 s (2,347 s of processor time), test-large
263 s (1,721 s), mutants 52 s and coverage 206 s (1,062 s). Other runs loaded
the machine throughout. Its coverage run reached 1,168 of 1,196 lines
(97.7%) and 1,819 of 1,858 branches (97.9%) and hit all 55 bins. By its
processor time a run on two cores should take about 50 minutes.

The coverage run of both measured runs reached 1,111 of 1,146 lines (96.9%)
and 1,701 of 1,750 branches (97.2%) and hit all 55 bins of the test plan's
cover points, the figures that its ranking predicted.

Mutant row 30, a wrong sign of the cosine in one quadrant of the coarse
unit's sine table, survived ``cfc_loop`` once the coarse word was held after
acquisition, because that test now measures one held word. It runs against
``tim_lock`` instead, which chains the coarse unit into the timing loop and
kills it. Rows 5 and 31 left the table because their lines are gone, and rows
32 and 33 were drawn to replace them (``python3 dv/mutants/draw.py --count 2
--control 2 --seed 17``). Row 34 was drawn later from ``rtl/tx/cvt_mod.v``
and added (``--count 1 --control 1 --seed 19 --within rtl/tx/cvt_mod.v``). It
lets ``s_frame_ready`` rise whenever the modulator is out of reset, and
``mod_launch`` kills it with 69 of its 195 checks failed. Row 33 runs against
``txq_random``, one of the active tests, which kills it with 3,697 of its
12,653 checks failed at ``SEED=7``.

The clock work then removed the lines of rows 13 (the register file's write
decode) and 32 (the DAC saturation, which eqy had proved equivalent), so both
left the table, and rows 35 and 36 were drawn (``--count 2 --control 1 --seed
23``). Row 36 does not build and left the table too, which gives 30 rows.
Row 35 lets the shaping filter accumulate outside a computed sample. Only a
computed sample latches the output, and the next window restarts the
accumulator at its first tap, so no output changes. eqy proves the mutated
modulator equal to the committed one (``dv/mutants/equiv/35``), as it does
row 26 in the timing loop, and both rows are the waivers. Row 29 (the I
rail of the coarse unit's lag line held at zero) survived ``cfc_loop`` once the coarse loop acquired in three blocks as a
running mean, because the lag sum then still finds the offset from the Q
rail at half its magnitude. It runs against ``tb_zero_payload`` instead,
which fails two frames with it.

=========================== ================================================ ===============================
run                         result                                           time
=========================== ================================================ ===============================
``make mutants JOBS=4``     28 killed, 0 survived, 2 waived (26, 35)         on the committed RTL
``equiv/prove.sh 26``       proved (commit 6c78055)                          433 s wall, 141 s processor
``equiv/prove.sh 35``       proved (commit 1e53311)                          about 580 s wall on a busy machine
=========================== ================================================ ===============================

Neither ``make mutants`` nor CI runs the proofs, which were run by hand.

Release regression
~~~~~~~~~~~~~~~~~~

CI leaves some tests to the release regression, which must pass before a
release. ``make test BUILD=<build> SEED=7 REGRESS_SET=release`` runs CI's tests
of a build together with that build's lines of ``dv/release_tests.txt``, and
``make release-regress`` runs every test of both builds under coverage into
``build/release``, those of ``dv/release_tests.txt`` and
``dv/cov/left_out.txt`` included. Neither runs in CI.

Each line of ``dv/release_tests.txt`` gives a build, a test and the reason why
CI leaves it out. ``make list-tests BUILD=<build>`` prints CI's tests, and with
``REGRESS_SET=release`` every test of the build. A line that names a test its
build does not register stops the planning of ``make test`` and of the
coverage run, so a renamed test cannot drop out of both runs unseen. Every test
still runs alone by name, for example ``make run-tb_launch_sweep BUILD=large``.

A test leaves CI for one of two reasons: it is a large-build test that checks
one port's rule through the same RTL that the small build runs, or it only
repeats a load that another CI test gives. No check inside a test was changed
for this. The large build keeps in CI the decoder and register file unit tests
at its own parameters and the tests in which its ports meet or that need its
sixteen lanes. These are ``tb_large_smoke``, ``tb_ports_finish_stall``,
``tb_throughput``, ``tb_probe_regs``, ``tb_probe_tset_ports``,
``tb_probe_tx_packets``, ``tb_probe_tx_disable_encoder``, ``tb_probe_tx_cut``,
``tb_probe_reset_traffic``, ``tb_probe_hostdrop_ports``, the five large-build
probes, the recovery tests with the decoder kept busy and
``tb_rules_decision_latency``, whose last part has every port decoding at 16
iterations. ``tb_fer_short`` stays because the frame error rate depends on the
decoder's lanes, and ``tb_launch_sweep_random_start`` because it is the only
test that starts the four-port design from random register values.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - large-build tests left to the release regression
     - reason
   * - unit tests of ``cfc``, ``ffc``, ``tim``, ``fsync``, ``mod``, ``rxfe``,
       ``enc``, ``demap`` and ``common``, and the model's self-tests (80)
     - the same simulation or script as in the small build
   * - ``tbase_directed``, ``txq_directed``, ``txq_random``
     - the same simulations as the small build's ``tbase_directed_4``,
       ``txq_directed_4`` and ``txq_random_4``, the last of which asks for 80
       frames where the large build's asks for 20
   * - recovery tests of port 0 (15), ``tb_acquisition_plus`` and
       ``_minus``, ``tb_probe_bpsk_failures``, ``tb_probe_failure_discard``,
       the stream-end tests (5), ``tb_launch_tset_limit``
     - port 0 alone, run in the small build through the same RTL. The busy
       forms of the recovery tests stay in CI.
   * - rules tests of one port (6), ``tb_probe_rx_disable``,
       ``tb_probe_rx_disable_missing``, ``tb_probe_commit_capture``,
       ``tb_probe_ingest_pause``
     - the last port alone, run in the small build through the same RTL
   * - ``tb_rules_regs``, ``tb_probe_pps``, ``tb_probe_axil``
     - the shared registers, the time base's 1PPS capture and the register
       bus with one port or none, run in the small build. ``tb_probe_regs``
       checks the fields of every port.
   * - ``tb_launch_sweep``
     - one port at a time through the steps of the small build's sweep. The
       sweep from random register values covers every port of the build, and
       ``tb_probe_encoder_race`` sends each port's frame exactly LEAD_MIN
       ahead.
   * - ``tb_probe_grid_lead_min``
     - one port at a time, with the six modes that the small build runs on its
       port

Six tests of the large build check a rule of each port but run it on all four
ports at once, so the ports meet in them and they stay in CI:
``tb_probe_tset_inflight``, ``tb_probe_silent_slots``, ``tb_probe_slip_modes``,
``tb_probe_evm``, ``tb_zero_payload`` and ``tb_range_short``. The large build
is also where ``tb_probe_silent_slots`` failed at other seeds and where the
range run delivered a frame with a wrong arrival time (see Known issues).

Two tests of the large build stay in CI although they check single ports.
``tb_probe_strobe_gaps`` and ``tb_probe_commit_unlocked`` run modes on ports 1
to 3 that the small build's runs never reach on its one port: OQPSK at F = 2,
BPSK, and QPSK at F = 4 under strobe gaps, and commits to BPSK, to QPSK at F =
4 and to OQPSK at F = 1 while searching.

The small build leaves nothing to the release regression. Its list was
compared for exact repeats and clear subsets of other CI tests, and none was
found. The nearest pair, ``tb_pps`` beside ``tb_probe_pps``, differs in the
1PPS pulses, which last 3 to 40 cycles in ``tb_pps`` and 3 to 8 in the probe.

The release regression last ran on commit 3eba9f5 on 2026-12-21. ``make test
BUILD=large SEED=7 REGRESS_SET=release JOBS=2`` ran the large build's 160 tests
in 1,200 s with 3,198 s of processor time, and its longest test was
``tb_launch_sweep`` at 202 s. 153 passed and 7 failed as listed in
``dv/known_issues.txt`` (``cfc_offset``, ``tb_fer_short``,
``tb_probe_rx_disable``, ``tb_probe_rx_disable_missing``, ``tb_rec_freq_far``,
``tb_rec_slip_last_frame`` and ``tb_rules_commit_wait``). The small build's
release set is its CI list, which passed on the same commit in the run above.
``make release-regress`` last ran in full before the coverage run left any
test out, on the RTL of main 41fe3ce (98.3% of lines and 99.0% of branches,
every cover-point bin hit). A run of ``make release-regress SEED=7 JOBS=8`` on
commit 7f8e529 on 2026-12-21 gave the data of the coverage ranking, but it is
not a complete release result. The 33 tests of the coverage run's earlier list
of tests left out, and the known issues, were stopped in it before they
finished. Those 33 tests were then run alone under coverage on the same RTL
(the runs named in the header of ``dv/cov/left_out.txt``), and all passed but
``tb_acquisition_minus`` in the small build and ``tb_probe_evm`` in the large,
which fail with Verilator's stimulus only and are listed in
``dv/cov/known_issues.txt``.


Layout, equivalence and gate level
----------------------------------

The small build is laid out unit by unit on ASAP7 (``make pnr BUILD=small``),
each unit module as its own top with the build's parameters. Each unit is
synthesized at the slow corner, placed, routed and timed after extraction at the
slow and fast corners against ``syn/cvt.sdc``. A unit passes when every net is
routed, the router reports no violation, no path has negative setup or hold
slack at either corner, and its routed netlist is proved equal to its RTL.
``syn/pnr.py`` reads the reports and prints one line per unit into
``build/small/pnr/summary.txt``, and a missing report or a line it cannot read
fails the target.

The equivalence proof starts both designs from two cycles of reset. The proof
of the coarse frequency unit as a whole gave no answer in 30 minutes, so its
power, correlation and arctangent modules keep their own modules and ports in
the unit's netlist and are proved alone. The rest of the unit is proved with
them as black boxes, and the routed netlist is proved against the synthesized
one. Every proof treats an unknown value of the RTL as one that the netlist
must match whatever it is, so no proof may rest on a read past the end of a
memory. The correlation module's 40-word history sits on a 6-bit pointer, and
its address is limited to the last word in the RTL. No value of the pointer
then reads past the memory, and the proof needs no invariant on the pointer.

The gate-level check (``make gate BUILD=small``) synthesizes the whole small
build and simulates the netlist with every register unknown at the start and no
cell delays. ``tb_gate_reset`` holds reset for 8 cycles with idle inputs and
checks that the handshake outputs and ``irq`` are known in the last reset
cycle and for 200 cycles after it. ``tb_top`` then runs ``tb_smoke`` and
``tb_launch_one_ahead`` on the same netlist, with both checkers of Bus checkers
bound. Both testbenches take their reset sequence from ``dv/tb/tb_reset.svh``.

The netlist is flat except for the encoder, which synthesis keeps as a module
with its own ports (``GATE_KEEP`` in ``dv/gate/gate.mk``). The encoder checker
binds to that module as it does to the RTL, and ``tb_launch_one_ahead`` gives it
two jobs. The top checker binds to the shell that carries the netlist under the
name ``cvt_top`` (``dv/gate/cvt_top_shell.sv``). The strobe and reset copies
that it checks are kept by name in the RTL, and the shell reads them from the
netlist by their flattened names, so a lost name stops the build rather than
the check. The transmit enables are plain register bits with no kept name. The
shell therefore holds them high, and the rule that a disabled port keeps
``tready`` low (``a_tx_disabled``) is not checked at gate level. The LLR dump
and the settling flag that the recovery tests poll are inner signals too, so
the shell holds them idle and no test that reads them runs at gate level.

Results
~~~~~~~

Every unit whose RTL changed with the receive, clock and drift-flag changes
was laid out again with ``make unit-<unit> BUILD=small NUM_CORES=1 JOBS=1``
(three or two units side by side): ``cvt_tim``, ``cvt_fsync``, ``cvt_ffc`` and
``cvt_dec`` on commit 5be70be, and ``cvt_regs``, ``cvt_mod``, ``cvt_rxfe``
and ``cvt_cfc`` on commit 2986b8e, whose RTL of those four units is the
committed RTL. ``cvt_tbase``, ``cvt_txq``, ``cvt_enc`` and ``cvt_demap`` did
not change, and their rows are those of their last layouts (``cvt_tbase`` on
be9ec7b, ``cvt_txq`` on 2693f6e, ``cvt_demap`` on dc5318b, ``cvt_enc`` in the
last full run of ``make pnr BUILD=small``). Every net is routed with no router
violation and no port delay left untimed, setup and hold are met at both
corners, and every unit is proved equal to its RTL, with an unknown value of
the RTL matched whatever it is. Slacks are in picoseconds after extraction, WC
being the slow corner and BC the fast one, and cells are counted after
synthesis.

============== ====== ====== ======== ======= ======== ======= ===========
unit           cells  nets   setup WC hold WC setup BC hold BC equivalence
============== ====== ====== ======== ======= ======== ======= ===========
``cvt_dec``    43667  69080  72.2     74.6    305.9    8.4     equal
``cvt_regs``   4288   8487   95.0     77.4    330.5    8.8     equal
``cvt_tbase``  1521   3514   137.2    79.3    619.5    10.2    equal
``cvt_txq``    4874   9861   73.2     75.4    319.8    9.3     equal
``cvt_enc``    2835   5141   152.0    80.0    341.8    9.3     equal
``cvt_mod``    9911   17837  53.4     74.5    300.1    7.2     equal
``cvt_rxfe``   17667  28548  35.1     67.8    389.3    9.0     equal
``cvt_cfc``    13387  20344  22.5     70.2    574.5    7.4     equal
``cvt_ffc``    4575   6836   22.8     76.7    565.2    10.2    equal
``cvt_tim``    7657   12068  33.0     77.4    313.4    9.1     equal
``cvt_fsync``  13748  23173  53.3     71.1    584.8    10.0    equal
``cvt_demap``  2869   5763   90.3     74.4    341.4    9.8     equal
============== ====== ====== ======== ======= ======== ======= ===========

``make gate BUILD=small JOBS=2`` on commit 97d1e0f (the committed RTL)
synthesized 123,530 cells with the encoder kept as a module, and every
gate-level run passed: the reset test's 1,608 checks of the control outputs,
the 168 checks of ``tb_smoke`` and the 69 of ``tb_launch_one_ahead``, with no
assertion of the two checkers failed. The whole target took 77 s of wall time
and 79 s of processor time, about 40 s of it in synthesis and 26 s in
``tb_launch_one_ahead``.


Known issues
------------

The tests below fail on the committed design and are listed in
``dv/known_issues.txt``, so they do not fail ``make test``. These targets are
missed too, and these weaknesses are known. Figures name the command that gave
them and were taken at ``SEED=7`` unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - confirmation by noise after a cut
     - A frame whose first symbols slipped by half a turn carries the
       complement of its codeword, which passes the syndrome check, so only
       the header after it can stop it. When the link is cut right after such
       a frame, that header position holds noise. The signal test of the
       specification (Receive) passes noise that also passes the lock
       threshold at the held rotation, at the header position after a cut,
       in none of 30,000 trials for QPSK at 4 dB and at 2.2e-3 for BPSK at
       4 dB, and in none at 8 dB (``python3 dv/unit/fsync/level_study.py``,
       the model's AGC and matched filter). So at 4 dB a BPSK frame slipped at
       its start and cut right after is still delivered as the complement
       with SYN_OK about once in 450 such events. ``tb_rec_slip_cut`` passes
       in both builds (63 BPSK, QPSK and OQPSK trials each at 8 and 4 dB in
       the small build, 16 a port in the large). With ``SLIP_CUT_ARGS=+trials=300``
       in the small build (600 trials per modulation, committed RTL) no
       slipped frame left with SYN_OK and UNCONF clear, against 25 of 600 BPSK
       and 2 of 600 QPSK on the RTL before the signal test.
   * - decoder ending on another codeword
     - In the seed sweep ``tb_rec_failure_count`` (large build, seed 2, RTL
       of commit 47fd607) turned payload symbols 30 to 69 of a QPSK frame by
       half a turn at 10 dB, and the decoder ended after 13 iterations on a
       codeword that was not sent, so the packet left with SYN_OK and a wrong
       payload. The model's decoder ends on the same word from the same LLRs,
       so the RTL follows it. Eighty inverted bits lie far beyond the code's
       distance of 17, and a codeword closer than the one sent is then
       likely, so no decoder can tell. The test's own check proves only that
       the turn pattern is not a codeword. SYN_OK says that the word is a
       codeword, and the frame format has no further check. A turn and a turn
       back within one frame leave the next header at the held rotation, so
       the frame is confirmed; a single slip is caught by the half turn at the
       next header whatever the decoder returns.
   * - arrival after a cut that ends at a header
     - In a 300-trial run of ``tb_rec_slip_cut`` on the RTL between the first
       signal measure and the committed one (the same timing logic), one QPSK
       frame at 8 dB whose signal came back 1.5 symbols before its reference
       point was delivered with SYN_OK, TSET and TDRIFT clear and an arrival
       0.108 of a symbol off, beyond the bound of 0.1. The 300-trial run on
       the committed RTL saw none. The timing loop holds its rate through the
       cut, but the drift flag's 72-symbol rule does not cover a header that
       comes so soon after the signal returns.
   * - BPSK timing after short gaps, other seeds
     - ``tb_bpsk_gaps`` passes in both builds at ``SEED=7`` but fails in the
       small build at ``SEED=6``. A QPSK frame in a mode-change gap arrived
       before the presence measure saw the BPSK stream end, the timing
       integrator followed that frame, and the restore at the signal's end
       then carried a wrong rate through the next streams, so first frames
       after later gaps arrived 0.21 to 0.46 of a symbol off. Each such frame
       carried TDRIFT, and frame 143 (0.46 off) failed its syndrome and lost
       the lock. Letting the integrator run after a silence only while the
       loop is settled, and taking its copies only then, passed seed 6 but
       failed seed 3 (a noise header in a silent slot) and the large build at
       seed 7, and was not taken. Near half a symbol off the BPSK timing
       detector's mean error is close to zero, so the settling count can
       come back with the strobes about 0.48 symbol off (seen once in a
       trace, on a frame that failed and was flagged). A frame that far off
       that decodes without TDRIFT would break the arrival bound. None was
       seen.
   * - short gaps inside a BPSK stream
     - The presence rule of the specification holds a header position in lock
       to the search threshold only when no signal reached the pins from 128
       symbols before it. In a shorter gap noise can open a frame, which is
       numbered, decoded and delivered with SYN_OK clear. Noise passes the
       search threshold at about 1e-3 of silent positions, and, through the
       BPSK header window that stands in for the presence measure, the lock
       threshold at about 1.4e-4 (``dv/unit/fsync/window_study.py``), so a
       silent slot after a stream starts a frame that rarely, not never.
   * - unconfirmed good frames under the signal test
     - A header whose correlation falls short leaves the frame before it
       unconfirmed though nothing slipped. The study gives 3.3e-5 of QPSK
       headers and 1.1e-3 of BPSK headers at 4 dB, none at 8 dB. Headers that
       carry a slip in their last symbols, sit a quarter turn off after a
       90 degree jump, lie 20 dB below their frame after a power step, or
       hold three symbol errors at full level (``fsync_bpsk_three_errors``)
       do the same, and ``tb_stream_end_slip``, ``tb_rec_rotation``,
       ``tb_rec_step20``, ``tb_rec_freq_far`` and the acquisition tests allow
       it. The FER runs count every UNCONF packet as a frame error.
   * - ``tb_fer_short`` and the spread of the FER figures
     - The small build at 4.15 dB gives 3 frame errors in 299 frames after
       the first good one (FER 0.01003, limit 0.01); the large build passes.
       At seeds 1 to 8 on the RTL before the signal test the small build gave
       18 errors in 2,374 frames (FER 0.0076) and failed the limit at seeds 1,
       5 and 7, so 300 frames cannot show 1e-2 either way for a receiver whose
       1e-2 point lies near 4.1 dB. The OQPSK FER runs of the small build
       spread by about 0.1 dB between runs: the first run of the results gives
       4.20 dB alone, the second 4.10 dB, and the two merged 4.10 dB.
   * - loopback statistics at F = 4 to 16
     - The loopback tests at F = 4, 8 and 16 send 8 or 6 frames and judge only
       the bound of each stamp, not the bias or RMS error, and no measurement
       run does either, as the range run works at F = 1. At ``SEED=7``
       ``tb_loopback_bpsk_f16`` stamped 4 frames with a mean of -0.030 of a
       symbol. The range run of the results before this revision claimed that
       no stamp carried TDRIFT, which its scoreboard could not then count; the
       run of this revision counts 5 flagged stamps of 5,412.
   * - drift flag
     - TDRIFT also flags a correctly timed frame after a real quarter-turn
       slip and swap, and a drift at a header flags both the frame it closes
       and the frame it opens, so those stamps are lost to a ranging host.
   * - seeds of the first-frame and recovery tests
     - The sweep over seeds 1 to 8 on the committed RTL (above) passed 303 of
       312 runs. Five failed only on UNCONF allowances that the tests have
       widened since (``tb_rec_freq_far`` small 3, ``tb_rec_freq_far_busy``
       large 2, ``tb_rec_step20`` small 3 and 8 and large 7). A frame after
       the 20 dB step up failed its syndrome in ``tb_rec_step20`` small 5 and
       large 2, and ``tb_rec_unlocked_far`` large 2 lost its lock with one
       failed frame, as both did on the RTL before these changes.
       ``tb_rec_failure_count`` large 2 is the decoder's wrong codeword above.
       No arrival time beyond the bound was seen.
   * - unconfirmed frames after the lock
     - On earlier RTL frames handed on unconfirmed appeared among the first
       four frames after the lock at 4 to 6 dB, far above the rate that the
       specification derives from the header's miss probability. They carry
       UNCONF, so none is delivered as confirmed. The measurement runs count
       such a frame as a frame error. The rate was not measured again.
   * - ``cfc_offset``
     - The open-loop QPSK block estimate at 6 dB spreads 0.23 to 0.26 % of the
       symbol rate, above the bound of 0.2 %. The floating-point estimator on
       the same noise spreads as much (``python3 dv/unit/cfc/offset_study.py``),
       so the bound lies below what the estimator reaches at 6 dB. The bound
       stays.
   * - whole-design timing margin
     - ``make synth BUILD=large`` on the committed RTL estimates the clock met
       with 0 ps to spare (351,624 cells, the same in two runs), short of the
       100 ps asked for. The best figure, 7 ps, came on the RTL before the
       receive changes were merged. The latest path is the reset gating of
       ``s_axis_tx_tready``, which the reset rules of the specification
       require to follow the ``rst`` pin within the cycle. With a third of the
       period given to the outside at each port, that feedthrough keeps about
       200 ps inside the block for the reset tree and its gate, and the
       gatings of every ``tready``, ``tvalid``, ``bvalid`` and ``rvalid`` are
       close behind. A timing exception for these paths, or a smaller input
       budget on ``rst``, would change the constraints and is not made.

       Synthesis builds every path that fits just fast enough, so the estimate
       moves by tens of ps with changes far from its latest path. The launch
       control, the event counters, the shaping window, the DAC clip, the
       receive gain's rounding and step limit, the decimator's tags, the
       register file's write decode and the phase loop's mode flag were cut
       into shorter stages. Along the way the runs gave misses of 33 to 128 ps,
       with the latest path moving between the reset feedthroughs and the
       multiplier operands of ``cvt_ffc`` and of the power detector in
       ``cvt_cfc``. Each unit meets both corners after its own layout.

       The path report of the whole large build (``PATHS=30000``, commit
       c1b9079, the RTL of the clock work before the receive changes) timed
       10,066 endpoints with longer wires and no repair, so its slacks rank
       paths and do not measure them. The worst endpoint of each unit was:

       ================= ======= ===================================================
       unit              ps      worst path, start to end
       ================= ======= ===================================================
       ``u_ffc``         -566.7  ``loop_reg[1]`` to ``proportional_reg[14]``
       ``u_cfc``         -441.3  ``u_power.step_reg[3]`` to its multiplier
       ``u_mod.u_ctrl``  -382.9  ``borrow_plain_reg[0]`` to ``diff_reg[49]``
       ``u_tim``         -256.5  ``u_farrow_i.mul_b_reg[8]`` to its multiplier
       ``u_mod``         -247.9  ``u_ctrl.stream_log2f[0]`` to ``dac_i_reg[9]``
       ``u_fsync``       -245.7  ``phase_reg[0]`` to ``sym_i_reg[7]``
       ``u_rxfe``        -244.2  ``u_agc.operand_a_reg[1]`` to its multiplier
       ``u_demap``       -196.2  ``amp_reg[1]`` to ``amp_reg[23]``
       ``u_mod.u_shape`` -187.8  ``phase_reg[1]`` to ``term_i_reg[14]``
       ``u_dec.u_core``  -185.3  ``u_rows.s3_mag_reg[32]`` to ``s4_node_reg[27]``
       ``u_txq``         -168.8  ``rst`` to ``check_low_reg[4]``
       ``u_regs``        -135.0  ``s_axil_araddr[11]`` to ``pps_hi_reg[0]``
       ================= ======= ===================================================

       The list of the twenty worst endpoints of each unit was not taken again
       on the committed RTL.
   * - coverage run on one port
     - The coverage run of CI keeps 20 tests of the ranked list and runs the
       unit tests added since, which the list does not leave out (see Tests
       left out). No test under coverage in CI runs more than one port. The
       three points that only the large build has (the last stage of the
       decoder's row tree at sixteen lanes, ``cvt_dec_rows.v`` line 298) are
       reached only by ``make release-regress``. ``tb_rec_failure_count`` was
       kept when the signal test left the early-termination cover point's
       ``et_ran_out`` bin to no other kept test. ``tb_rec_slip_cut`` and the
       other top-level tests added since the ranking runs are left out
       without a ranking. ``make release-regress`` was not run on the
       committed RTL.
   * - tasks not inlined in Verilator
     - The top-level testbench's tasks carry Verilator's no-inline pragma and
       its IMPURE warning is waived. Verilator's scheduler does not look into
       a task it does not inline for the variables it writes. The results of
       eight tests were the same before and after the change, under coverage
       and in the simulator, but a later test could meet a timing difference
       there. A comment line that begins with the word Verilator is read as a
       directive and stops the build.
   * - split BPSK header taken off its slot
     - A BPSK header split by a half turn at symbols 4 to 9 can be taken one
       symbol early or late at the lock threshold, which starts a false frame
       (found with ``tb_fsync`` and ``+split_at``). The frame before it is
       closed at that header, and the false frame fails or is discarded.
   * - gate level
     - The gate-level runs take the synthesized netlist of the whole small
       build, not the routed units, and simulate no cell delays. Only
       ``tb_smoke`` and ``tb_launch_one_ahead`` run on it, without the LLR
       dump. The netlist keeps no name for the transmit enables, so the top
       checker's ``a_tx_disabled`` is not checked there.
   * - unit bounds
     - The bias bound of ``cfc_loop`` is 0.2 % and the ramp bound of
       ``ffc_lock`` 6 degrees, both derived in the synchronization design from
       the held coarse word and the halved phase-loop bandwidth. The held
       word's own scatter is about 0.15 % for QPSK at 6 dB, so ``cfc_loop``
       may fail at other seeds. The loop unit tests were run at seed 7 only.
