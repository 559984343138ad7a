Receive back end: frame synchronization and demapping
=====================================================

The back end of a receive port turns the symbol stream of the timing loop into
LLR frames for the decoder. ``cvt_fsync`` finds the frame headers, resolves the
phase ambiguity that the fourth-power loop leaves, stamps the arrival time and
keeps the EVM sums. ``cvt_demap`` scales the payload rail values by a running
noise estimate into 7-bit LLRs, undoes the whitening and writes them into the
decoder's LLR slot. Both units see at most one symbol every 60 cycles, so each
runs a short per-symbol sequence over a few shared registers and one multiplier.

Symbols arrive as 16-bit rail values (Q1.15). The nominal rail amplitude
``A_NOM`` is that of a noiseless symbol at the front end's output, 11,180 for
QPSK and OQPSK and 16,170 for BPSK, whose magnitude estimate in the AGC weighs
the I rail alone. Only the EVM reference point and the demapper's reset state
depend on it.

Frame synchronization
---------------------

``cvt_fsync`` holds the search, verify and lock state machine and the symbol
schedule. Its parts sit in modules of their own:

====================== ==================================================================
module                 function
====================== ==================================================================
``cvt_fsync_corr``     hard-decision header correlators, best and held metrics
``cvt_fsync_search``   candidates before lock and the barred slot phase
``cvt_fsync_derotate`` derotation at the held rotation and pairing, payload out
``cvt_fsync_level``    signal test of a header window against the waiting frame's payload
``cvt_fsync_split``    split-header check at a missing header
``cvt_fsync_close``    wait, close, discard and UNCONF of a data frame, its EVM sums
``cvt_fsync_fail``     decoder results and the failure count of a lock
``cvt_fsync_settle``   lock wait and restart of an unlocked port
``cvt_fsync_evm``      EVM error terms, tag and error history, 13-symbol window sums
``cvt_fsync_stamp``    extension of the header's tag to the arrival time
``cvt_fsync_drift``    TDRIFT of the stamp and of the frame
====================== ==================================================================

Header correlators
~~~~~~~~~~~~~~~~~~

The correlators work on hard decisions. The sign of each rail is shifted into a
13-symbol window, which is compared with the Barker code B and the idle header
A. A rail's correlation C is twice the number of agreements minus 13, so it
runs from -13 to 13 and its sign tells whether the rail is inverted. Each
header kind gets a metric from 0 to 26:

=========== ======================================================================
modulation  metric of one header kind at symbol n
=========== ======================================================================
BPSK        ``2 |C_I(n)|``
QPSK        ``|C_I(n)| + |C_Q(n)|``, and 0 unless both terms are at least 5
OQPSK       the better of the aligned pairing ``|C_I(n)| + |C_Q(n)|`` with equal
            signs and the shifted pairing ``|C_I(n)| + |C_Q(n-1)|`` with opposite
            signs, each only when both terms are at least 5
=========== ======================================================================

The floor of 5 per rail matters for OQPSK, where the symbol just before a
shifted header scores 13 on its Q rail plus a sidelobe on its I rail and would
otherwise pass the lock threshold one symbol early.

Each kind also gets a held metric, that of the one rotation and pairing that
the last header chose. It sums the two rail correlations with the signs that
this rotation expects (the Q term from ``C_Q(n-1)`` for the shifted pairing)
and is 0 unless both terms are at least 5. For BPSK it is twice the I term, or
0 when that is negative. The best metric is never below the held one.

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
rival          24       26       the best metric outside the lock window
                                 (see Failures and rival headers)
============== ======== ======== ============================================

The last header's kind is that of the last header taken in verify or lock.

The thresholds come from the rates of random matches. On random data a QPSK
metric of 20 passes 0.018 % of the time (0.025 false hits a slot) and 14 passes
1.6 %. BPSK correlates a single rail, and its random payload matches 12 of 13
symbols at 0.34 % of positions, about once a slot, and every false hit costs a
slot in verify. BPSK search therefore takes a perfect header (0.024 %, 0.07
false hits a slot), and a metric of 18 (11 of 13) passes 2.2 %. A shifted
header competes only with the neighbours of a true header, which the Barker
sidelobes keep at 1 of 13, so BPSK takes it at 18. The two-rail modulations
keep 20 there because the symbol before a shifted OQPSK header already scores
13 on one rail.

For BPSK the other header kind needs more. An idle header one symbol early
correlates at 4 with a data header over the 12 overlapping symbols, a payload
symbol of the right sign lifts it to 10, and two symbol errors in the right
places to 18, ahead of the true header. The other kind therefore needs the
search threshold one symbol off the slot and 18 at the nominal position, where
one error lifts a header one symbol late to 14. The kind that a stream nearly
always sends next is taken at 14 (three symbol errors). The study
``dv/unit/fsync/threshold_study.py`` counts every error pattern of the header
and its neighbours with independent decisions at ``p = Q(sqrt(2 R Eb/N0))``:

=============================== ====== =================== ==================
case (BPSK)                     Eb/N0  lost, 18 throughout lost, kind rule
=============================== ====== =================== ==================
data header after a data header 4 dB   9.5e-3              1.1e-3
data header after a data header 8 dB   9.4e-6              9.5e-8
closing idle after a data frame 4 dB   7.3e-3              7.3e-3
=============================== ====== =================== ==================

In a silent slot the header positions in lock see noise alone. At the lock
threshold a slot would hold a header about 3 % of the time for QPSK and 13 %
for BPSK, and a false data header starts a frame that fails its syndrome. While
the timing unit's ``present`` is low the held metric must therefore reach the
search threshold at all three positions, which noise passes at 0.018 % (QPSK)
and 0.024 % (BPSK). A position is not simply counted as missing then, because a
weak BPSK signal dips below the presence threshold now and then, and a perfect
header is still taken there. A BPSK position also counts as carrying a signal
when its 13-symbol EVM window is below ``SIGNAL_WINDOW_BPSK`` (see the
synchronization design, Signal presence).

Rotation and rail pairing
~~~~~~~~~~~~~~~~~~~~~~~~~

The signs of the chosen header's two correlations give the carrier rotation,
and ``cvt_fsync_derotate`` turns the payload back by it. With OQPSK at 90 or 270
degrees the transmitter's I rail arrives on the receiver's Q rail half a symbol
before the receiver's I rail, so the header ends one symbol earlier on the Q
rail, and we pair the I rail of symbol n with the Q rail of symbol n - 1. This
relies on the timing unit pairing each in-phase interpolant with the quadrature
interpolant half a symbol later.

======== ================= ====================== =====================================
rotation signs (C_I, C_Q)  payload I, Q           timestamp interpolant
======== ================= ====================== =====================================
0        (+, +)            ``I(n), Q(n)``         I of the first header symbol
90       (-, +)            ``Q, -I(n)``           Q of the symbol before it (OQPSK)
180      (-, -)            ``-I(n), -Q(n)``       I of the first header symbol
270      (+, -)            ``-Q, I(n)``           Q of the symbol before it (OQPSK)
======== ================= ====================== =====================================

``Q`` stands for ``Q(n - 1)`` with OQPSK and ``Q(n)`` otherwise. BPSK uses the
I sign alone and knows only 0 and 180 degrees. Negation maps -32768 to 32767.
For QPSK and BPSK the timestamp always comes from the I interpolant.

Every header resolves rotation and pairing again, but in lock the last choice is
held unless a header clearly shows another. A header whose held metric reaches
the lock (or shifted) threshold keeps the held choice. The best choice is taken
instead when its metric reaches the search threshold and is strictly above the
held metric. We hold the choice because a noisy OQPSK header can score 14 to 18
at the aligned pairing when two symbol errors lift a Q-rail sidelobe to 5, and
a frame derotated that way loses half its decisions. A 180 degree slip shows
the next header at 26 with a held metric of 0, so it costs at most one frame.
When the modulation changes in lock, a held BPSK rotation is 0 or 180 degrees,
and a held pairing is shifted only for OQPSK.

Search, verify and lock
~~~~~~~~~~~~~~~~~~~~~~~

The interface specification (Receive) gives the rules of search, verify and
lock, the lock wait and the returns to search. We count positions from the
last symbol of a slot's header, so positions 1 to 128 (256 for BPSK) are the
payload. In search every symbol is tested at the search threshold, and a header
of either kind outside a barred slot phase becomes a candidate in
``cvt_fsync_search``. Up to four candidates are verified side by side, so a
false hit in random payload cannot hide a true header behind it for a slot.
Candidates and the barred phase are kept as phases within the slot, from a
counter that wraps every slot. In lock the first of the three positions that
holds a header becomes the new slot start, so a sample skip or stuff is
followed.

``cvt_fsync_settle`` keeps the lock wait and pulses ``restart_request`` for a
port that has not locked three slots after it. A port whose loops hold the
frequency of a signal that has gone may see every header of a new one below
the search threshold, and it cannot lose a lock it never had. ``cvt_rx_port``
ORs the request, a loss of lock and the AGC's signal step into the
``restart`` of ``cvt_cfc``. The loops can settle where frames keep failing while
headers are still found, for example with the rotation alternating between 0
and 180 degrees from one header to the next, and only a restart gets them out.

Only data headers in lock give ``frame_start`` and ``ev_frame``, and only their
payload leaves on ``sym_valid``. ``frame_boundary`` pulses at the last payload
position of every slot in lock, where the receive wrapper may take a new mode.

Closing a frame
~~~~~~~~~~~~~~~

``cvt_fsync_close`` keeps a data frame open past its last payload symbol until
a header decides it, as the table of the interface specification (Receive)
lays out. We wait because the complement of a codeword is a codeword (every
row has 16 ones), so a carrier slip of 180 degrees between a header and the
start of its payload would be decoded with SYN_OK. Only the next header shows
it, turned by half a turn. A slip in mid-payload leaves a word that fails, so
the discard costs nothing that was not already lost. A quarter turn cannot
leave a codeword, and a drifting carrier turns successive headers a quarter at
a time over frames that mostly decode, so only the half turn discards.

``cvt_fsync_level`` gives the signal test (``signal_ok``). It takes the derotated
rails with seven bits dropped and keeps six running sums, one per header kind
at the early, nominal and late position, each adding every symbol of its window
with the sign of its header symbol. The payload sum of the waiting frame covers
256 rail values in every mode, so the floor (``RATIO_16THS`` = 10, 9 for BPSK)
is a constant multiple of it, rounded up and registered each cycle. The
module is pipelined at one adder a stage. The rail sum and the window flags
are registered at the advance, the six sums step a cycle later, and the prefix
maximum of the split test a cycle after that. The pass results are ready three
cycles after the advance and the split result four, well before the decision
six cycles after it. This needs symbols at least seven cycles apart, and the
checker asserts twelve. The ratios come from
``dv/unit/fsync/level_study.py``, which runs the model's AGC and matched filter
on a header and on a cut. The AGC raises the noise after a cut, and noise that
passes the lock threshold agrees with the header in most signs. It correlates
at a mean of 0.34 (QPSK) and 0.30 (BPSK) of the payload's level at 4 dB,
against 0.99 for a header. The rates that the interface specification lists
come from ``--trials 30000 --modulations QPSK`` and ``--trials 12000
--modulations BPSK``, both with ``--seed 5``. At 4 dB a ratio of 9/16 would fail 7e-7 of QPSK
headers and pass 6.7e-5 of noise, and for BPSK 1/2 would fail 1.7e-4 of headers
and pass 5.3e-3 of noise. A header at the held rotation passes on its whole sum
alone, because taking the split score there too would raise the pass rate of
noise after a cut by 1.7 times.

A missing header leaves the held rotation and pairing alone, so the next header
is compared with the waiting frame's own. A slip inside that next header makes
it score low at both rotations and go missing, and the header after it shows a
half turn, which would discard a good frame. ``cvt_fsync_split`` therefore
reads every missing header at the nominal position as a possible split. It
takes the 13 sign pairs at the held rotation and pairing and scans them two
symbols a cycle for the best split point, scoring agreements with the header
before it and with the complement from it on. The scan ends eight cycles after
the nominal decision, at least 12 cycles before the late one. A score of 24
of 26 (26 for BPSK, whose one rail counts twice) with the level module's
``split_pass`` sets ``split_seen_reg``. Noise alone reports a split at about
1.1e-4 of positions for QPSK and OQPSK and 2.8e-3 for BPSK, and a split alone
never closes a frame.

The unconfirmed rate within a stream follows from the lock threshold. With
ideal synchronization each rail decision is wrong with ``p = Q(sqrt(2 R
Eb/N0))`` (R = 175/256), and the held metric at the nominal position passes 14
when each rail has at most 4 of 13 errors and both together at most 6. A
two-rail header is then missed with 7.7e-5 at 4 dB and 3.2e-11 at 8 dB, and a
BPSK header of the last header's kind with 1.0e-3 and 9.5e-8 (from the
threshold study). Two misses in a row come at the square of these.

``frame_unconf`` and ``frame_drift`` are held from one close to the next, at least
a slot, like the EVM sums. ``cvt_rx_port`` passes them to the decoder as
``llr_unconf`` and ``llr_drift`` beside the demapper, and the decoder stores them
at ``llr_done``, a few cycles after ``frame_end``. ``ev_loss`` and ``ev_discard``
never pulse in the same cycle, because a discard keeps the lock. When a discard
is the fourth failure, the loss follows at the next symbol.

``frame_end`` (or ``frame_abort``) comes the cycle after the decision, and
``frame_start`` of a data header at that position three cycles later, after the
demapper has closed the old frame. A data header without ``signal_ok`` closes
the waiting frame before its own starts, so each port's frames still fit in two
LLR slots. A return to search after three misses comes after the waiting frame
was closed at the second, and one after four failures discards the frame that
is open or waiting, so no frame is left open.

Failures and rival headers
~~~~~~~~~~~~~~~~~~~~~~~~~~

``cvt_fsync_fail`` applies the failure rule of the interface specification
(Receive). ``result_queued`` pulses when a frame of the port becomes a decoder
job, and ``result_valid`` with ``result_ok`` when its decoding ends. A half-turn
discard adds a failure because a carrier that keeps turning would otherwise
never end the lock. A missing header with ``signal_present`` high at the late
position's decision adds one because, after a carrier step that the phase loop
cannot follow, headers are found in some slots and missing in others, and
counting only the failed frames doubled the time to the fourth failure. Results
lag reception by up to a few frames, so the unit keeps the number of frames
queued and not yet reported (``pending_reg``, reset by ``rst`` only, because the
decoder also finishes the frames of a disabled port), copies it into
``stale_reg`` on entering lock and skips that many results. It holds at most 7.

After four failures in a lock that decoded nothing, the lock's slot phase is
barred for four slots, which keeps a false header (a beacon that carries the
Barker code in its payload) from becoming a candidate again while the true one
is verified. Four slots is short enough that a true header that failed at a
poor SNR is found again soon.

A false idle header in a repeated payload is found in every slot and starts no
frame, so only the rival grid ends such a lock. The first rival header sets
``rival_phase_reg``, and the fourth in a row trips. The threshold and the count
come from the idle stream, whose lock must hold. Every idle frame carries the
whitened all-zero payload, so its false positions repeat from slot to slot.
Off its own header it scores at most 18 as a data header and 16 as an idle
header for QPSK and OQPSK, and 18 for both kinds at many positions for BPSK.
Noise must then flip three of the four wrong rail values of a QPSK position, or
both wrong values of a BPSK position, in each of four slots. Summed over every
position, kind, rotation and pairing with independent decisions, a true idle
stream trips with the probability per slot below:

=========== ============= ======================= ==========================
modulation  Eb/N0 (dB)    true header passes      false trip per idle slot
=========== ============= ======================= ==========================
QPSK        4             0.80                    1.5e-17
OQPSK       4             0.80                    3.1e-17
BPSK        4             0.66                    4.4e-12
BPSK        10            0.9986                  3.3e-31
=========== ============= ======================= ==========================

Two slots instead of four would trip a BPSK idle stream at 8.7e-6 a slot at
4 dB, about once every three seconds at F = 1, and a BPSK threshold of 24 would
pass a position at 18 with a single flip. Three missing headers already end a
lock at 4.6e-13 a slot for QPSK and 3.9e-7 for BPSK at 4 dB.

Recovery
~~~~~~~~

The specification bounds recovery at 12 slots. The longest case is a lock on a
repeated false header. Counted from the first slot after that lock, whose first
symbol is x symbols after the true header, the first good packet leaves at

::

    8.72 slots + (4 x + D1 + W + D2) / 564

The fixed part is four false frames (4 slots), the 512-symbol wait after the
loss, which holds the three acquisition blocks and the overlapping settling
count (2,048 samples, 3.63 slots), and the close of the first true frame (one
slot and 13 symbols). D1 is the decoder's lag on the fourth false frame, W the
time from the end of the wait to the next true header and D2 the lag on the
first true frame, in samples. A job of 16 iterations takes 1,684 cycles (about
112 samples) on the large build, so D1 is at most four jobs and D2 at most
three and a short one. With every term at its maximum (x = 87, the last place
the pattern fits in the information bits, and W a whole slot) the sum is 11.84
slots. The other cases end sooner. A lock where the new signal has no header
ends after three misses and gives the first good packet in slot 8. A carrier
step that the phase loop cannot follow adds a failure every slot and also ends
in slot 8, with the lock's phase left open. An unlocked port with loops on an
earlier signal restarts in slot 3 and decodes in slot 9. A false idle lock
trips in slot 3 and decodes within 8.9 slots (6.9 for BPSK).

The recovery tests (``tb_rec_*``) enable the receive half 512 symbols before a
point 30 symbols after a true header, so that the false header is the first the
port can lock to. Each checks that its case took place, a loss in RX_LOSS and
on STATUS a lock, a return to search and a second lock whose slot phases differ
by the false header's offset (4x samples, within two symbols).

Arrival time
~~~~~~~~~~~~

The timestamp is the tag and fraction of the interpolant that carries the
transmitter's I rail of the first header symbol, read from a 16-entry history
of the symbols' tags (a ``cvt_ram_1r1w``). ``cvt_fsync_stamp`` extends the
32-bit tag against the time base, registered with the strobe count one cycle
before, in the cycle of the history read:

::

    high = time_now[63:32] - (tag > time_now[31:0])
    frame_stamp = {high, tag, fraction}              count 79:16, fraction 15:0

so the count is the latest at or before ``time_now`` whose low word is the tag.
For ``frame_tset`` the unit counts strobes (changes of ``time_now[0]``) since the
last ``time_set_event`` and flags the frame when the age ``time_now[31:0] - tag``
is larger than that count. The rule is exact for a forward set, and a backward
set can go unflagged, as the interface specification (Decoded packet) allows.

``cvt_fsync_drift`` forms TDRIFT by the conditions of the interface
specification (Decoded packet). The header's share is taken one step after its
decision, and the loop's conditions are then kept at every symbol of the open
frame, because the loop can be pulled back after the header, for instance when
a BPSK lock meets strobes that a frame of another mode moved during a gap. A
quarter turn without a swap of the timing takes the rail half a symbol from the
loop's lock point, as a phase loop part way through a slip can. Settling lost
to a silence does not count against the payload, because the loops coast on
held rates. When the settling has not returned 72 symbols after
``signal_present`` rose, though, the loop has pulled its strobes in with the
count cleared, and that counts as a fall with the signal present. A header
stamped after such a silence and before the loops settle again is flagged at
once. The strobes can coast a tenth of a symbol off during a silence of two
slots, and a header that comes a few symbols after the signal returns is
stamped before the loop can pull them back (an OQPSK frame at 8 dB was stamped
0.103 of a symbol off that way in ``tb_rec_slip_cut``).

EVM and the symbol schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cvt_fsync_evm`` enters the EVM error terms of each symbol into running sums
over the last 13 symbols, which cover the header when it is recognized. A data
header starts the frame's sums with these window sums (the Q window of the
symbol before for the shifted pairing), and each payload symbol adds its two
terms. ``cvt_fsync_close`` copies the sums at the close, because a data header
at the same position starts the next frame's sums.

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

Everything below is integer arithmetic, and the demapper is bit-exact to it.
``>>>`` is an arithmetic right shift (floor division by a power of two), and
``clamp(x, lo, hi)`` limits x to the range given.

The demapper receives the payload of data frames only, already derotated. A
BPSK symbol m gives its I rail for coded bit m, and a QPSK or OQPSK symbol gives
I for bit 2m and then Q for bit 2m + 1. Each rail value y (16 bits, signed) is
first turned into an LLR with the frame's scale and then fed to the noise
estimator.

Noise estimator
~~~~~~~~~~~~~~~

The estimator keeps the mean magnitude (the symbol amplitude) and the mean
squared deviation of the magnitude from it (the noise variance per rail), both
with a forgetting factor of ``1 - 2^-8``, a time constant of about one frame.

================ ======== =========================================== ================
register         bits     meaning                                      reset value
================ ======== =========================================== ================
``amp_reg``      24, u    mean magnitude, 8 fractional bits            ``11180 * 2^8`` = 2,862,080
``var_reg``      30, u    mean squared deviation, integer LSB^2        ``5590^2`` = 31,248,100
================ ======== =========================================== ================

The reset values stand for a QPSK symbol of amplitude 11,180 with a per-rail
SNR of 4 (6 dB), whatever the modulation. For each rail value y:

::

    m        = min(|y|, 32767)                          15 bits, unsigned
    e        = m - (amp_reg >> 8)                       17 bits, signed
    d        = clamp(e >>> 4, -2048, 2047)              12 bits, signed
    amp_next = amp_reg + (((m << 8) - amp_reg) >>> 8)
    var_next = var_reg + ((((d * d) << 8) - var_reg) >>> 8)

Both registers update together, so the Q deviation of a symbol uses the mean
already updated by its I value. ``amp_reg`` stays below 2^23 and ``var_reg``
below 2^30, and ``d * d`` (at most 2^22) goes through the 12 by 16 multiplier.
We square the deviation of the magnitude rather than the distance to a decided
point, so the estimate does not depend on the constellation. It reads slightly
low at low SNR because ``|y|`` folds, which the scaled min-sum decoder does not
mind. The payload of an aborted frame updates the estimator, and reset and a
cleared receive enable return it to the reset values.

LLR scale
~~~~~~~~~

The LLR of a rail value for bit 0 against bit 1 is ``2 A y / s^2``, and the
(5,1) code is twice that. The demapper computes one scale per frame at
``frame_start`` from the estimator state at that moment, so the LLRs of frame
n depend on the payloads of earlier frames, never on its own. The reciprocal
comes from normalization and a 64-entry table:

::

    v    = max(var_reg, 1)
    p    = position of the leading one of v             0..29
    j    = the 6 bits of v below the leading one        (v << (6 - p) when p < 6)
    T[j] = floor((2^19 + (129 + 2j)) / (2 * (129 + 2j)))  = round(2^18 / (129 + 2j))

so that ``1 / v`` is about ``T[j] / 2^(11 + p)``. T runs from 2,032 down to
1,028, and the interval midpoints keep the reciprocal within 0.8 %. The table is
``cvt_demap_recip``, generated by ``dv/model/gen_demap_recip.py``. The amplitude
is multiplied in and the product normalized:

::

    a16 = amp_reg >> 8                                  15 bits
    P   = T[j] * a16                                    below 2^26
    q   = max(position of the leading one of P, 10)
    S   = P >> (q - 10)                                 0..2047
    k   = clamp(19 + p - q, 0, 31)
    x    = y * S                                        28 bits, signed
    r    = x                                 when k = 0
    r    = (x + 2^(k-1)) >>> k               when k > 0 (round half up)
    code = clamp(r, -63, 63)

which is ``4 a16 y / v`` within the table error. The clamp of k changes no
result. A shift below 0 occurs only with ``S >= 1024``, where every nonzero y
saturates, and a shift of 31 already gives 0. For example, ``amp_reg = 8192 *
2^8`` and ``var_reg = 4096^2`` give ``p = 24``, ``j = 0``, ``T = 2032``,
``q = 23``, ``S = 2032`` and ``k = 20``, and a rail value of 8192 gives the code
16, exactly ``4 A^2 / s^2``. The reset state gives ``T = 1097``, ``S = 1497``,
``k = 20`` and the code 16 for 11,180.

The LLR for coded bit n is ``-code`` when the whitening bit ``w[n]`` is 1 and
``code`` otherwise, from a PN9 register stepped once per LLR and restarted at
each data header. LLRs are written in index order, 0 to 255, at most one per
cycle, and a two-rail symbol writes its I and Q LLRs in consecutive cycles.

EVM sums
--------

The EVM sums follow Section VI-C of "Low-Power SDR Design on an FPGA for
Intersatellite Communications". They are the sum over the frame of the squared
distance from each received symbol to the nearest constellation point at
``A_NOM``, and the sum of the squared ideal points. Software divides the two
and takes the square root. They run over every symbol of the frame, the 13
header symbols and the payload, on the rail values that the demapper sees,
with the OQPSK pairing of the frame. The nearest-point error does not depend on
the sign of a rail, so the terms can be formed before the rotation is known.
Each rail gives, in units of 2^8 LSB^2:

::

    m   = min(|y|, 32767)
    d   = clamp((m - A_NOM) >>> 4, -2048, 2047)        I rail, and Q rail of QPSK, OQPSK
    d   = m >>> 4                                       Q rail of BPSK (ideal value 0)
    err = d * d                                         at most 2^22
    ref = (A_NOM >> 4)^2                                I rail, and Q rail of QPSK, OQPSK
    ref = 0                                             Q rail of BPSK

``frame_evm_err`` and ``frame_evm_ref`` are the 32-bit sums of err and ref over
both rails of every symbol. At most 538 values of at most 2^22 are summed, so
they never overflow. ``frame_evm_ref`` is a constant of the modulation,
282 x 698^2 = 137,391,528 for QPSK and OQPSK and 269 x 1010^2 = 274,406,900 for
BPSK. The reference point is the nominal amplitude, so a gain error of the
front end shows in the EVM.

Interfaces
----------

All signals below are one-cycle pulses with their data in the same cycle,
unless they are marked as levels.

================== ===== ======================================================
signal             width meaning
================== ===== ======================================================
result_queued      1     input: a frame of the port became a decoder job
result_valid       1     input: the decoder finished a frame of the port
result_ok          1     input: that frame has zero syndrome
loops_restart      1     input: the loops restart, wait for settled loops again
acquire_start      1     input: the coarse loop's first acquisition block
loops_settled      1     input level: the timing unit reports settled
signal_present     1     input level: the presence measure reads a signal
timing_steady      1     input level: OQPSK rails steady over 16 symbols
restart_request    1     three slots past the wait without lock
sym_valid          1     one payload symbol of a data frame in lock
sym_i, sym_q       16    the symbol in the transmitter's frame
sym_index          8     payload symbol index, 0 to 127 (255 for BPSK)
frame_start        1     data header in lock, 57 cycles or more before its
                         first payload symbol
frame_stamp        80    arrival time, count in 79:16 and fraction in 15:0
frame_tset         1     a time set fell between the header's tag and its
                         extension
frame_drift        1     TDRIFT, valid with ``frame_end``
frame_end          1     the waiting frame is closed
frame_evm_err/ref  32    EVM sums of the frame, valid with ``frame_end``
frame_unconf       1     the frame was closed unconfirmed, held to the next
                         close
frame_abort        1     the open or waiting data frame is abandoned
frame_boundary     1     last payload position of a slot in lock
lock_state         2     search 0, verify 1, locked 2
ev_frame, ev_loss  1     data header in lock, any return from lock to search
ev_discard         1     the waiting frame is discarded at a half turn
================== ===== ======================================================

``cvt_demap`` writes the decoder's slot. ``llr_start`` follows ``frame_start``
by one cycle and carries the stamp, the time-set flag and the modulation,
MAX_ITER and ET in force at the header. ``llr_valid`` writes one LLR
(``llr_index``, ``llr_value``) per cycle at most. The I LLR of a symbol leaves six
cycles after ``sym_valid`` and the Q LLR one cycle later. ``llr_done`` follows
the 256th LLR once ``frame_end`` has been seen, and carries the EVM sums.
``llr_abort`` marks the open frame abandoned, on ``frame_abort`` and in the first
cycle in which the receive enable is low, because the enable holds both units
in reset from the next cycle. A frame still waiting for its decision is then
abandoned too, since the demapper has no cycle left to finish it and it has not
passed the half-turn check.

Verification
------------

The bound checkers (``cvt_fsync_checker``, ``cvt_demap_checker``, and one for
each of ``cvt_fsync_search``, ``cvt_fsync_derotate``, ``cvt_fsync_close`` and
``cvt_fsync_drift``) assert the frame bracket, the payload and LLR order, the
input spacing, the lock state of every output, no lock before the loops report
settled, one result for every queued frame and known control outputs. They also assert that ``frame_unconf``
is set at exactly the closes made at a position without a header with
``signal_ok`` and changes only at a close or an abort, that ``ev_loss`` and
``ev_discard`` never pulse together, that ``pending_reg`` stays within 7, and
that a rival trip comes at least three slots after the last data header or
entry into lock.

``tb_demap`` (test ``demap_random``) drives 60 random frames of all three
modulations with random amplitudes and noise, full-scale, silent and tiny
frames, frames that saturate the LLRs, a noiseless run that drives the scale
shift to 0, aborts and enable drops. A script runs the same inputs through the
bit-exact model of Demapper arithmetic and compares every LLR and the
estimator state at each header.

``tb_fsync`` builds a stream of about 48 slots from the frame format with noise,
one carrier rotation, the OQPSK pairing and a tag and fraction for every
interpolant. It holds idle runs, a header stamped just before the low word of
the time base wraps, two missing headers, a dropped and a repeated symbol, a
180 degree slip in mid-frame, a forward time set during a header, three
missing headers and a receive disable in mid-frame. It checks every payload
symbol, every stamp, the time-set flag, the EVM sums, that every data frame
after acquisition arrives exactly once and no idle frame starts one, that only
the slipped frame is discarded, and that the losses plus the discards equal the
cycles in which ``ev_loss`` or ``ev_discard`` pulses. Its decoder stand-in
reports each frame after a fixed delay and fails frames taken at a false
header, and with ``fail_runs`` it fails true frames in runs with one good frame
between. A demapper is attached to the outputs. The variants are:

======================== ==========================================================
test                     stream
======================== ==========================================================
fsync_<mod>_r<rotation>  QPSK and OQPSK at each starting rotation, BPSK at 0 and 180
fsync_*_noisy            noise at half the amplitude (2.3 % rail errors)
fsync_beacon_*           the Barker code in a repeated payload, found first, the
                         ``_quick`` variants fail after 100 symbols, so the wait
                         ends between a false and a true header
fsync_beacon_idle_*      the idle header in the payload, one loss, no false frame,
                         a true frame within eight slots of the lock
fsync_idle_run_*         30 idle frames, clean and with 2.3 % rail errors, the
                         lock holding
fsync_fail_runs_*        true frames fail in runs of three, 2.4 slots late, the
                         lock holding
fsync_qpsk_spin          half a turn in every frame, four discards end the lock
fsync_oqpsk_weak_header  held metric 16 against 18 at the aligned pairing
fsync_beacon_qpsk_lag    results 5.4 slots late are skipped in the next lock
fsync_slip_miss_*        a half turn at a frame's first payload symbol with one,
fsync_slip_miss3_qpsk    two or three missing headers after it
fsync_split_*            a half turn inside the next header, closed confirmed
fsync_noise_*            a noise header (a third or three quarters of the level,
                         errors placed or random, or split) after a slipped frame
fsync_shift_*            headers one symbol early and late close confirmed
fsync_bpsk_early_idle    an idle header one symbol early scoring 18
fsync_bpsk_three_errors  a header with three errors, taken, failing the signal test
fsync_drift_*            TDRIFT at an unsteady header, a loop off its level, an
                         OQPSK quarter turn
fsync_early_settle_qpsk  the lock waits 512 symbols however early the loops settle
fsync_dark_restart_*     no header passes for 14 frames, exactly two restarts
                         512 + 423 symbols apart, then lock
fsync_silence_71 .. 73   settling back 71, 72 or 73 symbols after a silence, only
                         73 flags TDRIFT
fsync_silence_header_*   a silence ending shortly before a header, settling back
                         after it (late, limit) or before it (early); only the
                         frame opened by a header before the settling is flagged
======================== ==========================================================

Limitations
-----------

* The correlators use hard decisions, and the thresholds were set by counting
  errors, not with the floating-point model at the acquisition target.
* A time set that moves the time base backward by less than a tag's age can
  leave ``frame_tset`` clear.
* A frame slipped by 180 degrees just after its header and followed by two or
  more missing headers, the last frame of a cut stream included, is delivered
  with the complement of its payload and SYN_OK, flagged UNCONF. So is one
  whose next header on noise passes the lock threshold and the signal test, at
  the rates of the interface specification. Closing this needs evidence from
  inside the frame, such as a detector on the phase loop's excess phase, which
  would also need the phase of the loop's input, because the fourth-power loop
  does not follow a 180 degree step.
* A BPSK header split by a half turn at symbols 4 to 9 can be taken one symbol
  early or late at the lock threshold and start a false frame.
* Noise at a header position in lock while the presence measure still reads a
  signal passes the lock threshold with about 1.6 % per header kind, so a slot
  in a short gap can start a false data frame that fails its syndrome.
* The rival grid follows one position at a time, so a rival header on noise
  that does not repeat can hold back the true one by a slot.
* A port whose loops never settle, far below the specified Eb/N0, still
  restarts three slots after the wait.
