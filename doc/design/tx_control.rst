Transmit control
================

The transmit control covers three units. ``cvt_tbase`` keeps the 64-bit
sample count, its set, the 1PPS capture and one launch compare channel per
port. ``cvt_txq`` takes each port's frame packets, checks them, queues them and
hands them one at a time to the shared encoder. ``cvt_enc`` computes the 80
parity bits of a frame after Algorithm 2 of "Low-Power SDR Design on an FPGA
for Intersatellite Communications" (IEEE Trans. VLSI Systems, 2018), Sections
III-A and IV. Everything runs on ``clk`` with one synchronous reset, and every
control register is reset.

Converter inputs
----------------

``cvt_top`` registers ``adc_strobe``, ``adc_i`` and ``adc_q`` once before any
unit sees them. The strobe register is copied for the time base and for the
transmit and receive half of each port, and the copies carry ``keep`` so that
synthesis does not merge them back into one net that crosses the chip. Every
unit therefore works one cycle behind the pins. The ADC sample and the count
move together, so the sample count of every event is unchanged: LEAD, FLUSH,
the compare latency and the receive time tags need no correction, and launch
and arrival stay referred to the converter pins. What moves is the cycle in
which things are seen at the pins. The DAC outputs change one edge after the
strobe edge, and a TIME_LO read, the launch check at ingest and a time set see
a strobe one edge later than before. The interface specification gives the
exact edges.

The 1PPS synchronizer in ``cvt_tbase`` has ``2 + STROBE_DELAY`` stages, where
``STROBE_DELAY`` is the number of registers in front of ``strobe``
(``CVT_INPUT_DELAY`` = 1 at the top, 0 for the unit alone). The synchronized
edge and the strobe then lag the pins by the same amount, and the capture
stays exact at the pins.

Time base
---------

The count sits in two 32-bit registers. Between strobes we precompute the low
half plus one with its carry, and the high half plus one, in registers. A
strobe then only loads these, so no 64-bit add sits in one cycle. The clock
edge that samples ``strobe`` high loads the new count, so in the cycle after a
strobe ``time_now`` holds that sample's count. The count is correct for strobes
at least two cycles apart, because the successor needs one cycle to settle.
Closer strobes only happen in a protocol error.

A ``set_request`` pulse stores ``set_value`` and marks a set pending. The next
strobe loads the stored value instead of the count plus one, and
``set_event`` is high in the cycle in which ``time_now`` first shows it. A
request in the same cycle as a strobe waits for the following strobe, and a
second request before the strobe replaces the first.

``strobe_error`` is a one-cycle pulse, one cycle after a strobe that came less
than 15 cycles after the previous one. The first strobe after reset never
raises it.

1PPS capture
~~~~~~~~~~~~

``pps_async`` enters through a ``cvt_sync`` of ``2 + STROBE_DELAY`` stages,
and the text below takes ``STROBE_DELAY`` = 0. The rising edge of the
synchronized level gives a one-cycle ``pps_event``, with ``pps_time`` updated
in the same cycle. The captured value is the count after the last strobe whose
edge is at or before the edge that first sampled ``pps_async`` high. The
synchronizer adds one cycle in which a strobe may already have moved the
count, so when a strobe came in that cycle we take the count from before it.
For example, with the count at 41 and a strobe on the edge right after the
first sampling edge, ``time_now`` reads 42 when the event is formed, and the
capture is 41.

Launch compare
~~~~~~~~~~~~~~

Each port has a channel with a 64-bit value and an armed flag. ``cmp_load``
arms it with ``cmp_value``, ``cmp_clear`` disarms it, and a clear wins over a
load in the same cycle. At every strobe an armed channel evaluates the signed
64-bit difference value minus count in two stages.

======= ================================================================
stage   work
======= ================================================================
1       low halves subtracted (borrow kept), both halves compared for equality
2       high half minus high count minus borrow, sign taken, fire or late formed
======= ================================================================

A zero difference gives a ``cmp_fire`` pulse and a negative one a ``cmp_late``
pulse. Either pulse disarms the channel. Both come exactly
``CVT_CMP_LATENCY`` = 3 cycles after the strobe cycle: with the strobe high in
cycle t, the pulse is high in cycle t + 3 and ``cmp_armed`` is low in that
cycle.

A load meeting a strobe is never lost:

===================================== ==============================================
load                                  evaluated
===================================== ==============================================
in the strobe cycle t                 on that strobe
in cycle t + 1 or t + 2               on the next strobe (the evaluation in flight is dropped)
in cycle t + 3 or later               on the next strobe
===================================== ==============================================

A value that is already in the past reports late at its first evaluation, so
no channel stays armed for good. A value one sample ahead of ``time_now`` fires
at the next strobe. A time set disarms every channel at the strobe that applies
it, a load in that strobe's cycle included, and never gives a fire or late
pulse. The modulator refuses its armed frame on ``set_event``. A load in the
cycle of ``set_event`` or later is kept and evaluated against the new count.

Transmit queue
--------------

Each port owns a ring of three frame slots, which together form the ingest
buffer and the launch queue. A slot is free, filling, waiting for the encoder,
being coded, or done. The port's fill pointer names the slot that takes the
next packet, and the grant, parity and head pointers follow it round the ring
in the same order, so a port's frames leave in the order they came.

============ ====================================== ======================
state        meaning                                leaves on
============ ====================================== ======================
free         empty                                  first word of a packet
filling      packet words arriving                  last word (wait), or a bad or refused packet (free)
wait         complete, checked, needs the encoder   grant (code)
code         job granted, parity not back yet       encoder result (done)
done         coded frame offered on ``m_frame_*``   ``m_frame_ready`` (free)
============ ====================================== ======================

A slot is taken for the frame as soon as its first word arrives, so the
encoder result always finds its slot and the encoder never waits for the
queue. ``tready`` is low only while all three slots are held by complete
frames, that is with the ingest buffer and a two-frame launch queue full, or
while the port is disabled or in reset.

Ingest
~~~~~~

The packet is the eight words of the interface's transmit packet. Word 0
writes the launch low half and captures the port's committed MOD and LOG2F,
word 1 the launch high half, and words 2 to 7 the 175 information bits. A
packet that ends before word 7, or has nonzero padding in word 7, is discarded.
A packet that goes on past word 7 is discarded when word 7 arrives without
``tlast``, and its remaining words are taken and dropped up to ``tlast``. Each
such packet gives one ``ev_malformed`` pulse.

The launch check runs on the launch high word. In the cycle that accepts it we
subtract ``time_now`` from the launch in two 32-bit halves, and in the next
cycle we finish the high half and compare the difference with the minimum
lead, ``cvt_lead(MOD, LOG2F)`` plus 8 samples. The margin leaves time to code
and queue the frame before its compare value is due. A frame whose launch is
less than the minimum lead ahead of ``time_now`` in that cycle is refused when
its last word arrives and never reaches the encoder. The check finishes at
least four cycles before the last word can arrive. As an example, at F = 2
(LEAD 40) with ``time_now`` at 1000 when word 1 is taken, a launch of 1048 is
accepted and 1047 is refused.

Encoder arbitration
~~~~~~~~~~~~~~~~~~~

A port requests the encoder while the slot at its grant pointer waits and the
port is enabled. ``cvt_txq_arb`` grants one port per cycle in which the
request register is free or being taken, rotating from the port after the one
granted last (port 0 first after reset). The granted slot's information bits
go into the request register with the port number as tag, and the register
holds them until the encoder takes them. A waiting request is granted within
``NUM_PORTS`` cycles in which the arbiter may grant, so a frame waits for at
most ``NUM_PORTS`` - 1 other encoder jobs, about 240 cycles in the large
build. The encoder result returns to the port named by its tag, into the slot
at the parity pointer.

Disable and time set
~~~~~~~~~~~~~~~~~~~~

A port with ``tx_enable`` low holds ``tready`` and ``m_frame_valid`` low and
its ring free. ``tready`` follows ``tx_enable`` with no register in between,
so it falls in the cycle after the CTRL write that clears the enable and rises
in the cycle after the write that sets it. In the first disabled cycle every
held frame is discarded, the partial packet included, and counted. Jobs of
that port already granted still come back from the encoder. They are older
than any later job of the port, so the port counts them and drops that many
results before it takes results again. This holds across a fast re-enable and
never stalls the encoder. The modulator is not reset with the queue. It sends
the frame on the air whole, then the closing header and the filter tail, and
only then holds itself in reset (see the modulator's description).

On ``time_set_event`` every frame in the wait, code and done states is
discarded and counted. A packet that is filling, or whose word is taken in
that cycle, is marked and refused when its last word arrives. No frame leaves
on ``m_frame_*`` in the cycle of the set, so the modulator gets none of the
old frames. Note that in both cases ``m_frame_valid`` falls without a
transfer, the one exception to the rule that an offered frame stays until it
is taken.

Events
~~~~~~

``ev_malformed`` and ``ev_refused_count`` are registered, so they come one
cycle after the discard. ``ev_refused_count`` is the number of frames refused
or discarded in that cycle, at most three. A packet that is malformed counts
as malformed only, also when its launch failed the check at ingest or a time
set marked it, so the host sees one count for it.

Encoder
-------

The encoder holds one job's information bits and steps through the 80 rows of
the mask table ``cvt_enc_mask``, one row per cycle. Parity bit j is the parity
bit before it XORed with the parity of the information bits selected by row j,
as in Algorithm 2, and one shared XOR tree does every row.

======= ===============================================================
stage   work
======= ===============================================================
1       mask of the row looked up and ANDed with the information bits
2       XOR of each 16-bit group (11 groups)
3       XOR of the groups and the previous parity bit, shifted into the result
======= ===============================================================

We keep the row number one-hot. The mask lookup is then an OR of the constant
rows selected by the one-hot bits, a few gate levels deep, where a 7-bit
decode would have to drive all 175 mask outputs.

The result is ``m_parity`` with p_0 in bit 0, offered with ``m_valid`` for one
cycle, 83 cycles after the job was taken. The next job is taken in the cycle
of the current job's last row, so back-to-back jobs take 80 cycles each, one
parity bit per cycle. The consumer must take every result. The coded frame is
``{1'b0, parity, info}``, so that bit i of ``m_frame_bits`` is c[i].

Launch timing
-------------

A frame that starts a stream is armed with the compare value V = L - LEAD.
The compare channel fires three cycles after the strobe whose count is V, and
the modulator starts the stream on the next strobe. From there every stage of
the modulator (symbol source, shaping filter, interpolators and the DAC
register) moves only on strobes, and its work for a sample is done in the
window before the strobe that needs it. The reference point therefore leaves
on DAC sample V + LEAD = L whatever the cycle in which the frame arrived, its
compare value was loaded, the transmit half was enabled, reset ended or a mode
was committed. A load that meets a strobe is covered by the load table above.
Later frames of the stream take their slots at symbol boundaries, which are
counted in strobes from the start, so they are exact too.

Acquisition runs once showed every frame of a trial one sample late at the
testbench's DAC monitor, in two trials of forty. Logging each trial's start
against the strobe traced it to the testbench, not the design. The monitor
recorded each strobe's DAC sample one cycle after the strobe under a running
index, and a trial that renewed the monitor in that cycle set the index before
the sample was recorded. Every later sample was then filed one index late, and
the channel model, which reads the monitor's record, delayed the signal by one
sample as well, so the arrival stamps of that trial looked one sample late
too. The design launched every frame on its sample. The monitor now files
each sample under the index of the strobe that produced it, so no renewal can
shift its record, and the launch sweep (``tb_launch_sweep``) starts every event at
each of the 15 strobe phases on both builds.

Verification
------------

Every testbench checks against its own model of the stimulus and the rules
above, and the encoder's codewords are checked by the reference model. The
queue testbench compares the malformed and refused counts with its scoreboard
in every cycle, so a count that comes late or is lost fails at once. Each
frame that leaves is checked for its payload, launch time and mode, for zero
syndrome, and again by the model after the run. The tests below pass in the
simulator and in Verilator.

================ ========== ================================================================
test             builds     content
================ ========== ================================================================
enc_random       both       all zeros, all ones, each single bit, 20 back to back, 200 random
                            payloads with gaps; zero syndrome under all 255 rows and equal to
                            the model's generator-matrix encoding; frame rate
tbase_directed   both       count and carry, set forward and back, set meeting a strobe,
                            strobe spacing errors, 1PPS at 19 offsets, fire, late, one sample
                            ahead, loads meeting a strobe, sets with channels armed, clear
tbase_directed_4 small      the same with four ports
txq_directed     both       malformed packets, mode capture, launch at the minimum lead and
                            one sample less at every rate,
                            backpressure, all ports at once, disable in mid-traffic with a
                            transfer right after, disable during an encoder job, time set
                            with a frame in every stage
txq_random       both       random traffic with malformed and late packets, random
                            ``m_frame_ready``, disables, time sets and resets in mid-traffic
txq_directed_4   small      txq_directed with four ports
txq_random_4     small      txq_random with four ports
formal-txq_arb   any        proof of the encoder arbiter (below)
================ ========== ================================================================

Measured results:

============================================== ===============
quantity                                       value
============================================== ===============
encoder cycles per frame, back to back         80
encoder cycles from job to result              83
compare latency (``CVT_CMP_LATENCY``)          3
line coverage of the five modules (Verilator)  330 of 331
============================================== ===============

The one line not covered is the default branch of the slot state machine,
which no state reaches.

The arbiter proof (``make formal-txq_arb``) is a full, unbounded proof by
property-directed reachability at two, three and four ports. It shows that
the arbiter grants only requesting ports, at most one at a time and only when
it may grant, always grants when a request is up, follows the round-robin
order, and grants a request that stays up within ``NUM_PORTS`` grant cycles.
The bound checker ``cvt_txq_arb_checker`` carries the same properties as
concurrent assertions in simulation.

The testbench takes LEAD from the same table as the design, so the test
checks the boundary and its arithmetic but not the LEAD values themselves.
Timing was not signed off. A rough estimate
before placement (synthesis to the ASAP7 slow-corner library, buffering and
static timing with the open tools, no wires) met the 1.667 ns cycle in all
three units, with the worst paths set by high-fanout nets. Gate-level simulation,
coverage and the top-level tests were not run for these units.
