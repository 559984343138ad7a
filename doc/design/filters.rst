Modulator and receive front end
===============================

Each port has one modulator (``cvt_mod``) and one receive front end
(``cvt_rxfe``). Both run their pulse-shaping filter at four samples per
symbol and change rate by F with a cascade of identical halfband stages. All
of it steps on the converter strobe, and every multiply is folded into the 15
clock cycles of a converter sample.

Modulator
---------

The modulator has three parts: the stream control (``cvt_mod_ctrl``), the
symbol source (``cvt_mod_symbols``) and the filter chain (``cvt_mod_shape``
and one ``cvt_hb_interp`` per rail). A phase counter in ``cvt_mod`` counts
strobes within the symbol, from 0 to 4F - 1. It tells every stage when to
take a sample and which sum is due next.

Stream control
~~~~~~~~~~~~~~

With no stream running, the frame at the head of the launch queue is taken
into the modulator's holding register, and ``launch - LEAD`` is loaded into
the port's compare channel. The fire of the channel starts the stream on the
next strobe: the filters are cleared, the frame's mode becomes the stream's
mode, and the first header symbol enters the shaping filter. A late compare
refuses the held frame.

While the stream runs we keep G, the launch of the next slot, and the gap
between G and E, the end of the last data frame (zero after a data frame, one
slot more for every idle frame). We register each head frame and compare it
with G in a seven-cycle pipeline (the register, a 64-bit subtraction in four
16-bit chunks whose borrows are resolved a cycle later, a clamp of the
difference to 24 bits, the two mode-change margins and the verdict):

====================================================== ==================================================
head frame                                             action
====================================================== ==================================================
same mode, L = G                                       taken into the holding register for slot G
same mode, L > G and on the grid                       waits, while slot G carries an idle frame
same mode, L > G and off the grid                      refused once the grid test ends
same mode, L < G                                       refused at once
other mode, ``L - LEAD(new) < E + FLUSH(old)``         refused at once
other mode, ``L - LEAD(new) >= G + slot + FLUSH(old)`` waits behind another idle frame of the old stream
other mode, otherwise                                  taken and armed at once
====================================================== ==================================================

The grid test checks that the slot length divides L - G. The slot length is
four times 141F (QPSK, OQPSK) or 269F (BPSK), so we check that the two low
bits of the clamped difference are zero and reduce bits 21:2 modulo 141F or
269F, two bits per cycle. It ends 16 cycles after the frame reaches the head,
so an off-grid frame never holds up the frame behind it. For example, with
QPSK at F = 1 and G = 10,564, a head frame at 10,565 is refused, and a frame
at 10,564 behind it still takes slot G. A difference that the clamp cut
short (2^22 samples or more) is never called off the grid. Such a frame
waits, and the test runs again every time G moves.

At the slot boundary (the strobe at which slot G's first symbol must enter
the filter, sample ``G - LEAD + 1``) the modulator sends the held frame, or an
idle frame, or ends the stream. A stream ends there when it holds a frame of
another mode, after a time set, and after a transmit disable. Ending it loads
the closing header into the symbol source: an idle frame of the stream's mode
that stops after its 13 header symbols and then feeds zeros. A frame must have
been at the head for seven cycles before the boundary strobe to take slot G.
One that comes later meets a G that has already moved on and is refused.

G is kept in four 16-bit chunks. A new slot adds the slot length to the low
chunk, and its carry then ripples up one chunk per cycle. The head pipeline
starts again once the carry has settled. The compare value ``L - LEAD`` is
formed the same way, one chunk per cycle, and is loaded into the channel
five cycles after the frame is taken.

A frame of another mode owns the compare channel from the moment it is taken,
even while the old stream still runs. Its fire starts the new stream, and the
start clears the filters. Usually the old stream has ended at a boundary by
then with its closing header, and the tail has passed. When the frame reached
the head only after an idle frame that does not leave room for the new stream
had begun, the start cuts whatever of the old stream is on the air, that idle
frame or the closing header after it, because the limit counts from the last
data frame and idle frames must never delay the new stream. The last data
frame is always whole, and so is the header after it, since the limit keeps
its tail inside ``E + FLUSH(old)``. For example, a QPSK stream at F = 2 whose
last data frame ended at E = 22,514 and which has sent idle frames since can
take a BPSK frame at F = 1 launched at 23,733: its compare value 23,715 lies
inside the idle frame that ends at 24,770, which is cut at sample 23,716. A
late compare refuses such a frame and leaves the old stream running.

A time set refuses the held frame (armed or committed to the next slot),
clears the compare channel, lets the frame being sent finish and then ends
the stream at the next boundary. The set event comes a cycle after the strobe
that takes the set value, which is too late for a boundary or a start on that
same strobe. The time base therefore also passes on its pending set, and a
strobe that takes the set value starts no frame: a set on the start strobe of
slot G refuses the frame of slot G and puts the closing header at G. A set one
strobe later leaves that frame on the air, and the closing header follows it.

After a stream ends, the next frame is armed once ``LEAD + FLUSH - 2`` strobes
of the old mode have passed since the boundary tick, which is the strobe before
E + FLUSH (E the end of the last frame). Its first compare is then at E + FLUSH,
so the compare channel itself refuses a start that would cut off the old tail,
and a frame exactly at the mode-change limit is sent.

Clearing the enable ends the stream the same way. Every frame not started is
dropped and refused at once, with one ``ev_refused`` pulse in the first
disabled cycle, and no frame is taken or armed while the enable is low. A start
or boundary strobe in a disabled cycle starts nothing, so the first disabled
cycle decides which frame was the last one. The modulator is held in reset only
once the stream and its tail are over: ``cvt_mod`` keeps the control out of
reset while it reports the port active, which is from the start of a stream up
to the strobe of sample E + FLUSH + 1 (two strobes after the drain count runs
out). The DAC is then already zero, so the reset changes nothing on it. A
frame armed when the enable falls with no stream on the air is dropped with
the control in reset, and ``cvt_mod`` counts it. Setting the enable again
during the tail lets the port take frames at once, under the same drain count.
The queue counts the frames that it holds itself.

``ev_sent`` pulses once for every data frame, in the cycle after its first
symbol enters the filter. ``ev_refused`` pulses once for every refused or
dropped frame. ``streaming`` (STATUS bit 2) is high from the start of a stream
to the strobe of sample E + FLUSH + 1 after it ends, and it stays high across a
mode change whose new stream starts before that.

Symbols
~~~~~~~

The symbol source sends the 13 header symbols and then the payload, mapping
each whitened bit b to ``1 - 2b``. The whitening sequence runs in a 9-bit
register that steps once per payload bit. An idle frame loads an all-zero
payload and negates every odd header symbol. Both kinds start with the same
symbol, which is why the choice between them can be made on the boundary
strobe itself.

Shaping filter
~~~~~~~~~~~~~~

The 33-tap root-raised-cosine filter (rolloff 0.35) works on symbols of +1, -1
or 0, so each output sample is a signed sum of eight or nine coefficients. Each
signed coefficient is registered and then added, one per cycle, so one adder
per rail has the sum after 11 cycles. A new output is due every F strobes.
With OQPSK the quadrature output passes two more registers, which delays it
by half a symbol. The coefficients are symmetric about tap 16 and scaled to a
peak of 22,400:

========= ===== ===== ===== ===== ===== ===== ===== ===== ======
tap       0     1     2     3     4     5     6     7     8
value     42    272   196   -195  -520  -302  524   1336  1168
tap       9     10    11    12    13    14    15    16
value     -451  -2763 -3857 -1731 4229  12426 19568 22400
========= ===== ===== ===== ===== ===== ===== ===== ===== ======

Halfband stages
~~~~~~~~~~~~~~~

The halfband filter has 11 taps with 0.5 at the centre and six nonzero side
taps. Scaled by 4096, the side taps at offsets ±1, ±3 and ±5 from the centre
are 1215, -224 and 33. The passband runs to 0.085 and the stopband from 0.415
of the high rate, and images are more than 71 dB down. The receive side uses
the same filter.

Stage j (1 next to the DAC) gives a sample every 2^(j-1) strobes. Every second
one is a copy of its delay line's centre, and the others are six-product sums.
The sum of stage j is worked out in the window after the strobe whose phase
count has exactly j - 1 trailing ones, and these windows never meet, so one
``cvt_mul12x16`` per rail serves the whole cascade. A sum takes 10 of the 15
cycles. Every stage adds 6 of its own output samples of delay.

Output scale
~~~~~~~~~~~~

The DAC code is the 16-bit chain output divided by 16 with rounding and
saturated to 12 bits. A single symbol gives a pulse that peaks at 1,400 codes
on its rail. The largest value any symbol pattern can produce is 1,989 codes,
so random data never saturates. The testbench compares the DAC with the ideal
pulse scaled to that peak of 1,400.

LEAD and FLUSH
~~~~~~~~~~~~~~

The compare channel fires three cycles after the strobe of sample
``L - LEAD``, and the first symbol enters the shaping filter on the next
strobe. Its first output leaves on the strobe after that, and its centre tap
comes 16F samples later. The halfband stages add 6(F - 1) samples, so
``LEAD = 2 + 16F + 6(F - 1) = 22F - 4``. The closing header has its reference
point at E, the end of the last frame, so its last symbol peaks 48F samples
after E. That pulse reaches 16F + 5(F - 1) samples past its peak, which gives
``FLUSH = 69F - 5`` (2F more for OQPSK, whose Q rail runs half a symbol late).
The unit test checks that the DAC is exactly zero from E + FLUSH + 1.

.. include:: ../lead_table.rst

Receive front end
-----------------

The ADC sample enters as its code times 8, so full scale (1.0) is 16,384. The
halfband decimation (``cvt_hb_decim``), DC removal (``cvt_rxfe_dc``), AGC
(``cvt_rxfe_agc``) and matched filter (``cvt_rxfe_mf``) follow in that order.
Every sample travels with a tag, the ADC-pin time of the instant it stands
for.

Decimation
~~~~~~~~~~

Stage j (1 next to the ADC) takes every sample that stage j - 1 gives and
gives one for every two. As in the modulator, its sum is worked out in the
window in which the input count has exactly j - 1 trailing ones, on one
multiplier per rail. The sum includes the centre tap as a shift. A stage's
output tag is the tag of its newest input minus 5·2^(j-1), the time of the
centre of its delay line. The input count starts when the receive half is
enabled, which fixes the output grid.

DC removal
~~~~~~~~~~

Each rail subtracts a running estimate d from every sample x and then moves
the estimate by the result over 4096: ``y = x - d``, ``d ← d + y / 4096``. The
time constant is 4096 samples at four samples per symbol (about seven frames).
By our estimate, d wanders by about 2% of the RMS of a random QPSK signal.

AGC
~~~

The gain is a 12-bit mantissa M (1024 to 2047) and an exponent E (0 to 15):
``gain = M · 2^(E - 18)``, from 1/256 to 256. It starts at 1.0. Each sample is
multiplied by M, shifted by E, rounded and saturated to 16 bits. We then form
the magnitude estimate ``m = |L| + 0.3125 |S|`` of that output, in units of
full scale, and update the gain by a factor:

``gain ← gain · (1 + step)``, ``step = mu · (0.5 - m)``, limited to ±0.5.

The estimate, the step and the new mantissa take 15 cycles, all on the I
rail's multiplier, so the update lands just after the next sample has taken
its gain. That sample keeps the exponent it was taken with, because an update
that renormalizes the gain (mantissa halved and exponent raised, or the
reverse) lands in the same cycle. Shifting it by the new exponent would double
or halve that one sample, and near a power-of-two gain this struck about 6 %
of the samples, each just after a sample large enough to move the gain
across. The glitches skewed every pulse and moved the timestamps by about
-0.5 % of a symbol at 8 dB. The loop therefore acts with a delay of two samples. Linearised
around the reference, it stays stable for mu below about 2, and the tests
run it at the default mu except for the step-limit test.

The loop gain mu comes from the AGC gain code (mantissa m, shift s) as
``mu = m · 2^-(10+s)``. The reset code 0x2666 gives mu = 0.09998. Code 0 holds
the gain where it is. The update is multiplicative, so the loop settles at the
same speed whatever the input level (about 20 samples per time constant at
the default mu). At the default mu a 20 dB step in either direction is back
within 1 dB (averaged over 128 samples) in 200 samples.

At the Eb/N0 where the code works the estimate of a single sample is mostly
noise, and with a time constant of 20 samples the gain ripples by several
percent within a symbol, which the matched filter turns into distortion of
the pulse. ``dv/unit/ffc/bandwidth_study.py`` puts the cost at about 0.08 dB
of rail SNR for OQPSK at 4.15 dB, against an AGC at mu / 8. We tried a settled
gear at mu / 8, with the full mu while the short average of the signal-step
detector lay outside 0.7 to 1.5 times the reference and for 128 samples after.
In the top-level FER runs at 4.15 dB (``make sim BUILD=small TEST=fer
EBN0=4.15 FRAMES=1000``) it cut the errors of the settled links, but the first
good frame of a link came 5 to 30 frames later. In a trace of one such link
the coarse word was acquired 0.25 to 0.43 % of the symbol rate off three times
in a row, with a loss of lock after each. We did not find the cause, so the
AGC keeps its single gear.

Signal step
~~~~~~~~~~~

The AGC also tells the coarse frequency loop when the input power rises by a
large step, such as a strong signal appearing or a 20 dB step during a link.
The regulated level jumps with the input and the AGC takes about 20 samples
to pull it back, which is long enough to see through a short average.

A running average a of the magnitude estimate m is kept with four fraction
bits, ``a <- a + (m - a) / 16`` per sample, the division being an arithmetic
shift that rounds down. The detector is armed once a has fallen below the low
threshold, and then pulses ``signal_step`` for one cycle and disarms when a
exceeds the high threshold. Reset sets a to the reference and disarms, so the
settling after reset never counts as a step.

============== ================ ============================================
item           value            notes
============== ================ ============================================
average        a, reset 8,192   new value 10 cycles after each input sample
high threshold 16,384           twice the reference, fires the pulse
low threshold  8,704            1.0625 times the reference, arms again
pulse          11 cycles        after the input sample that crosses
============== ================ ============================================

The high threshold sits at twice the reference because the 16-sample average
of m has a spread of about 10 % on a steady signal near the sensitivity
limit, where the noise fills the converter band. An earlier threshold of
1.25 times the reference fired on a steady OQPSK signal at 6 dB, and each
false step cleared the coarse frequency word. The appearance of a weak
signal is no longer detected (at 6 dB Eb/N0 it raises the input power by
only 3.9 dB), and neither are steps of 10 dB or less. They need not be,
because the coarse loop ignores blocks that hold no carrier line and keeps
tracking a signal whose power moves (see sync.rst). The study
``dv/unit/cfc/gate_study.py`` (floating point, seed 1, 400,000 samples per
steady case) counts the pulses:

========================================= ============= =============
case                                      1.25 x ref    2 x ref
========================================= ============= =============
steady OQPSK at 3.5 dB, per 1e6 samples   157           0
steady OQPSK at 6 dB, per 1e6 samples     67            0
steady OQPSK at 10 dB, per 1e6 samples    0             0
6 dB step up found, of 20                 20            0
10 dB step up found, of 20                20            0
20 dB step up found, of 20                20            20
========================================= ============= =============

A fall in power only arms the detector. The pulse restarts the acquisition
of ``cvt_cfc`` (see sync.rst), and it is held low while the chain is in
reset.

Matched filter
~~~~~~~~~~~~~~

The matched filter is the 33-tap root-raised cosine again, with 12-bit
coefficients peaking at 2047 and an output scale of 2^-12:

========= ===== ===== ===== ===== ===== ===== ===== ===== ======
tap       0     1     2     3     4     5     6     7     8
value     4     25    18    -18   -48   -28   48    122   107
tap       9     10    11    12    13    14    15    16
value     -41   -253  -352  -158  387   1136  1788  2047
========= ===== ===== ===== ===== ===== ===== ===== ===== ======

Symmetric pairs are added and halved before they are multiplied (the centre
sample is halved alone), so the 17 products fit two multipliers per rail in
nine cycles. The output tag is
the newest input's tag minus 16F.

Output format
~~~~~~~~~~~~~

================= ==============================================================
item              value
================= ==============================================================
``m_valid``       one cycle, once every F strobes
``m_i``, ``m_q``  16-bit two's complement, matched-filter output
``m_tag``         ADC-pin time of the instant the sample stands for
``signal_step``   one cycle when the input power has risen (see Signal step)
sample spacing    F converter samples (four samples per symbol at every F)
================= ==============================================================

``m_valid`` has a fixed place in the clock cycles after a strobe. At F = 1 it
comes 22 cycles after the strobe of the newest ADC sample. The AGC holds the mean of its magnitude estimate at 8,192. With a noise-free
signal the matched filter then gives these levels:

============ ============================== ===================================
modulation   level at the symbol instants   largest sample anywhere
============ ============================== ===================================
BPSK         ±16,170 on ``m_i``             27,760
QPSK, OQPSK  ±11,180 on each rail           19,200
============ ============================== ===================================

Noise raises the AGC's estimate, so the symbol level falls as the SNR falls.
The output saturates at ±32,767.

A new LOG2F in ``cfg`` takes effect at once. The samples already in the
delay lines were taken at the old rate, so the next 48F output samples or so
mix the two rates. The receive half changes its mode only at a frame boundary
or out of lock, where this does no harm.

The tag is exact, because every stage is symmetric. A pulse whose peak reaches
the ADC pins at sample n comes out with its largest matched-filter sample
tagged n when n lies on the output grid, and within F/2 of n otherwise.

Resources
---------

============== ================================= ============================
unit           multipliers (``cvt_mul12x16``)     use per converter sample
============== ================================= ============================
``cvt_mod``    2 (one per rail)                  at most 6 products per rail
``cvt_rxfe``   8 (decimation 2, AGC 2, MF 4)      at most 6, 3 and 9 per rail
============== ================================= ============================

The AGC's multipliers are idle for most of each window. They could be folded
onto the decimation multipliers at the cost of a tighter schedule.

Verification
------------

Each testbench builds its expected values from the specification: the ideal
root-raised cosine is computed in floating point for the shaping and matched
filters, the halfband taps come from the table above, and the frame symbols
from the interface specification's mapping. The compare channel is a
testbench model of the time base with the specification's three-cycle
latency, or the project's time base itself in the mod_tbase tests.

=============== ==================================================================================
test            what it checks
=============== ==================================================================================
mod_launch      every modulation at every F: the whole DAC waveform within 2 codes of the
                reference, the header's reference point on its launch sample (best fit of the
                header), back-to-back frames, two idle frames between frames and the idle
                header, disable in mid-stream: the idle frame on the air ends whole, then the
                closing header, the DAC exactly zero from E + FLUSH + 1 and ``streaming``
                falling there
mod_refuse      off-grid launch and launch behind G (both refused at the head), then frames on the
                grid, the first of them at the G that the refused ones met
mod_off_grid    frames at L0, L0 + S, L0 + 3S, L0 + 4S + 1 (refused), L0 + 4S, L0 + 6S, then a
                frame a quarter symbol past L0 + 9S (refused) and one at L0 + 7S, at four modes
mod_mode        QPSK at F = 1 launched at 10,000 with frames at F = 16 for 10,600 and 10,975
                (refused) and 10,976 (sent), a mode change with idle frames and the closing
                header between, a frame of another mode that has fallen behind (refused, old
                stream untouched), and one that reaches the head during the idle frame of
                slot E and cuts the closing header after it 14 samples in (QPSK to BPSK at
                F = 1) or 100 samples in (OQPSK at F = 2 to QPSK at F = 1)
mod_random      four random sequences of 16 frames (on the grid, ahead, off the grid, behind,
                mode changes with and without room, idle frames cut short, the closing header
                of every stream that ends) against a
                predictor of the launch rules, the whole waveform compared, strobe spacing of
                15 to 17 cycles
mod_timeset     time set with a frame armed, and during a frame with the next one committed
                (closing header after the frame), and a set on the start strobe of slot G
                (frame of slot G refused, closing header at G) and one strobe later (frame
                sent, closing header after it), QPSK at F = 1 and BPSK at F = 4
mod_reset       block reset in mid-frame, a frame at the head taken in the first cycle after it
mod_disable     disable with a frame armed and no stream (refused in the cycle the enable
                falls, nothing on the air, no frame taken while disabled); disable in a
                frame with the next one committed (refused once, the frame whole with its
                closing header), enable again during the tail with a frame of another mode
                at E + FLUSH + LEAD (sent) or one sample short (refused); the first disabled
                cycle on the start strobe of a stream's first frame (refused, nothing sent)
                and one cycle later (sent whole with its closing header)
mod_tbase_*     mod_launch at F = 2 and mod_timeset with the project's time base driving the
                compare channel, checked cycle by cycle against the testbench's model. In
                mod_tbase_timeset_take the head frame is taken 1 to 4 cycles before the set
                event with no stream running (QPSK at F = 1, BPSK at F = 2). It must be refused
                once, with no compare load or armed channel after the set and nothing sent,
                and the next frame must start its stream on its own sample
rxfe_response   every output at every F against a floating-point model of the chain at its own
                tag, with and without a DC offset
rxfe_tag        a pulse peak at a known ADC sample, on and off the output grid
rxfe_dc         a DC offset decays to under 8 codes after six time constants
rxfe_agc        regulated level within 5% of 8,192, 20 dB steps up and down at F = 1 and 4,
                one ``signal_step`` pulse within 100 samples of each step up and none at a step
                down or in the 1,000 samples before a step, and no change of the gain from one
                sample to the next beyond the step limit (x1.6 up, x2.1 down, samples of at
                least 400 and unsaturated)
rxfe_agc_limit  a 20 dB step up at mu = 0.5 and one down at mu = 1.25, at F = 1 and 4, with the
                gain read from the loop at every sample: no change beyond half the gain, at
                least one change of exactly half within 20 samples of the step, and the gain's
                128-sample mean within 1 dB of its level before the step over the step factor
                after at most 200 samples
rxfe_reset      block reset in mid-traffic, then rxfe_response at F = 1 and 8 from the release
rxfe_loop       modulator into the front end at every F: signs at every symbol instant, the
                matched filter peaking there, symbol level within 15% of the table above
=============== ==================================================================================

All sixteen pass in the simulator (``make run-mod_launch SEED=7`` and so on),
and mod_launch, mod_disable and mod_random also at seeds 1 to 4. The
testbenches also build in Verilator, where the launch, refuse, off-grid, mode,
random, reset, time set, disable, AGC, tag and loopback scenarios were run and
passed before the closing header was added. They have not been run in
Verilator since. Runs of mod_disable and rxfe_tag with the unit's registers
starting from random values also passed then, but they are not yet part of
the regression.

Each unit was also synthesized alone for ASAP7 at the slow corner, before the
closing header was added, with a
third of the period kept outside the block on every port. Neither has a latch,
and both reach the 1,666 ps clock by the synthesis estimate of the layout:

============ ======== =========== ============ ===========================
unit         cells    registers   area (µm²)   slack by the estimate (ps)
============ ======== =========== ============ ===========================
cvt_mod      8,959    2,460       1,392        0
cvt_rxfe     14,902   4,155       2,219        0
============ ======== =========== ============ ===========================

The synthesis trades spare time for area, so these small slacks say little
about speed. In an earlier run of cvt_rxfe it estimated about 630 ps to spare
in a build for speed. The longest paths are the 29-bit accumulators of the
folded filters. The cvt_mod row is from ``make synth-cvt_mod BUILD=small``.

The stream control keeps no add or compare wider than 32 bits in one cycle,
and G and the compare value ripple in 16-bit chunks. A report of every
failing path at the slow corner, with the same third of the period outside
the block, shows no path from one register of ``cvt_mod_ctrl`` to another.
Its worst paths start at the ``time_set_event`` port and end at the low chunk
of G (-77 ps). Neither unit has been placed and routed.
