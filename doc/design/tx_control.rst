Transmit control
================

The transmit control covers three units. ``cvt_tbase`` keeps the 64-bit sample
count, its set, the 1PPS capture and one launch compare channel per port.
``cvt_txq`` takes each port's frame packets, checks them, queues them and hands
them one at a time to the shared encoder. ``cvt_enc`` computes the 80 parity
bits of a frame after Algorithm 2 of "Low-Power SDR Design on an FPGA for
Intersatellite Communications" (IEEE Trans. VLSI Systems, 2018), Sections III-A
and IV.

``cvt_top`` registers ``adc_strobe``, ``adc_i`` and ``adc_q`` once before any
unit sees them (``CVT_INPUT_DELAY`` = 1). The ADC sample and the count move
together, so LEAD, FLUSH, the compare latency and the receive tags need no
correction, and launch and arrival stay referred to the pins of the interface
specification (Converter timing).

Time base
---------

The count sits in two 32-bit registers. Between strobes we precompute the low
half plus one with its carry, and the high half plus one, so a strobe only
loads them. The edge that samples ``strobe`` high loads the new count, so in
the cycle after a strobe ``time_now`` holds that sample's count. The successor
needs a cycle to settle, which strobes two or more cycles apart give.

A ``set_request`` stores ``set_value`` and marks a set pending. The next strobe
loads the stored value instead of the count plus one, and ``set_event`` is high
in the cycle in which ``time_now`` first shows it. A request in the cycle of a
strobe waits for the following strobe, and a second request before the strobe
replaces the first. ``strobe_error`` pulses one cycle after a strobe that came
less than 15 cycles after the previous one, and never for the first strobe
after reset.

``pps_async`` enters through a ``cvt_sync`` of ``2 + STROBE_DELAY`` stages, where
``STROBE_DELAY`` is the number of registers in front of ``strobe`` (1 at the
top, 0 for the unit alone), so the synchronized edge and the strobe lag the
pins alike. The rising edge gives ``pps_event`` with ``pps_time``, the count
after the last strobe at or before the edge that first sampled ``pps_async``
high. When a strobe has moved the count during the synchronizer's extra cycle
we take the count from before it. For example, with the count at 41 and a
strobe on the edge right after the first sampling edge, ``time_now`` reads 42
when the event is formed, and the capture is 41.

Launch compare
~~~~~~~~~~~~~~

Each port has a channel with a 64-bit value and an armed flag. ``cmp_load`` arms
it with ``cmp_value``, ``cmp_clear`` disarms it, and a clear wins over a load. At
every strobe an armed channel evaluates the signed difference value minus count
in two stages, the low halves with their borrow and both equalities first, then
the high half and the sign. A zero difference gives ``cmp_fire`` and a negative
one ``cmp_late``, and either disarms the channel. Both come exactly
``CVT_CMP_LATENCY`` = 3 cycles after the strobe cycle, with ``cmp_armed`` low in
that cycle.

===================================== ==============================================
load                                  evaluated
===================================== ==============================================
in the strobe cycle t                 on that strobe
in cycle t + 1 or t + 2               on the next strobe (the evaluation in flight is dropped)
in cycle t + 3 or later               on the next strobe
===================================== ==============================================

A value in the past reports late at its first evaluation. A time set disarms
every channel at the strobe that applies it, a load in that strobe's cycle
included, with no fire or late pulse, and a load in the cycle of ``set_event``
or later is evaluated against the new count.

A frame that starts a stream is armed with L - LEAD, and the modulator starts
on the strobe after the fire. From there every stage moves only on strobes and
finishes its work for a sample before the strobe that needs it, so the
reference point leaves on DAC sample L whatever the cycle in which the frame
arrived, its value was loaded, the half was enabled, reset ended or a mode was
committed. Later frames take their slots at symbol boundaries counted in
strobes, so they are exact too.

New-stream limit
~~~~~~~~~~~~~~~~

A frame that starts a stream while the last one still ends must meet
``L - LEAD(new) >= E + FLUSH(old)``. The modulator's stream control
(``cvt_mod_ctrl``) tests this as soon as the frame reaches the head, so a
frame that fails is refused there and frees its place for the frame behind
it. We keep the limit as a count of strobes up to the strobe of sample
E + FLUSH. Every frame that starts in slot G loads it with
``slot + LEAD + FLUSH - 1``, because it starts on the strobe of G - LEAD + 1
and ends at G + slot, and a closing header loads nothing, because it starts
where the last frame ends. Since it counts strobes and not samples of the
count, it stays right across a time set, and E comes out in the new time base
as the interface specification asks.

There are two such counts, ``frame_wait_reg`` over every frame sent and
``data_wait_reg`` over data frames only, and the head is tested against
``limit_wait_reg``. That one follows the frame count, takes the data count when
the stream ends for a frame of another mode, and takes the frame count again
at a later disable or time set, which must leave the closing header and its
tail whole. The data count matters when the frame of the new mode is refused
as late after the closing header has been loaded. For example, a QPSK stream at
F = 1 whose last data frame ends at E = 10,564 sends two idle frames and takes a
BPSK frame at F = 1 that is already behind the count, so the closing header
goes out at 11,692 and the compare channel refuses the frame. A BPSK frame
launched at 11,720 then starts at 11,720 and cuts the closing header after
sample 11,703, because 11,702 >= 10,564 + 64. After a disable in the closing
header the same frame is refused, and the first launch taken is 11,774.

While a stream ends after a disable or a time set, and in idle until the
count reaches zero, the head pipeline measures the head from ``time_now``
instead of G and compares the distance with ``LEAD(new)`` plus the count. The
count is sampled in the cycle that reads ``time_now`` and travels down the
pipeline beside the distance, so a strobe between two stages moves both
alike. The verdict is ready five cycles after the frame shows. A frame short
of the limit is refused, and one that meets it is taken and armed at once,
also while the old frame is still on the air, as the next stream's first
frame. Its fire then comes at ``L - LEAD`` exactly, after the old stream's
tail. With the count at zero there is no limit left, and the head is armed
in the cycle it shows. The set strobe and the set event are left out,
because the launch queue drops its frames there.

For example, with a QPSK stream at F = 1 whose frame at 10,000 is on the air
when TX_EN is cleared and set again, E = 10,564 and the limit on L is 10,646.
Frames at 10,641, 10,646 and 11,210 that reach the head at 10,100 are handled
as follows: the first is refused within six cycles, the second is armed with
10,628 right behind it, and the third waits at the head until the second has
started and is then taken for the next slot.

A frame at the head is taken or refused within a fixed number of cycles
unless the modulator still holds an earlier frame or the frame waits for a
later slot:

=============================================== =====================================
head frame                                      taken or refused within
=============================================== =====================================
no stream, limit passed                         the cycle it shows
stream ending or tail draining                  6 cycles (5, and 1 for a boundary)
running stream, at or behind G, off the grid,   35 cycles (16 for the grid test, and
or another mode with no idle frame to fit       19 for one boundary with its carry)
=============================================== =====================================

``cvt_mod_ctrl_checker`` asserts both bounds.

Transmit queue
--------------

Each port owns a ring of three frame slots (``cvt_txq_port``), which together
form the ingest buffer and the launch queue. The fill pointer names the slot
that takes the next packet, and the grant, parity and head pointers follow it
round the ring, so a port's frames leave in the order they came.

============ ====================================== ======================
state        meaning                                leaves on
============ ====================================== ======================
free         empty                                  first word of a packet
filling      packet words arriving                  last word (wait), or a bad or refused packet (free)
wait         complete, checked, needs the encoder   grant (code)
code         job granted, parity not back yet       encoder result (done)
done         coded frame offered on ``m_frame_*``   ``m_frame_ready`` (free)
============ ====================================== ======================

A slot is taken as soon as a packet's first word arrives, so an encoder result
always finds its slot and the encoder never waits. ``tready`` is low only while
all three slots hold complete frames, or while the port is disabled or in
reset.

Word 0 captures the committed MOD and LOG2F with the launch low half, word 1
the high half, and words 2 to 7 the information bits. In the cycle that takes
word 1 we subtract ``time_now`` from the launch in two 32-bit halves, and in
the next we finish the high half and compare with LEAD_MIN,
``cvt_lead(MOD, LOG2F) + 8``. The margin of 8 samples (120 cycles) leaves time
to code the frame (83 cycles from the take) and queue it, and the check ends at
least four cycles before the last word can arrive. For example, at F = 2
(LEAD 40) with ``time_now`` at 1000 when word 1 is taken, a launch of 1048 is
accepted and 1047 is refused. A malformed packet gives one ``ev_malformed``
pulse and no refusal.

A port requests the encoder while the slot at its grant pointer waits and the
port is enabled. ``cvt_txq_arb`` grants one port per cycle in which the request
register is free or being taken, rotating from the port after the one granted
last (port 0 first after reset). The granted slot's information bits go into
the request register with the port number as tag. The register is granted
again while a job runs, so a request can meet the job in progress and one
already granted, and then the other ports in turn, ``NUM_PORTS`` jobs in all
(320 cycles in the large build). A frame at LEAD_MIN that waits that long
reaches the head late and is refused there.

A port with ``tx_enable`` low holds ``tready`` (with no register between) and
``m_frame_valid`` low and its ring free. In the first disabled cycle every held
frame is discarded and counted. Jobs of the port already granted still come
back from the encoder, older than any later job of the port, so the port counts
them and drops that many results, also across a fast re-enable. On
``time_set_event`` every frame in the wait, code and done states is discarded,
and a packet still filling is marked and refused at its last word. In both
cases ``m_frame_valid`` falls without a transfer, the one exception to the rule
that an offered frame stays until it is taken. ``ev_malformed`` and
``ev_refused_count`` (at most three frames a cycle) come one cycle after the
discard.

Encoder
-------

The encoder steps through the 80 rows of the mask table ``cvt_enc_mask``, one
row per cycle, in three stages. The first ANDs the row's mask with the
information bits, the second XORs each of the 11 16-bit groups, and the third
XORs the groups with the previous parity bit and shifts the result in. The row
number is one-hot, so the mask lookup is an OR of the constant rows, a few gate
levels deep, where a 7-bit decode would drive all 175 mask outputs.
``m_parity`` (p_0 in bit 0) is offered for one cycle 83 cycles after the job
was taken. The next job is taken in the cycle of the last row, so back-to-back
jobs take 80 cycles each. The coded frame is ``{1'b0, parity, info}``, so bit i
of ``m_frame_bits`` is c[i].

Verification
------------

Every testbench checks against its own model of the stimulus and the rules
above, and the reference model checks the encoder's codewords. The queue
testbench compares the malformed and refused counts with its scoreboard in
every cycle and checks each frame that leaves for its payload, launch time,
mode and zero syndrome. It takes LEAD from the same table as the design, so it
checks the boundary and its arithmetic but not the LEAD values.

================ ========== ================================================================
test             builds     content
================ ========== ================================================================
enc_random       both       all zeros, all ones, each single bit, 20 back to back, 200 random
                            payloads with gaps, against the model's generator-matrix
                            encoding, zero syndrome under all 255 rows, 80 cycles a frame
tbase_directed   both       count and carry, set forward and back, set meeting a strobe,
                            strobe spacing errors, 1PPS at 19 offsets, fire, late, one sample
                            ahead, loads meeting a strobe, sets with channels armed, clear
tbase_directed_4 small      the same with four ports
txq_directed     both       malformed packets, mode capture, launch at LEAD_MIN and one sample
                            less at every rate, backpressure, all ports at once, disable in
                            traffic and during an encoder job, time set with a frame in every
                            state
txq_random       both       random traffic with malformed and late packets, random
                            ``m_frame_ready``, disables, time sets and resets in traffic
txq_directed_4   small      txq_directed with four ports
txq_random_4     small      txq_random with four ports
mod_limit        both       new-stream limit after a disable and after a time set, frames
                            pushed while the stream ends and while its tail drains, one
                            and five samples short of the limit, at the limit and a slot
                            after it, QPSK to QPSK and OQPSK to BPSK
mod_tbase_limit  both       mod_limit against the project's time base
mod_limit_change both       a frame of another mode refused as late after the closing header
                            is loaded, then a frame of that mode 10 samples into the closing
                            header, at G + 63 (QPSK at F = 1 to BPSK) and at G + 136 (OQPSK
                            at F = 2 to QPSK at F = 1), all sent, and after a disable or a
                            time set in the closing header one 10 samples in (refused) and
                            one at G + FLUSH + LEAD (sent)
formal-txq_arb   any        proof of the encoder arbiter
================ ========== ================================================================

The properties of the arbiter's proof are listed in the verification plan
(Formal proofs).
