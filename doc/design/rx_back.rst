Receive back end: frame synchronization and demapping
=====================================================

The back end of a receive port turns the symbol stream of the timing loop into
LLR frames for the decoder. ``cvt_fsync`` finds the frame headers, resolves the
phase ambiguity that the fourth-power loop leaves, stamps the arrival time and
keeps the EVM sums. ``cvt_demap`` scales the payload rail values by a running
noise estimate into 7-bit LLRs, undoes the whitening and writes them into the
decoder's LLR slot. Both units see at most one symbol every 60 cycles, so each
runs a short per-symbol sequence over a few shared registers and one multiplier.

Symbols arrive as 16-bit two's complement rail values (Q1.15). We take the
nominal rail amplitude as that of a noiseless symbol at the front end's output,
which the frequency, phase and timing units pass on unchanged:

* ``A_NOM = 11180`` (0.341) for QPSK and OQPSK,
* ``A_NOM = 16170`` (0.493) for BPSK, higher because the front end's magnitude
  estimate ``|L| + 0.3125 |S|`` weighs a BPSK symbol by its I rail alone.

Noise lowers the symbol level, because the front end regulates signal and noise
together, so a noisy frame reads its EVM against a point slightly outside the
received cloud.

Only the EVM reference point and the demapper's reset state depend on it.

Frame synchronization
---------------------

``cvt_fsync`` holds the search, verify and lock state machine, the derotation
and the frame close. Its parts sit in modules of their own:

====================== ==================================================================
module                 function
====================== ==================================================================
``cvt_fsync_corr``     hard-decision header correlators, best and held metrics
``cvt_fsync_split``    split-header check at a missing header (see "Closing a frame")
``cvt_fsync_level``    signal test of a header window against the waiting frame's payload
``cvt_fsync_evm``      EVM error terms, the tag and error history, the 13-symbol windows
``cvt_fsync_stamp``    extension of the header's tag to the arrival time
``cvt_fsync_fail``     decoder results and the failure count of a lock
``cvt_fsync_settle``   lock wait after a restart and restart of an unlocked port
====================== ==================================================================

Header correlators
~~~~~~~~~~~~~~~~~~

The correlators work on hard decisions. The sign of each rail is shifted into a
13-symbol window, and each window is compared with the Barker code ``B`` and
with the idle header ``A``. A rail's correlation ``C`` is the number of
agreements times two minus 13, so it runs from -13 to 13 and its sign tells
whether the rail is inverted. A header kind (Barker or idle) then gets a metric
from 0 to 26:

=========== ======================================================================
modulation  metric of one header kind at symbol n
=========== ======================================================================
BPSK        ``2 |C_I(n)|``
QPSK        ``|C_I(n)| + |C_Q(n)|``, and 0 unless both terms are at least 5
OQPSK       the better of the aligned pairing ``|C_I(n)| + |C_Q(n)|`` with equal
            signs and the shifted pairing ``|C_I(n)| + |C_Q(n-1)|`` with opposite
            signs, each only when both terms are at least 5
=========== ======================================================================

The floor of 5 per rail matters for OQPSK. There the symbol just before a
shifted header scores 13 on its Q rail plus a sidelobe on its I rail, and
without the floor it would pass the lock threshold one symbol early.

Each kind also gets a held metric, the metric of the one rotation and pairing
that the last header chose (see "Rotation and rail pairing"). It is the sum of
the two rail correlations taken with the signs that this rotation expects, with
the Q term from ``C_Q(n-1)`` for the shifted OQPSK pairing, and it is 0 unless
both terms are at least 5 (for BPSK it is twice the I term, or 0 when that is
negative). The best metric is never below the held metric, because the held
rotation and pairing is one of the candidates that the best metric tries.

A symbol holds a header of one kind when that kind's metric reaches the
threshold and is strictly above the other kind's metric. The idle header
correlates at most 5 of 13 with the Barker code, so a clean header never looks
like the other kind.

============== ======== ======== ============================================
threshold      QPSK,    BPSK     used for
               OQPSK
============== ======== ======== ============================================
search         20       26       every symbol in search, a change of rotation
                                 or pairing in lock, the held metric in lock
                                 while no signal is present, and the held
                                 metric of the other kind one symbol early or
                                 late in lock
verify         20       18       the header one slot after a search hit
lock           14       14       the held metric of the last header's kind
                                 at the nominal position in lock
lock, other    14       18       the held metric of the other kind at the
kind                             nominal position in lock
shifted        20       18       the held metric of the last header's kind
                                 one symbol early or late in lock
============== ======== ======== ============================================

The last header's kind is the kind of the last header taken, in verify or in
lock. For QPSK and OQPSK the split by kind changes nothing, since their other
kind already needs 20 beside the nominal position and 14 at it.

BPSK correlates a single rail. Random payload matches 12 of 13 symbols (up to
inversion) with a probability of 0.34 % at each position, which is about once
in a 269-symbol slot, and every such false hit costs a slot in verify. The BPSK
search therefore takes a perfect header (0.024 % on random data, 0.07 false
hits a slot), which misses a true header with one symbol error. A shifted
header only competes with the neighbours of a true header, which the Barker
sidelobes keep at 1 of 13, so BPSK can take it at the lock threshold. The
two-rail modulations keep 20 there because the symbol before a shifted OQPSK
header already scores 13 on one rail. On random data
a BPSK metric of 18 (11 of 13 symbols) passes 2.2 % of the time and the
QPSK lock threshold 1.6 %, while the QPSK search threshold passes 0.018 %
(0.025 false hits a slot).

The other header kind is a different matter for BPSK. Over the 12 symbols
that overlap, an idle header one symbol early correlates at 4 with a data
header (8 symbols agree), and a data header with an idle one in the same way.
With a payload symbol of the right sign the early position scores 10, and two
symbol errors in the right places lift it to 18. At the lock threshold of 18
it was then taken ahead of the true header in its slot, which lost the frame
and moved the grid. The other kind therefore needs the search threshold one
symbol off the slot, and the kind of the last header, which is what a stream
nearly always sends next, is taken at 14 (three symbol errors) at the nominal
position. The other kind keeps 18 at the nominal position, because one
symbol error lifts a header one symbol late to 14 there as the other kind.
The study ``dv/unit/fsync/threshold_study.py`` counts every error pattern of
the 13 header symbols and the symbol on either side, with ideal
synchronization and each decision wrong with ``p = Q(sqrt(2 R Eb/N0))``:

=============================== ====== =================== ==================
case (BPSK)                     Eb/N0  lost, 18 throughout lost, kind rule
=============================== ====== =================== ==================
data header after a data header 4 dB   9.5e-3              1.1e-3
data header after a data header 8 dB   9.4e-6              9.5e-8
closing idle after a data frame 4 dB   7.3e-3              7.3e-3
data header after an idle one   4 dB   9.5e-3              9.5e-3
data header one symbol late     4 dB   1.1e-2              9.5e-3
data header one symbol early    4 dB   7.3e-3              7.3e-3
=============================== ====== =================== ==================

A header is lost when it is missed or taken at the wrong position or as the
wrong kind. With a signal present and noise alone at a header position, as in
a short gap, one of the three positions passes at the held rotation in 7.8 %
of slots under the kind rule, against 6.7 % with 18 throughout.

In a silent slot the header positions in lock see noise alone, and at the lock
threshold a slot would hold a header of one kind or the other about 3 % of the
time for QPSK (1.6 % per kind at the nominal position) and about 13 % for BPSK
(2.2 % per kind at each of the three positions). A false data header starts
a frame that fails its syndrome and is handed on unconfirmed, and the loops
then meet the next stream's first header off their track. While the timing
unit's ``present`` output is low, the held metric must therefore reach
the search threshold at all three positions, which noise passes at 0.018 %
(QPSK) and 0.024 % (BPSK). We do not count the position as missing outright,
because a weak BPSK signal near 3 dB dips below the presence threshold for a
few percent of the time (see the synchronization notes, Signal presence), and
a perfect BPSK header is still taken there. Presence falls about 20 symbols after
a signal stops, so a short gap within a stream is not covered, and it rises
about 8 symbols after a signal starts, which is normally before the end of the
first header of a stream. The longer BPSK measure often misses the first
header after silent slots, so a BPSK header position also counts as carrying
a signal when the EVM window of its 13 symbols is below ``SIGNAL_WINDOW_BPSK``
(``signal_window``, see the synchronization notes, Signal presence).

Rotation and rail pairing
~~~~~~~~~~~~~~~~~~~~~~~~~

The signs of the chosen header's two correlations give the carrier rotation,
and the receiver rotates the payload back by it. With OQPSK at 90 or 270
degrees, the transmitter's I rail arrives on the receiver's Q rail half a symbol
before the receiver's I rail, so the header ends one symbol earlier on the Q
rail. We then pair the receiver's I rail of symbol n with its Q rail of symbol
n - 1. This assumes the timing loop pairs each in-phase interpolant with the
quadrature interpolant half a symbol later, as it does.

======== ================= ====================== =====================================
rotation signs (C_I, C_Q)  payload I, Q           timestamp interpolant
======== ================= ====================== =====================================
0        (+, +)            ``I(n), Q(n)``         I of the first header symbol
90       (-, +)            ``Q, -I(n)``           Q of the symbol before it (OQPSK)
180      (-, -)            ``-I(n), -Q(n)``       I of the first header symbol
270      (+, -)            ``-Q, I(n)``           Q of the symbol before it (OQPSK)
======== ================= ====================== =====================================

In the table, ``Q`` stands for ``Q(n - 1)`` with OQPSK and ``Q(n)`` otherwise.
BPSK uses the I sign alone and knows only 0 and 180 degrees. Negation maps
-32768 to 32767. For QPSK and BPSK the timestamp always comes from the I
interpolant of the first header symbol.

Every header resolves rotation and pairing again, in lock too, but in lock the
last choice is held unless the header clearly shows another. A header in lock
keeps the held rotation and pairing when its held metric reaches the lock (or
shifted) threshold. It takes the best rotation and pairing instead when that
metric reaches the search threshold and is strictly above the held metric. We
hold the choice because a noisy OQPSK header can score 14 to 18 at the aligned
pairing, when two symbol errors lift a Q-rail sidelobe to 5 while the true
pairing is shifted, and a frame derotated that way loses about half its
decisions. A 180
degree slip shows the next header at 26 with a held metric of 0, so it still
spoils at most the frame in which it happens. When the modulation changes in
lock, a held BPSK rotation is 0 or 180 degrees (the sign of its I rail), and a
held pairing is shifted only for OQPSK.

Search, verify and lock
~~~~~~~~~~~~~~~~~~~~~~~

A frame slot is 141 symbols (269 for BPSK), and we count positions in a slot
from the last symbol of its header. Positions 1 to 128 (256 for BPSK) are the
payload.

========= =========================================================================
state     behaviour
========= =========================================================================
search    Every symbol is tested with the search threshold. A header of either
          kind becomes a candidate, except at a barred position (see below).
verify    At least one candidate waits for its second header. Exactly one slot
          after a candidate, a header of either kind at the verify threshold
          moves to lock, and anything else drops the candidate. The search goes
          on meanwhile, and up to four candidates are verified side by side.
locked    At the nominal position the lock threshold applies, one symbol early or
          late the shifted threshold, both to the held metric (see above). The
          first position that holds a header becomes the new slot start, so a
          header shifted by a sample skip or stuff is followed. When none of the
          three positions holds a header, the header is missing and the slot grid
          stays on the nominal position. Three missing headers in a row, four
          failures in a row (see "Decoder results") or a rival header
          grid (see "Rival header grid") return to search and pulse
          ``ev_loss``.
========= =========================================================================

The unit enters lock only after the timing unit has reported its loops
settled (input ``loops_settled``) since the last reset (``rst`` or a cleared
``enable``), loss of lock, signal step (the loops' ``restart``, input
``loops_restart``) or first acquisition block of the coarse loop (input
``acquire_start``, which restarts the timing loop's gear). The timing unit
reports settled only after the coarse loop has ended its acquisition and its
own mean error has stayed small for 64 symbols (see the synchronization
design, Settling). A header that verifies earlier stays a candidate for the
next slot. The lock also waits for the fixed wait of 512 symbols after a reset, an
enable, a restart or a loss (and at least 192 symbols after the first
acquisition block), which keeps a lock off the first symbols after a receive
enable or a commit. The fixed wait also starts the count of the unlocked
restart below.

A loss of lock restarts the loops. ``cvt_rx_port`` ORs the unit's loss of
lock into the ``restart`` pulse of ``cvt_cfc`` that the AGC's signal step also
drives, and the phase and timing loops start their acquisition gear again when
the coarse frequency loop applies its first block after the restart (see the
synchronization design). A frame discarded after a half turn does not restart
them. We restart because the loops can settle where frames
keep failing while headers are still found. In ``make sim BUILD=small
TEST=fer EBN0=3.5:0.25:5.5`` without the restart, the chosen rotation of the
3.75 dB point alternated between 0 and 180 degrees from one header to the
next, and at 4.5 dB the header moved one symbol early every two or three slots
with the OQPSK pairing changing as it went. Every frame of both points failed,
through repeated losses and locks. A new signal at the same power and another frequency
offset is also pulled in at the acquisition gain rather than at the quarter
gain of tracking.

Candidates matter because a false hit in random payload would otherwise hold
the unit in verify for a whole slot and hide a true header that follows it.
Candidate positions and the barred position are kept as a phase within the
slot, from a symbol counter that wraps every slot.

The header that completes verification is already in lock, so its frame is
delivered when it is a data header. Only data headers in lock produce
``frame_start`` and ``ev_frame``, and only their payload leaves on
``sym_valid``. A missing header and an idle header pass nothing on.
``frame_boundary`` pulses at the last payload position of every slot in lock,
data, idle or missing, which is where the receive wrapper may take a new mode.

Closing a frame
~~~~~~~~~~~~~~~

A data frame is not closed at its last payload symbol. It waits for the next
header found in lock with ``signal_ok`` (below), across one header position
without one, and is then closed (``frame_end``) or discarded (``frame_abort``):

================================================== ================================
event while the frame waits                        the waiting frame
================================================== ================================
header at the held rotation and pairing            closed
same pairing, rotation turned by 180 degrees       discarded, ``ev_discard``
the same after a split header with signal          closed
header at any other new rotation or pairing        closed
first position missing or without ``signal_ok``    keeps waiting
data header without ``signal_ok`` at the first     closed, unconfirmed
second position in a row missing or without it     closed, unconfirmed
return to search after four failures               discarded, with the loss
receive disable before the decision                abandoned (``llr_abort``)
================================================== ================================

``signal_ok`` asks for a correlation at the held rotation and pairing. We
need it for short gaps. After a cut just behind a frame, the timing unit's
presence measure (a mean over 64 samples, 128 for BPSK) takes tens of symbols
to fall, so the header positions after it are still judged at the lock
threshold, and noise passes that at the held rotation at a few percent of
positions. A header without ``signal_ok`` keeps the grid and may start a
frame, and only the waiting frame treats it as missing. When it does start a
frame, the waiting frame is closed unconfirmed at once, because the new frame
takes the other LLR slot.

``cvt_fsync_level`` takes the derotated rails (``out_i`` and ``out_q``, the I
rail alone for BPSK) with seven bits dropped and keeps six running sums, one
for each header kind at the early, nominal and late position. Each sum adds
every symbol of its window with the sign of its header symbol, which the
countdown to the nominal position (``slot_length - pos_reg``) selects. The
sums settle one cycle after the symbol and their comparisons are registered a
cycle later, well before the decision, so the decision latency is unchanged. A
header of the kind found passes (``pass``) when the sum of the window that
ends at this symbol reaches a floor of 10/16 (``RATIO_16THS``, 9/16 for BPSK)
of the rail count times the payload's mean rail magnitude. The payload sum
covers 256 rail values in both modes, so the floor is a constant multiple of
it, rounded up and registered each cycle. A half turn discards without the
test, because a discard never delivers wrong data, while a turned header that
fell short would leave a slipped frame to a header at the new rotation. The
turned test (``pass_turned``, the sum at or below minus the floor) is used
only for the half turn after a split header, which closes the frame. While the
nominal sums run, we also keep their largest prefix over the first 1 to 12
symbols, and the best split scores twice that prefix minus the full sum. A
missing header at the nominal position needs the split score of either kind
(``split_pass``). A header found at the held rotation passes on its whole sum
alone. A slip in its last symbols, as ``tb_stream_end_slip`` places at symbol
10 of a header, then leaves the good frame before it unconfirmed. We accept
that, because taking the split score there as well raised the pass rate of
noise after a cut by 1.7 times (BPSK at 4 dB), and a noise header at the lock
threshold whose few errors fall in its tail passes a split score as easily as
a slipped header does. This replaces a test of the window's mean magnitude,
which noise raised by the AGC after a cut passed at 1.6e-2 (QPSK) and 0.19
(BPSK) at 4 dB. A header at a quarter turn correlates near zero and counts as
missing, which is harmless because a frame slipped by a quarter turn fails its
syndrome check.

``dv/unit/fsync/level_study.py`` runs the model's AGC and matched filter on a
header and on a cut and gives the rates that the specification lists. Those
figures come from ``--trials 30000 --modulations QPSK`` and ``--trials 12000
--modulations BPSK``, both with ``--seed 5``. The AGC, with a time constant of
about five symbols, raises the noise, so noise after the cut reads a mean
magnitude of about half the payload's at 4 dB, and 0.59 (QPSK) and 0.51 (BPSK)
of it at the second position. Its correlation stays near zero, but noise that
passes the lock threshold agrees with the header in most signs. It correlates
at a mean of 0.34 (QPSK) and 0.30 (BPSK) of the payload's level at 4 dB,
against 0.99 for a header, which sets the ratios. At 4 dB a ratio of 9/16
would fail 7e-7 of QPSK headers (from the statistic's spread) and pass 6.7e-5
of noise, and for BPSK 1/2 would fail 1.7e-4 of headers and pass 5.3e-3 of
noise. A BPSK data header with three symbol errors at full level, as
``fsync_bpsk_three_errors`` sends, correlates at 7/13 and fails the BPSK
ratio.

A receive disable holds the unit and the demapper in reset from the next cycle,
so a frame still waiting for its decision is abandoned with its LLR slot, as a
frame in progress is. We do not close it unchecked at the disable, because the
demapper has no cycle left in which to finish it and the frame has not passed
the half-turn check. The specification counts a frame as complete only once it
is closed.

We wait because of the code. Every row has 16 ones, so the all-ones word is a
codeword, and the complement of a codeword is another one. A carrier slip of
180 degrees between a header and the start of its payload inverts the whole
payload, and the decoder would return the complemented information bits with
SYN_OK set. The only sign of such a slip is the next header, which shows the
rotation turned by half a turn. A slip in the middle of a payload leaves a word
that fails, so the discard costs nothing that was not already lost, except
when the slip falls inside the next header itself. We discard on the half turn
only. A quarter turn cannot leave a codeword, and while the coarse frequency
loop still settles the carrier drifts, so the rotation of successive headers
moves a quarter turn at a time over frames that mostly decode.

The discarded frame has a sequence number and is never decoded, so
``cvt_rx_port`` counts ``ev_discard`` with the losses of lock (RX_LOSS, IRQ
LOSS). It does not restart the loops, and the lock holds, but the discard
counts as a failed frame in the failure count.

A missing header says nothing about the rotation, so the frame before it keeps
waiting for one more slot. A missing header leaves ``rotation_reg`` and
``shifted_reg`` alone, so the next header found is compared with the waiting
frame's own header, and the check is the same as without the miss. The frame
used to be closed at the missing header, and a slip just after a header
followed by a missing header then passed the complement of the payload with
SYN_OK (``tb_rec_slip_missing_header``). A slip inside the next header is the
one case in which waiting would lose a good frame: the header holds the old rotation up to the slip and the
new one after it, so it scores low at both and is missing, and the header
after it shows a half turn. ``tb_rec_slip180`` has exactly this case (a slip
six symbols into a header), and there the frame before the header is good.
``cvt_fsync_split`` therefore reads every header position in lock as a
possible split header. At the nominal position it takes the 13 sign pairs of
the correlator's windows, at the held rotation and pairing, and scans them two
symbols a cycle for the best split point k, scoring agreements with the data
or idle header before k and with its complement from k on. The scan ends
eight cycles after the nominal position's decision, before the late position's
decision, which is at least 12 cycles later. A score of 24 of 26 (26 for BPSK,
whose one rail counts twice), with ``split_pass`` at the nominal position, sets
``split_seen_reg``. The frame then waits for the next position, where a half
turn closes it instead of discarding it. On noise alone a split is reported at
about 1.1e-4 of header positions for QPSK and OQPSK and 2.8e-3 for BPSK (both
kinds, from the score's distribution on random signs). A split used to close
the frame by itself, so after a cut a frame slipped just after its header was
delivered inverted at that rate.

At the second missing header in a row the frame is closed unconfirmed. The
last frame of a stream that ends at the far end (a time set, a mode change or a
transmit disable there) is followed by silence, and no header will ever
confirm it, so waiting longer would only lose it. The price is the data
corruption that remains: a slip within the first symbols of a frame followed
by two or more missing headers, the last frame of a stream included, still
delivers the complement with SYN_OK (``tb_rec_slip_last_frame`` fails on it).
A real fix needs evidence from inside the frame. One way is a slip detector on
the phase loop's excess phase, the phase it accumulates since the header, that
marks a frame in which the loop moved by about half a turn. The fourth-power
loop does not follow a 180 degree step, so such a detector would need the
phase of the loop's input as well. Another is a closing header after the last
frame of a stream, which the transmitter would send before it falls silent,
at the cost of a change to the frame format and the launch rules.

The frame closed there carries ``frame_unconf``, which the decoder turns into
UNCONF in its packet. The flag is held in ``end_unconf_reg`` from the close to
the next close, at least a slot later, like the EVM sums. ``cvt_rx_port``
therefore passes it to the decoder as ``llr_unconf`` without going through the
demapper, and it is still valid at ``llr_done`` a few cycles after
``frame_end``. The decoder's slot logic stores it with the EVM sums at
``llr_done``, copies it into the job context at the take, and pulses
``ev_unconf`` for the port's RX_UNCONFIRMED when the frame becomes a job.

The rate of unconfirmed frames in a running stream follows from the lock
threshold. With ideal synchronization each rail decision is wrong with
probability ``p = Q(sqrt(2 R Eb/N0))`` (``R = 175/256``), and the held metric
at the nominal position passes 14 when each rail has at most 4 of 13 errors
and both together at most 6. A header is then missed with probability 7.7e-5
for QPSK and OQPSK at 4 dB and 3.2e-11 at 8 dB. A BPSK header of the last
header's kind passes with at most 3 errors, unless they leave the other kind
as high, and the threshold study above gives 1.0e-3 at 4 dB and 9.5e-8 at
8 dB over all three positions. Two misses in a row, and so an unconfirmed
frame, come at the square of these, 5.9e-9 and 1.0e-21 per frame for the
two-rail modulations and 1.1e-6 and 8.9e-15 for BPSK. The early and late
positions, which need a metric of 20, and the split check can only lower the
two-rail figures, while a phase or timing error of the loops at 4 dB raises
the symbol error rate above ``p``. The figures are computed, not measured.
A data header found without ``signal_ok`` closes the waiting frame unconfirmed
as well, and at 4 dB that rate, which the specification lists, is larger than
these squares.

A return to search after four failures discards a waiting frame with the loss,
which pulses ``ev_loss`` alone, because the specification counts the waiting
frame with it, as it counts the frame in progress at that loss.

``ev_loss`` and ``ev_discard`` never pulse in the same cycle: a discard is
decided at a header found in lock, which keeps the lock, and a loss leaves it.
When a discard is the fourth failure, the loss follows at the next symbol, so
the single increment of RX_LOSS in ``cvt_rx_port`` counts both. The bound
checker asserts it.

The wait adds 13 symbols to the latency of every frame, and one or two slots
more when headers are missing, and holds its LLR slot in filling for as long. A missing
header starts no data frame, and a data header without ``signal_ok`` closes the
waiting frame before its own frame starts, so the next data frame still finds
the other slot free, and the decoder still sees at most one frame a slot from each port. ``frame_end`` (or
``frame_abort``) comes the cycle after the decision, and ``frame_start`` of a
data header at that position follows three cycles later, after the demapper
has closed the old frame. A return to search after three misses is declared at
the third missing header, where the waiting frame has already been closed at
the second, and one after four failures at the next symbol, which discards
the frame that is open or waiting, so the return always happens with no frame
left open.

Decoder results
~~~~~~~~~~~~~~~

The decoder reports every frame of the port that it finishes, good or failed,
in frame order, whether or not the packet then finds room on the host side.
``result_queued`` pulses when a frame of the port becomes a decoder job, and
``result_valid`` with ``result_ok`` when its decoding ends (``result_ok`` is
the packet's SYN_OK). Aborted frames and frames dropped for want of an LLR
slot never become jobs and report nothing.

In lock, a failed result adds one to the failure count and a good result clears
it. A frame discarded after a half turn (see "Closing a frame") also adds one,
in the cycle of the discard, ahead of any results still due for earlier
frames. Without that, a carrier that keeps turning by half a turn would have
every frame discarded, and the lock would never end.

A missing header adds one as well when ``signal_present`` is high at the late
position's decision (``miss_counted``), since the slot it begins is lost. We
count it because of carrier steps that the phase loop cannot follow. The headers in
lock are then found in some slots and missing in others while the frames
found fail, and with the misses left out only every other slot added to the
count, which doubled the time to the fourth failure. A miss in a silent slot
adds nothing, and one in a short gap, where the presence measure still reads
a signal, may add one.

Four failures in a row return the unit to search, abort a data frame in
progress (``frame_abort``), pulse ``ev_loss`` and restart the loops as any
loss does. When no result of that lock was good (``decoded`` of
``cvt_fsync_fail`` low), the slot phase of the last header is also barred for
the next four slots of the search. The bar keeps a false header (a beacon
repeated slot after slot that carries the Barker code in its payload) from
becoming a candidate again while the true header is verified. A lock that
decoded a good frame was on the true header, so its phase stays open and the
search can take it again as soon as the wait after the loss ends. The count
restarts on entering lock and on the return to search, and results that
arrive while the unit is not locked are not counted.

Decoding lags reception by up to a few frames, so the results of frames queued
during one lock can arrive after the next lock has begun. The unit keeps the
number of frames queued and not yet reported (``pending_reg``, reset by
``rst`` only, because the decoder also finishes the frames of a disabled
port). On entering lock it copies that number into ``stale_reg``, and that
many results are then skipped. Every result that is counted therefore belongs
to a frame of the current lock. With the settling wait after a loss and the
lag of the decoder this rarely matters, but it keeps the rule exact whatever
the lag. The count holds at most 7 frames, and the bound checker flags more.

We count this return to search as a loss of lock because the frame it aborts
has already taken a sequence number in the decoder. Without the count, the gap
in the sequence numbers would show up with RX_LOSS, RX_OVERFLOW and the
decoder's host drops all unchanged. We bar the position for four slots only,
because a true header that failed four times at a poor signal-to-noise ratio
would otherwise never be found again. Even four slots were too long after a
carrier step. Before the misses counted and while every failed lock was
barred, ``tb_rec_freq_far`` (small build, SEED=7) gave its first good packet
after the step from +1 % to -1 % 655 samples past the end of the 12th slot.

Rival header grid
~~~~~~~~~~~~~~~~~

A repeated payload that carries the idle header at one place can be locked to
as a false idle header. It is found in every slot, so the miss count never
ends the lock, and an idle header starts no frame, so neither does the failure
count. In ``fsync_beacon_idle_qpsk`` the unit used to receive no true frame in
48 slots this way. We therefore follow one rival position while locked. A
symbol outside the lock window (the nominal position and one symbol either
side) is a rival header when the best metric of one kind reaches 24 (26 for
BPSK) and is above the other kind's, which is 25 of 26 rail values (13 of 13)
at some rotation and pairing. The first rival header seen while none is
followed sets ``rival_phase_reg`` to its slot phase. One slot later it must be
seen again at that phase, or it is dropped, and a data header found in lock
drops it at once. The fourth rival header in a row is a trip, handled as the
fourth failure is: return to search, ``ev_loss`` and the loops restart. The
phase of the lock's last header is then barred for four slots whatever the
lock decoded, so that the true header is verified during the wait while the
false one is kept out.

The threshold and the count come from the idle stream, which a link sends for
as long as the host has nothing queued, and whose lock must hold. Every idle
frame carries the whitened all-zero payload, so its false positions repeat
from slot to slot just as the beacon's do. Off its own header the idle stream
scores at most 18 as a data header and 16 as an idle header for QPSK and
OQPSK (any pairing), and 18 for both kinds at many positions for BPSK. Noise
must then flip three of the four wrong rail values of a QPSK position to reach
24, or both wrong values of a BPSK position to reach 26, in each of four slots.
With each rail decision wrong with probability ``p = Q(sqrt(2 R Eb/N0))`` and
the terms summed over every position, kind, rotation and pairing, a true idle
stream trips the rival grid with the probability per slot below. The second
column is the chance that a true header reaches the rival threshold in a slot.

=========== ============= ======================= ==========================
modulation  Eb/N0 (dB)    true header passes      false trip per idle slot
=========== ============= ======================= ==========================
QPSK        4             0.80                    1.5e-17
QPSK        10            0.999996                7.0e-46
OQPSK       4             0.80                    3.1e-17
OQPSK       10            0.999996                1.4e-45
BPSK        4             0.66                    4.4e-12
BPSK        10            0.9986                  3.3e-31
=========== ============= ======================= ==========================

Three missing headers in a row already end a lock at 4.6e-13 a slot for QPSK
and 3.9e-7 for BPSK at 4 dB, so the rival grid adds little to the losses of a
weak link. Two slots in a row instead of four would trip a BPSK idle stream at
8.7e-6 a slot at 4 dB, about once every three seconds at F = 1. A threshold of
24 for BPSK (one wrong symbol) would pass a BPSK position at 18 with a single
flip. The figures are computed from independent hard decisions, not measured.
``fsync_idle_run_qpsk`` and ``fsync_idle_run_bpsk`` run 30 idle frames with this
payload and no noise, where a threshold of 18 trips within the run, and
``fsync_idle_run_qpsk_noisy`` runs them with 2.3 % rail errors.

A stream whose data frames alternate with idle frames still ends a false idle
lock, because the true grid holds a data or idle header in every slot and the
false one is missing in the idle slots without ever becoming a data header.
A true lock over such a beacon is not disturbed by the false idle header at 26
in every slot, because each data header found in lock drops the rival.

Recovery
~~~~~~~~

The specification bounds recovery at 12 slots, from the first slot of a clean
signal to its first good packet, from any state. The worst cases are these,
counted in slots of the clean signal:

* Locked on a position where the new signal has no header: three missing
  headers (slots 1 to 3), the fixed wait of 512 symbols after the loss, into
  which the coarse loop's three acquisition blocks and the 64 settled symbols
  that overlap the last of them fit (2,048 samples, 3.6 slots for QPSK and
  OQPSK and 1.9 for BPSK, when every block holds a carrier line), lock at the
  first header after that, verified from a candidate found before it
  (slot 7), the close of that frame at the next header (slot 8) and its
  decoding in the same slot. Each miss also adds to the failure count while
  the new signal is present, which can only end the lock sooner, and a loss
  by missing headers bars nothing.
* Locked on a repeated false header: four failed frames, each closed at the
  next false header (slots 2 to 5), the last result in slot 5 or 6 behind the
  decoder's lag, the settling wait of 3.6 slots (to slot 9 or 10), lock on the
  true header, which was found during the wait while the false one was barred
  (the false lock decoded nothing), and the close and decoding of its frame
  one slot later (slot 10 or 11).
* Locked on the true header when the carrier steps further than the phase
  loop can follow: the frame under the step fails, and every later slot adds
  one, by a failed frame or by a missing header, so the fourth failure can
  come in slot 3. The lock decoded good frames before the step, so its
  position stays open. The settling wait follows, the lock on the true header
  verified from a candidate found in the wait (slot 7), and the close and
  decoding of its frame one slot later (slot 8). ``tb_rec_freq_far`` steps an
  OQPSK carrier from -1 % to +1 % of the symbol rate and back, and its first
  good packet leaves 8.16 slots after the first slot of either step in both
  builds at SEED=7. ``tb_rec_freq_far_busy``, with the other three ports
  keeping the decoder busy, gives 9.69 slots after the step to +1 % and 8.69
  after the step back (large build, SEED=7).

* Out of lock with the coarse loop on an earlier signal: a port whose wait
  has ended and whose loops hold the frequency of a signal that has gone (for
  example one at +2% of the symbol rate, followed by a clean signal at -1%
  of the same power, so no signal step) may see every header of the new signal
  below the search threshold. Since it never locked, it cannot lose lock. The
  unit therefore pulses ``restart_request`` after three slots (423 symbols, 807
  for BPSK) past the wait without lock, and ``cvt_rx_port`` ORs it into the
  loops' ``restart`` with the signal step and the loss, which clears the coarse
  frequency word and starts a new wait. In the worst case the clean signal
  starts just as the count begins: the restart (slot 3), the coarse loop's
  three acquisition blocks with the settling count in the last of them (to
  about slot 7 when the first block comes 390 symbols after the restart),
  lock at the next header verified after that (slot 8), and the close and
  decoding of its frame one slot later (slot 9). The unit tests
  ``fsync_dark_restart_qpsk`` and ``fsync_dark_restart_oqpsk`` feed 14 frames
  that turn too fast for any header to pass and check the two restarts and the
  lock after them. Where the new signal follows a gap of 16 symbols or more,
  ``cvt_rx_port`` restarts the loops as it appears, without the three slots.
  In ``tb_rec_unlocked_far`` (signal A at +2 % cut, signal B at -1 % 40
  symbols later) the first good packet of B then leaves 5.16 slots after its
  first slot in the small build.
* Locked on a repeated false idle header, with the true header ``x`` symbols
  after it: the true header is the rival in the first four slots after the
  lock (the trip at slot 3 and ``x`` symbols), the 512-symbol wait, lock on the
  true header four slots after the trip, verified from a candidate found in
  the wait while the false position is barred (slot 7), the close of its frame
  one slot and 13 symbols later (slot 8) and its decoding, at most 0.8 slot
  behind three other jobs on the large build. That is at most 8.9 slots after
  the first slot after the lock. BPSK waits only 1.9 slots and locks two slots
  after the trip, at most 6.9 slots in all. A true header missed at the rival
  threshold restarts the count and adds up to four slots, which happens in
  4e-6 of slots for QPSK and 1.4e-3 for BPSK at 10 dB.

The second case is the longest, and we have measured it on the large build
with the other three ports keeping the decoder busy. Counted from the first
slot after the lock on the false header, whose first symbol is ``x`` symbols
after the true header, the first good packet leaves at

::

    8.72 slots + (4 x + D1 + W + D2) / 564

where the fixed part is the four false frames (4 slots), the settling wait
(the 512-symbol wait after the loss, which holds the coarse loop's three
acquisition blocks and the 64 settled symbols, 2,048 samples or 3.63 slots)
and the close of the first true frame (one slot and 13 symbols). D1 is
the decoder's lag on the fourth false frame, W the time from the end of the
wait to the next true header, and D2 the lag on the first true frame, all in
samples. A job of 16
iterations takes 1,684 cycles (about 112 samples) on the large build (see the
decoder's design description), so D1 is at most four such jobs and D2 at most
three and a short one. With every term at its maximum at once (x = 87, the
last place the pattern fits in the information bits, and W a whole slot) the
sum is 11.84 slots, within the bound. In practice the terms do not reach
their maximum together either, because the other ports' jobs come once a
slot at one phase: when port 0's false frames wait behind them, its true
frames, which close 4x samples earlier in the slot, do not, and the end of
the wait is then tied to the other ports' phase. With the earlier settling
wait of 4.09 slots the same sum was 12.3 slots, and the bound rested on that
argument alone.

================================ ====== ====== =========
run (large build, seed 7)        x      W      recovery
================================ ====== ====== =========
``tb_rec_barker_payload_busy``   53     0.63   9.69
``tb_rec_barker_late_true``      32     0.94   9.39
================================ ====== ====== =========

W and the recovery are in slots, against the bound of 12. Both tests read
the lock from STATUS and the end of the wait from the frame synchronizer.
The late-true test launches the other ports' frames 150 and, in a second
run, 170 samples further ahead of port 0 than the busy test does, and the
table gives the second run. The first puts the true header 0.90 slot after
the wait and recovers in 9.43 slots. Before missing headers counted, seeds 1
to 4 gave the same recovery figures and W within 0.01 slot, and they have not
been run since. With port 0 alone, ``tb_rec_barker_payload`` recovers in 9.16
slots and ``tb_rec_idle_payload`` (the false idle header of the last case
above, x = 53) in 8.16 slots in the small build at SEED=7. Before missing
headers counted, both builds and seeds 1 to 4 gave the same.
In the busy test with the earlier 512-symbol wait we also took the unit's
internal timing from its signals in a separate run of the same seed: D1 was
0.36 slot and D2 0.56 slot. This was not repeated on the three-block
acquisition. Counting from the start of the slot in which the false lock is
made, instead of the first slot after it, adds one slot.

These tests enable the receive half 512 symbols (the specification's lock
wait) before a point 30 symbols after the true header of a frame, so the
wait ends between that header and the false one, and the false header is the
first the port can lock to. Each test checks that its case took place: a
loss of lock in RX_LOSS, and on STATUS a lock, a return to search and a
second lock, whose phases in the slot must differ by the false header's
offset (4x samples, within two symbols). The late-true test also requires
one of its runs to lock at least 0.85 slot after the end of the wait.

The hold of the rotation and pairing costs at most one frame after a slip,
because a clean header at another rotation scores 26 against a held metric
of 0.

Arrival time
~~~~~~~~~~~~

The timestamp is the tag and fraction of the interpolant that carries the
transmitter's I rail of the first header symbol, taken from a 16-entry history
of the symbols' tags (a ``cvt_ram_1r1w``). The 32-bit tag is extended against
the time base, which is registered together with the strobe count one cycle
before the extension, in the cycle of the history read:

::

    high = time_now[63:32] - (tag > time_now[31:0])
    frame_stamp = {high, tag, fraction}              80 bits: count 79:16, fraction 15:0

so the count is the most recent one at or before ``time_now`` whose low word is
the tag. A tag may be up to 2^32 - 1 samples old.

``frame_tset`` is set when a time set fell between the tag's sample and the
extension. The unit counts strobes (changes of ``time_now[0]``) since the last
``time_set_event``, which arrives in the first cycle of the set value, and
flags the frame when the age ``time_now[31:0] - tag`` is larger than that count.
The rule is exact for a set that moves the time base forward. A backward set
can go unflagged when its step lies between the time from the tag's sample to
the set and the tag's age (at most a few hundred samples).

The drift of the loop is taken one step after the header's decision. It is
set when the timing unit's ``steady`` is low, when an OQPSK header in lock
turns the rotation by a quarter from the header before it, or when
``loops_settled`` has fallen while ``signal_present`` was high and has not come
back since. We keep that last condition in a register of its own, because
``loops_settled`` also falls in a silence and then takes 64 symbols to return.
A frame after silent slots keeps its arrival time, since the loops coast on
held rates and the header meets them where the last one left them. When the
count has not returned 72 symbols after ``signal_present`` rose, though, the
loop has pulled its strobes in with the count cleared, and that counts as a
fall while the signal was present.

The loop can also be pulled back after the header, as when a BPSK lock meets
strobes that a frame of another mode moved in a gap (``tb_bpsk_gaps``, small
build, SEED=7). The mean error then rises only after the header has been
decided. The synchronizer therefore keeps the loop's conditions (all but the
quarter turn) at every symbol of an open frame, and ``frame_drift`` (TDRIFT)
is set at the close from the header's value and everything seen up to the
closing header. It is held from that close to the next, like ``frame_unconf``.
``cvt_rx_port`` passes the flag to the decoder as ``llr_drift`` without going
through the demapper, and the decoder's slot stores it with UNCONF at
``llr_done``.

EVM and frame end
~~~~~~~~~~~~~~~~~

The EVM error terms of each symbol enter running sums over the last 13
symbols, which cover the header when it is recognized. A data header starts
the frame's error sum with these window sums (the Q window of the symbol before
with the shifted OQPSK pairing), and each payload symbol adds its two terms.
The frame's sums are copied when it closes, because a data header at the same
position starts the next frame's sums, and ``frame_end`` carries the two sums of
"EVM sums" below.

Timing of one symbol
~~~~~~~~~~~~~~~~~~~~

A symbol takes ten cycles from ``s_valid`` through the unit, so symbols must be
at least 12 cycles apart (they are 60 or more).

=========== ===================================================================
cycle       work
=========== ===================================================================
1           signs into the correlator windows, EVM deviations
2 to 5      squares on the shared multiplier, correlation counts and metrics,
            history write and read of the symbol 13 back
6           window sums
7           state machine step, payload symbol out on the next cycle
8 to 10     history read of the header entry with a copy of the time base,
            extension, ``frame_start`` on the cycle after
=========== ===================================================================

Demapper arithmetic
-------------------

Everything below is integer arithmetic. ``>>>`` is an arithmetic right shift
(floor division by a power of two), ``|y|`` is the magnitude, and
``clamp(x, lo, hi)`` limits ``x`` to the range given.

Rail values
~~~~~~~~~~~

The demapper receives the payload symbols of data frames only, already
derotated into the transmitter's frame. A symbol contributes its rail values in
this order:

============ ==================================== ===============================
modulation   rail values of payload symbol m      coded bit index
============ ==================================== ===============================
BPSK         I                                    m
QPSK, OQPSK  I, then Q                            2m, then 2m + 1
============ ==================================== ===============================

The Q rail of a BPSK symbol is ignored. Each rail value ``y`` (16 bits, signed)
is first turned into an LLR with the frame's scale and then fed to the noise
estimator, in the order of the table.

Noise estimator
~~~~~~~~~~~~~~~

The estimator keeps two running averages over the rail values: the mean
magnitude (an estimate of the symbol amplitude) and the mean squared deviation
of the magnitude from that mean (an estimate of the noise variance per rail).
Both use a forgetting factor of ``1 - 2^-8``, so their time constant is 256 rail
values, about one frame.

================ ======== =========================================== ================
register         bits     meaning                                      reset value
================ ======== =========================================== ================
``amp_reg``      24, u    mean magnitude, 8 fractional bits            ``11180 * 2^8`` = 2,862,080
``var_reg``      30, u    mean squared deviation, integer LSB^2        ``5590^2`` = 31,248,100
================ ======== =========================================== ================

The reset values stand for a QPSK symbol of amplitude 11180 with a per-rail
signal-to-noise ratio of 4 (6 dB), whatever the modulation. For each rail value ``y``:

::

    m        = min(|y|, 32767)                          15 bits, unsigned
    e        = m - (amp_reg >> 8)                       17 bits, signed
    d        = clamp(e >>> 4, -2048, 2047)              12 bits, signed
    amp_next = amp_reg + (((m << 8) - amp_reg) >>> 8)
    var_next = var_reg + ((((d * d) << 8) - var_reg) >>> 8)

``amp_reg`` and ``var_reg`` take ``amp_next`` and ``var_next`` together, so the
deviation of a Q value uses the mean already updated by the I value of the same
symbol. Both registers stay in range (never negative, ``amp_reg`` below
``2^23``, ``var_reg`` below ``2^30``). The square ``d * d`` is at most ``2^22``
and goes through the 12 by 16 multiplier. We deliberately square the magnitude
deviation rather than the distance to a decided point, so the estimate is
independent of the constellation; it reads slightly low at low signal-to-noise
ratios because of the folding of ``|y|``, which the scaled min-sum decoder does
not mind.

Only the payload of data frames reaches the demapper, so headers and idle
frames never update the estimator. The payload of an aborted frame does update
it. Reset and a cleared receive enable return both registers to their reset
values.

LLR scale
~~~~~~~~~

The LLR of a rail value for bit 0 against bit 1 is ``L = 2 A y / s^2`` with
amplitude ``A`` and noise variance ``s^2``, and the (5,1) code is ``2L``. The
demapper computes one scale per frame, at the data header (``frame_start``),
from the estimator state at that moment. The scale stays fixed for the whole
frame, so the LLRs of frame n depend on the payloads of the data frames before
it, never on its own.

The reciprocal of the variance comes from normalization and a 64-entry table:

::

    v    = max(var_reg, 1)
    p    = position of the leading one of v             0..29
    j    = the 6 bits of v below the leading one        (v << (6 - p) when p < 6)
    T[j] = floor((2^19 + (129 + 2j)) / (2 * (129 + 2j)))  = round(2^18 / (129 + 2j))

so that ``1 / v`` is about ``T[j] / 2^(11 + p)``. ``T`` runs from 2,032
(``j = 0``) down to 1,028 (``j = 63``). Taking the midpoint of each table
interval keeps the error of the reciprocal within 0.8 %. The table is the
constant module ``cvt_demap_recip``, written by its generator script in the
model directory.

The amplitude is multiplied in and the product normalized to a 12-bit mantissa
``S`` and a shift ``k``:

::

    a16 = amp_reg >> 8                                  15 bits
    P   = T[j] * a16                                    below 2^26
    q   = max(position of the leading one of P, 10)     (q = 10 when P < 1024)
    S   = P >> (q - 10)                                 0..2047
    k   = clamp(19 + p - q, 0, 31)

For a rail value ``y`` the code before saturation is then

::

    x    = y * S                                        28 bits, signed
    r    = x                                 when k = 0
    r    = (x + 2^(k-1)) >>> k               when k > 0 (round half up)
    code = clamp(r, -63, 63)

which is ``4 a16 y / v`` to within the table error. The clamp of ``k`` changes
no result: a shift below 0 only occurs with ``S >= 1024``, where every nonzero
``y`` saturates anyway, and a shift of 31 already gives 0 for every ``y``.

For example, with ``amp_reg = 8192 * 2^8`` and ``var_reg = 4096^2`` we get
``p = 24``, ``j = 0``, ``T = 2032``, ``P = 16,646,144``, ``q = 23``,
``S = 2032`` and ``k = 20``, and a rail value of 8192 gives the code 16, which
is exactly ``4 A^2 / s^2``. The reset state gives ``p = 24``, ``j = 55``,
``T = 1097``, ``S = 1497`` and ``k = 20``, and the code 16 for a rail value of
11180.

De-whitening and output
~~~~~~~~~~~~~~~~~~~~~~~

The whitening sequence ``w[0..255]`` is that of the transmitter (PN9,
``w[0..8] = 1``, ``w[k] = w[k-4] XOR w[k-9]``). The LLR written for coded bit
``n`` is ``-code`` when ``w[n] = 1`` and ``code`` otherwise, so a positive value
still favours a coded bit of 0. The range -63..63 is symmetric, so the negation
never overflows. The demapper steps a 9-bit shift register once per LLR rather
than indexing a table, and restarts it at each data header.

LLRs are written in index order, 0 to 255, at most one per cycle. A BPSK frame
writes one LLR per payload symbol and a QPSK or OQPSK frame writes the I LLR
and then the Q LLR of each symbol in consecutive cycles.

EVM sums
--------

The EVM sums follow the EVM definition of "Low-Power SDR Design on an FPGA for
Intersatellite Communications" (IEEE Trans. VLSI Systems, 2018), Section VI-C:
the sum over the frame of the squared distance between each received symbol and
its ideal constellation point, and the sum of the squared ideal points. As
there, the ideal point is the constellation point nearest to the received
symbol, at the nominal amplitude ``A_NOM``. Software divides the two sums and
takes the square root.

The sums run over every symbol of the frame, the 13 header symbols and all
payload symbols (141 symbols for QPSK and OQPSK, 269 for BPSK), on the same
rail values that the demapper sees. With OQPSK locked at 90 or 270 degrees, the
transmitter's I rail of frame symbol t comes from the receiver's Q rail of the
symbol before, and the sums follow that pairing. The nearest-point error of a
rail does not depend on the sign of the rail, so the sums can be taken before
the phase ambiguity is resolved.

Each rail contributes a squared error ``err`` and a squared ideal value
``ref``, in units of 2^8 LSB^2 (rail values shifted right by 4):

::

    m   = min(|y|, 32767)
    d   = clamp((m - A_NOM) >>> 4, -2048, 2047)        I rail, and Q rail of QPSK, OQPSK
    d   = m >>> 4                                       Q rail of BPSK (ideal value 0)
    err = d * d                                         at most 2^22
    ref = (A_NOM >> 4)^2                                I rail, and Q rail of QPSK, OQPSK
    ref = 0                                             Q rail of BPSK

``frame_evm_err`` is the sum of ``err`` over both rails of every symbol of the
frame and ``frame_evm_ref`` the sum of ``ref``. Both are 32 bits, unsigned. At
most 538 rail values of at most 2^22 are summed, so the sums never overflow and
need no saturation. ``frame_evm_ref`` is a constant of the modulation:
282 x 698^2 = 137,391,528 for QPSK and OQPSK and 269 x 1010^2 = 274,406,900
for BPSK.

Interfaces
----------

``cvt_fsync`` takes the decoder's results and hands frames to ``cvt_demap`` on
the signals below, all one-cycle pulses with their data valid in the same
cycle.

================== ===== ======================================================
signal             width meaning
================== ===== ======================================================
result_queued      1     input: a frame of the port became a decoder job
result_valid       1     input: the decoder finished a frame of the port
result_ok          1     input: that frame has zero syndrome, with
                         ``result_valid``
loops_restart      1     input: the loops restart (signal step or loss of
                         lock), wait for settled loops again
acquire_start      1     input: the coarse loop's first acquisition block,
                         wait for settled loops again
loops_settled      1     input, a level: the timing unit reports its loops
                         settled
signal_present     1     input, a level: the timing unit's presence measure
                         reads a signal (held thresholds, missing headers in
                         the failure count)
timing_steady      1     input, a level: the OQPSK slip detector has read
                         steady rails over the last 16 symbols
restart_request    1     three slots past the wait without lock, restart the
                         loops
sym_valid          1     one payload symbol of a data frame in lock
sym_i, sym_q       16    the symbol, derotated into the transmitter's frame
sym_index          8     payload symbol index, 0 to 127 (255 for BPSK)
frame_start        1     data header in lock, 57 cycles or more before its
                         first payload symbol
frame_stamp        80    arrival time, count in 79:16 and fraction in 15:0
frame_tset         1     a time set fell between the header's tag and its
                         extension
frame_drift        1     the timing loop was unsettled or unsteady from the
                         header to the close, valid with ``frame_end``
frame_end          1     the waiting frame is closed, the cycle after the
                         next header found in lock
frame_evm_err/ref  32    EVM sums of the frame, valid with ``frame_end``
frame_unconf       1     the frame was closed unconfirmed, held from
                         ``frame_end`` to the next close
frame_abort        1     the open or waiting data frame is abandoned
frame_boundary     1     last payload position of a slot in lock
lock_state         2     search 0, verify 1, locked 2
ev_frame, ev_loss  1     data header in lock, any return from lock to search
ev_discard         1     the waiting frame is discarded at a header that
                         turns the rotation by 180 degrees
================== ===== ======================================================

``cvt_demap`` writes the decoder's slot. ``llr_start`` follows ``frame_start``
by one cycle and carries the stamp, the time-set flag and the modulation,
MAX_ITER and ET of the configuration in force at the header. ``llr_valid``
writes one LLR (``llr_index``, ``llr_value``) per cycle at most, in index order.
The I LLR of a symbol leaves six cycles after ``sym_valid`` and the Q LLR one
cycle later. ``llr_done`` follows the 256th LLR, once ``frame_end`` has been
seen, and carries the EVM sums. ``llr_abort`` marks the open frame as
abandoned, on ``frame_abort`` and also in the first cycle in which the receive
enable is low, because the cleared enable holds the unit in reset from the next
cycle. A ``frame_start`` that finds a frame still open aborts it in the same
cycle as the new ``llr_start``. Frame synchronization never does this, and the
bound checker flags it.

Verification
------------

The bound checkers (``cvt_fsync_checker``, ``cvt_demap_checker``) assert the
frame bracket, the payload and LLR order, input spacing, the lock state of
every output, no lock before the loops report settled, one decoder result for
every queued frame and known control outputs. They also assert that
``frame_unconf`` is set at exactly the closes made at a position without a
header with ``signal_ok``, at the first such position only when a data frame
starts there, and changes only at a close or an abort, and
that a rival trip comes at least three slots after the last data header or
entry into lock. The decoder's checker follows the flag from the slot at
``llr_done`` to the job and to bit 11 of the packet's status word.

``tb_demap`` drives 60 random frames of all three modulations with random
amplitudes and noise, full-scale, silent and tiny frames, a run of nearly
noiseless frames that drive the LLRs into saturation, a long noiseless run
that drives the variance estimate down to where the scale shift is clamped at
0, aborts and enable drops
(the next frame starts from the reset state), and dumps the rail values, the estimator state at each header and every LLR. A
post-simulation script runs the same inputs through the bit-exact model of
"Demapper arithmetic" and compares every LLR and the estimator state. The
testbench itself checks the metadata, the EVM values passed through, the LLR
order and count, and that every frame ends in ``llr_done`` or ``llr_abort``.

``tb_fsync`` builds a symbol stream of about 48 slots from the frame format,
with noise, one carrier rotation for the run, OQPSK pairing where the rotation
calls for it, and a tag and fraction for every interpolant. The stream has runs
of idle frames, a data header whose time is taken just before the low word of
the time base wraps, two missing headers (lock must hold), a dropped and a
repeated symbol just ahead of two data headers, a 180 degree slip in mid-frame,
a forward time set during one header, three missing headers (one loss, then
acquisition at a rotation 90 degrees on), and a receive disable in mid-frame
with the next symbol in the first cycle after it. The testbench checks every
payload symbol against the transmitted value, every stamp against the known
interpolant time, the time-set flag, the EVM sums computed from "EVM sums",
that every data frame after acquisition arrives exactly once, that no idle
frame starts a frame, and that the slipped frame, and no other, is discarded
at the next header (``ev_discard`` with ``frame_abort``). The data frames
before the two and the three missing headers must be closed at the second
missing header. No frame is closed or aborted twice, and the cycles in which
``ev_loss`` or ``ev_discard`` pulses must number the losses plus the
discards, as the single increment of RX_LOSS counts them. The beacon runs repeat one payload with the Barker code
in it and start the stream so that the false header is found first. The
testbench then acts as the decoder and fails every frame taken at a false
header after a decoding delay, and expects the return to search, the abort of
the false frame then in progress, and at least four true frames after
it. A demapper is attached to the outputs, so its bound checker sees the real
frame timing, and the testbench counts its starts, completions and aborts.

The testbench's decoder stand-in queues every frame handed on and reports its
result after a fixed delay, in order. Frames taken at a false header fail. With
``fail_runs`` set, true frames also fail in runs of that length with one good
frame between runs, so a count that does not restart on a good frame, or that
counts results across two locks, returns the unit to search and loses frames
that must arrive.

======================== ==========================================================
test                     stream
======================== ==========================================================
demap_random             60 random frames, checked against the model
fsync_qpsk_r0 .. r3      QPSK at each starting rotation
fsync_oqpsk_r0 .. r3     OQPSK at each starting rotation
fsync_bpsk_r0, r2        BPSK at both rotations
fsync_*_noisy            QPSK, OQPSK and BPSK with noise at half the amplitude
                         (2.3 % symbol errors per rail)
fsync_beacon_*           the repeated beacon for QPSK, OQPSK and BPSK, with a
                         decoder that fails a frame 2,000 cycles after its end,
                         so the return to search aborts a false frame
fsync_beacon_*_quick     the beacon with failures after 100 symbols, so the
                         return to search falls after the true header of a slot
                         and the wait after it ends between a false and a true
                         header (with the default delay of 33 symbols the wait
                         ends between a true and a false header, and only the
                         barred position keeps the false one out)
fsync_beacon_idle_*      the beacon with the idle header in its payload, for QPSK,
                         OQPSK and BPSK; the rival grid must end the false lock
                         with one loss and no false frame, and the first true
                         frame must start within eight slots of the lock
fsync_idle_run_*         30 idle frames in a row with the whitened all-zero
                         payload (QPSK and BPSK, and QPSK with 2.3 % rail
                         errors); the lock must hold through them
fsync_fail_runs_*        QPSK and OQPSK streams whose true frames fail in runs of
                         three with a good frame between, reported 2.4 slots
                         late, without the two missing headers, which would
                         add to the count; the lock must hold (one loss, the
                         planned one)
fsync_qpsk_spin          from frame 50 the carrier turns half a turn in every
                         frame; four discards in a row end the lock, and the
                         fourth discard and its loss pulse one symbol apart;
                         the lock had decoded, so its position is locked again
                         after the wait and discards one more frame (two
                         losses in all, six discards, eight demapper aborts)
fsync_oqpsk_weak_header  OQPSK at 90 degrees with one data header carrying five
                         symbol errors, so that the held rotation and pairing
                         score 16 and the aligned pairing at 180 degrees 18; the
                         frame must arrive with its payload right
fsync_beacon_qpsk_lag    the QPSK beacon with results 5.4 slots late and true
                         frames failing in runs of three, so the false frames'
                         last failures arrive in the true lock and must be
                         skipped
fsync_slip_miss_*        a half turn at the first payload symbol of frame 21,
                         whose next header is missing (QPSK and BPSK); the
                         slipped frame must be discarded at the next header
                         found and never closed. With the next two missing
                         (``miss2``, OQPSK at 90 degrees) it is closed
                         unconfirmed at the second, as specified
fsync_slip_miss3_qpsk    the same with three missing headers; the slipped frame
                         is closed unconfirmed at the second, the third ends
                         the lock (two losses), and the time set is left out
fsync_split_*            a half turn inside the header after frame 21 (QPSK at
                         symbol 6, OQPSK at 90 degrees with an idle header at
                         symbol 4, BPSK at symbol 3), which is then missing; the
                         frame before it must be closed at the next header,
                         confirmed, with its payload right
fsync_noise_lock_*       frame 21 slipped at its first payload symbol and a
                         header at a third of the signal's level, at the lock
                         threshold and the rotation before the slip; QPSK (a
                         data header) must close frame 21 unconfirmed and
                         discard the frame it starts, BPSK (an idle header)
                         must discard frame 21 at the next header
fsync_noise_loud_*       the noise headers of ``fsync_noise_lock_*`` at three
                         quarters of the signal's level, which pass a test of
                         the window's mean magnitude but not the correlation
fsync_noise_random_*     the same with the symbol errors at random places
fsync_noise_split_*      the same frame 21 and a split header at a third of
                         the signal's level; QPSK must discard frame 21 at the
                         half turn after it, BPSK with the next header lost
                         must close it unconfirmed
fsync_shift_*            QPSK, OQPSK and BPSK data frames before a header
                         found one symbol early (frame 10) and one late (frame
                         16), each closed confirmed by that header
fsync_bpsk_early_idle    a BPSK data header with errors at symbols 0 and 2 and
                         the symbol before it at +1, so the idle header one
                         symbol early scores 18; the data header must be taken
                         in its slot
fsync_bpsk_three_errors  a BPSK data header with errors at symbols 1, 3 and 4,
                         held metric 14, taken in its slot; it fails the signal
                         test, so the frame before it may close unconfirmed
fsync_drift_*            QPSK and OQPSK with TDRIFT expected on the frames
                         around an unsteady header and a header met while the
                         timing loop is off its level, on a frame whose loop
                         leaves its level in the payload, and for OQPSK on the
                         frame whose header turns the rotation by a quarter
fsync_early_settle_qpsk  QPSK with the loops settled after 64 symbols; the lock
                         must still wait for the 512-symbol wait
fsync_dark_restart_*     QPSK and OQPSK whose first 14 frames take a random
                         quarter turn at every symbol, so no header passes; the
                         unit must ask for exactly two restarts (512 + 423
                         symbols apart, fed back as ``loops_restart``) and then
                         lock; every other test must ask for none
fsync_silence_71 .. 73   QPSK with a silence of 30 symbols (noise alone, presence
                         low) in the payload of frame 13, settling lost 8 symbols
                         into it and back 71, 72 or 73 symbols after the first
                         symbol of the return; only the return at 73 flags the
                         frame with TDRIFT
======================== ==========================================================

Limitations
-----------

* The unlocked restart counts from the fixed wait of 512 symbols (192 after
  the coarse loop's first block), or from the moment the loops settle if that
  is later. A port whose loops never settle, for example at an Eb/N0 far below
  the specification's, therefore still restarts three slots after the wait.

* The correlators use hard decisions. The thresholds were set by counting
  errors, not with the floating-point model at the acquisition target, and the
  acquisition test at the top level has not been run against this unit.
* A time set that moves the time base backward by less than a header tag's age
  can leave ``frame_tset`` clear.
* A frame slipped by 180 degrees just after its header and followed by two or
  more missing headers, the last frame of every stream included, is delivered
  with the complement of its payload and SYN_OK (see "Closing a frame").
* A header on noise reaches the signal level at the rates that the
  specification lists, and a frame inverted just after its header is
  delivered with SYN_OK if such a header also passes the lock threshold at
  the frame's rotation, or splits and is followed by a half turn.
* A BPSK header split by a half turn at symbols 4 to 9 can be taken one
  symbol early or late at the lock threshold, which starts a false frame
  (seen in ``tb_fsync`` with ``+split_at``, so ``fsync_split_bpsk`` splits at
  symbol 3).
* The recovery tests measure the worked cases at one channel delay, which
  every port and seed share, so seeds do not vary them.
* Noise at a header position in lock passes the held metric's lock threshold
  of 14 with about 1.6 % per header kind, so a silent slot in lock starts a
  false data frame in about 3 % of cases. In ``tb_rules_silent_slots`` (small
  build, seed 7) one of 15 silent slots scored 14 and started a frame that
  fails its syndrome, against the rule that a missing header starts no frame.
* The rival grid follows one position at a time, so a rival header on noise
  that does not repeat can hold back the true one by a slot.
* The EVM reference point is the nominal amplitude, so a gain error of the
  front end shows up in the EVM.
