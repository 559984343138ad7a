Carrier and symbol synchronization
==================================

Three units sit between the front end and frame synchronization. ``cvt_cfc``
estimates the carrier frequency over blocks of 512 samples and removes it with
a numerically controlled oscillator (NCO). ``cvt_ffc`` is a fourth-power
phase-locked loop that removes the residual frequency and the carrier phase.
``cvt_tim`` recovers symbol timing with the zero-crossing detector and hands one
symbol per symbol period to ``cvt_fsync``. All three work on the four-sample
stream that the matched filter delivers and never stall. The algorithms follow
"Low-Power SDR Design on an FPGA for Intersatellite Communications" (IEEE Trans.
VLSI Systems, 2018), Sections III-B, III-C and V. The phase loop closes ahead of
the timing loop because the zero-crossing detector is decision directed and its
S-curve depends on the carrier phase.

Conventions
-----------

Samples are 16-bit two's complement numbers, which we read as Q1.15 (full scale
1.0). The front end's AGC holds the mean of ``|L| + 0.3125 |S|`` at half of its
own full scale ahead of the matched filter. A noise-free QPSK symbol then
reaches +-11,180 on each rail (0.34), and noise lowers it, to about 9,500 at
Eb/N0 8 dB and 8,800 at 6 dB. BPSK reaches +-16,170 on the in-phase rail. All
Eb/N0 figures in this document are per information bit (code rate 175/256,
header not counted), as in the requirements. Every sample carries a 32-bit tag, the time of the sample at the
ADC pins in converter samples. ``cvt_cfc`` and ``cvt_ffc`` work sample by sample,
so each output keeps the tag of its input sample. ``cvt_tim`` gives each
interpolant its own time, as tag plus a 16-bit fraction.

The rate factor F (``cfg`` LOG2F) sets the spacing of input samples, F converter
samples, and at least 15F clock cycles. The modulation (``cfg`` MOD) selects the
second power for BPSK and the fourth power for QPSK and OQPSK.

Phases and frequencies are fractions of a cycle. A 32-bit phase register holds
units of 2^-32 cycle, and a frequency word holds 2^-32 cycle per input sample.
Sine and cosine come from a 256-entry quarter-wave table of 12-bit values,
``round(2047 sin(2 pi (n + 0.5) / 1024))``, addressed by the top ten bits of the
phase. The table is generated (see ``dv/model/gen_cfc_sine.py``).

Loop gain codes hold a shift s in bits 15:11 and a mantissa m in bits 10:0 and
stand for ``g = m 2^-(10+s)``. The gain of each loop is defined below on the
normalized quantities, so a gain keeps its meaning whatever the internal
scaling.

The derotators of both units compute, with c and s the table values of the
current phase theta,

::

  y_i = sat16((c x_i + s x_q) >>> 11)
  y_q = sat16((c x_q - s x_i) >>> 11)

that is ``y = x exp(-j 2 pi theta)`` with a gain of 2047/2048. ``>>>`` is an
arithmetic shift that truncates, and ``sat16`` saturates to 16 bits.

Coarse frequency, cvt_cfc
-------------------------

Power and lag correlation
~~~~~~~~~~~~~~~~~~~~~~~~~

The derotated sample y (Q1.15) is raised to the power P (4, or 2 for BPSK):

::

  u = y^2                 Q2.14, saturated
  z = u^2   (P = 4)       Q3.13, saturated
  z = u / 2 (P = 2)       Q3.13

Only 12 bits of the left operand of each product are kept (the top 12 bits of
the 16-bit value), because products use the 12-by-16 multiplier.

The improved Luise estimator correlates z with itself at the symbol-spaced lags
4m, m = 1..M, with M = 10. All weights 1/(512 - 4m) are replaced by 1/512, and
since every lag then has the same weight, the sum over lags folds into one
running sum

::

  S(k) = sum_{m=1..M} z(k - 4m)  =  S(k - 4) + z(k - 4) - z(k - 4(M+1))

and one complex product per sample,

::

  R = sum_{k in block} z(k) conj(S(k))

over blocks of exactly 512 samples. The lags reach back into the previous block,
so every lag has exactly 512 terms and the 1/512 weight is exact. In hardware
the product uses ``z >>> 4`` (12 bits) and ``S >>> 4`` (16 bits), and the
accumulators take the 28-bit products shifted right by 3 into 32-bit saturating
sums. ``S`` starts at zero after reset, and z values older than reset count as
zero.

Estimate and frequency-locked loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the end of a block a CORDIC in vectoring mode finds ``A = arg(R)`` as a 16-bit
fraction of a cycle (14 iterations after R is scaled down to 15 bits). For a
residual frequency nu (cycles per input sample) the angle is

::

  A = P * 4 nu * (M + 1) / 2        (cycles)

so the estimate is ``nu_hat = A / (2 P (M + 1))``, and the range of the estimator is
``|nu| < 1 / (4 P (M + 1))`` per input sample, which is +-1/(4(M+1)) = +-2.27 % of
the symbol rate for QPSK and OQPSK and +-4.55 % for BPSK. The NCO frequency word
W follows a frequency-locked loop

::

  W <- W + g_k nu_hat             (at the end of the k-th block, k = 0, 1, 2)
  g_k = 2 g_cfc / (k + 1)
  theta(n+1) = theta(n) + W        (at every input sample)

W saturates at +-2^28 (1/16 cycle per sample). Acquisition takes the first
three applied blocks after reset, a restart or a return to acquisition. With
the default CFC gain ``g_cfc`` = 0.5 the blocks are applied with 1, 1/2 and
1/3, so W ends at the mean of the three estimates and keeps nothing of the
word it started from. A larger or smaller code scales the whole gear. In
hardware ``W`` grows by ``((m (A*R_k >>> 11)) <<< (P==2) <<< (k==0)) >>> s``,
where R_k is 1489, 1489 and 993 in units of 2^-14 for 1/(M+1) = 1/11
(0.03 % low) and two thirds of it, and the first block's factor of two is a
left shift because the default code has no right shift to give up.

While no block of an acquisition has been applied, the end of the ``hold``
(a signal appearing at the matched filter, see Signal presence) starts a new
block. The first block then holds signal from its first sample, where a block
that the signal fills only in part carries fewer of its samples. This does
not make the first block safe, though. In traces of ``tb_fer_short`` at
4.15 dB, with no offset on the channel, the first block read 2.1 % of the
symbol rate when the signal filled it in part and 2.3 % when it was started
at the signal, and we have not found the cause (see Known limits).

After the third block the word is held. From then on it moves only by
transfers from the phase loop (see Hand-over from the phase loop), and the
block estimates only watch for an offset that runs away (see Leaving and
restarting acquisition). Every block update is a frequency step for the phase
loop, and the estimator is noisy at the Eb/N0 where the code works. Its spread
is about 0.26 % of the symbol rate for QPSK at 6 dB and about twice that at
3.5 dB. An earlier revision went on tracking with a quarter of the gain and
each estimate limited to 1/4 % of the symbol rate, and at 4 dB nearly every
estimate reached the limit, so W walked by 0.031 % of the symbol rate at every
block and each step shook the phase loop. The phase loop's integrator measures
the same residual frequency far more quietly, because it works on every
sample, so it carries the residual that acquisition leaves and any Doppler
that follows. Its acquisition gear (4,096 samples from the end of the coarse
acquisition) pulls that residual in.

The top-level FER run at 4.15 dB (``make sim BUILD=small TEST=fer EBN0=4.15
FRAMES=750``, OQPSK, ``SEED=7``) gave these frame errors after the first good
frame, summed over its three links of 250 frames (745 frames counted), which
see the same channel in every row:

============================================================ ==============
design                                                       frame errors
============================================================ ==============
tracking at a quarter of the gain, phase loop at 1 %         45
the same, phase loop at 0.5 %                                156
held after acquisition, phase loop at 0.5 %, no transfers    14
eight more blocks at a quarter of the gain, then held,       20
phase loop at 0.5 %, transfers
held after acquisition, phase loop at 0.5 %, transfers       15
============================================================ ==============

The narrower phase loop alone makes things worse, because every block step
then takes it longer to follow. Holding the word is what allows the narrower
loop (see Fine frequency and phase). Most of the remaining errors fall in the
first 25 frames after the first good frame of a link, while the phase loop
is still in its acquisition gear or pulling in, and in short bursts of two or
three frames.

Carrier line test
~~~~~~~~~~~~~~~~~

A block is applied only if its correlation holds a carrier line. Noise alone
gives a block sum R of random angle, and at full gain a few such blocks can
leave W anywhere within +-2 % of the symbol rate, far outside what the phase
loop can pull in. The AGC holds the input power constant, so the size of R
tells a signal from noise without a power sum. We test

::

  max(|R_i|, |R_q|) + 0.3125 min(|R_i|, |R_q|)  >=  T

with T = 6,144 for the fourth power and 65,536 for the square, in the units of
the hardware sums (a 32-bit sum of ``(z >>> 4)(S >>> 4) >>> 3``). The test runs
in four register stages while the CORDIC works, one add per stage. A block
that fails it changes neither W nor the block count. The study
``dv/unit/cfc/gate_study.py`` (floating point, the model's AGC and matched
filter, 1,000 blocks of noise and 250 of signal per case, seed 1) gave these
pass rates:

===================== ========== ========== ==========
input                 QPSK       OQPSK      BPSK
===================== ========== ========== ==========
noise alone           0.002      0          0
6 dB, no offset       0.996      0.968      1
6 dB, 1 % offset      1          0.956      1
3.5 dB, no offset     0.857      0.777      1
3.5 dB, 1 % offset    0.769      0.665      1
===================== ========== ========== ==========

The square's threshold was first 32,768. At F = 2 the halfband decimator
colours the noise ahead of the matched filter, and in ``tb_loopback_bpsk_f2``
the first blocks after the signal appeared then passed with estimates of up to
4.5 % of the symbol rate, which left W aliased. A BPSK line at 3 dB still
gives sums above 58,000 in the study, so the threshold of 65,536 costs little.
The table was run with 65,536 for the square and covers F = 1 only. The
fourth-power sum of noise alone has long tails, so T is a compromise. A
signal block that fails the test only delays acquisition by one block, while a
noise block that passes can cost the whole acquisition.

Leaving and restarting acquisition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The held word returns to acquisition when eight applied blocks
in a row have been limited with the same sign. In the held gear the block
estimates see only what the phase loop has not yet handed over, which stays
below 0.05 % of the symbol rate while the phase loop tracks, so a run of
limited estimates means that the offset has moved away faster than the phase
loop follows, without a loss of lock (which would restart acquisition
anyway). It takes eight blocks to notice and three to acquire. The count of
eight keeps the rule quiet on a steady signal. With the open-loop spread of
the ``cfc_offset`` test (OQPSK, 0.25 %) an estimate is limited with a
probability of about 0.16 per sign at 6 dB, and eight in a row come about
once in 1e6 blocks. At 3.5 dB (spread about 0.7 % in the floating-point
study) the probability is 0.36 and the rule fires about once in 1,800 blocks,
where six in a row would fire once in 230.

``restart`` starts acquisition again at once. ``cvt_rx_port`` drives it with
the AGC's ``signal_step`` (see filters.rst), which fires on a rise in input
power of about 20 dB, and with a loss of lock of the frame synchronizer:

========== ==================================================================
unit       effect of ``restart``
========== ==================================================================
cvt_cfc    W and the block count are cleared, the block in progress and any
           update it has started are dropped, and the lag correlator starts
           a new block with its history cleared, as after reset. The NCO
           phase is kept.
========== ==================================================================

W is cleared because a restart means a new signal, whose offset need not be
near the old one, and acquisition from zero covers +-2.27 % as after reset.

Out of lock, ``cvt_rx_port`` also restarts the loops on three more events: a
restart request of the frame synchronizer (three slots without lock after its
wait), a new MOD or LOG2F taken at once, and a signal that appears after at
least 16 symbols without one while the coarse word is held. The last covers a
new signal at the same power as one that went before the port locked, which
gives no signal step. In ``tb_rec_unlocked_far`` the held word of a signal at
+2 % otherwise met a new one at -1 %, and the port locked on it with a
residual of 3 % and lost the lock again four failed frames later.

The ``hold`` input of ``cvt_cfc`` keeps a block from being applied, as a block
that fails the line test is kept. ``cvt_rx_port`` drives it while the timing
unit finds no signal at the matched filter (see Signal presence below). The
line test alone already rejects nearly every block of noise, so the hold only
matters for the rare block that passes it in a silent slot.

Two outputs of ``cvt_cfc`` tell the phase loop about acquisition.
``acquiring`` is high while the coarse loop acquires (fewer than three blocks
applied since reset, a restart or a return to acquisition), and
``acquired`` pulses for one cycle when the third block has been applied.
``acquire_last`` is high during the last of them, while the third block is
collected, and lets the timing loop's settling measure start (see Settling).
``cvt_rx_port`` routes ``acquiring`` to the ``hold`` input of ``cvt_ffc``,
which holds the phase loop's integrator at zero, and ``acquired`` to the
``restart`` input of ``cvt_ffc``, whose acquisition gear (4,096 input
samples, see below) then starts again with its NCO and detector kept.
``acquiring`` also goes to ``cvt_tim``, which holds its OQPSK integrator
while it is high and keeps ``settled`` low (see Settling). A
third output, ``acquire_start``, pulses when the first block of an
acquisition has been applied, which is the first sign of a signal after
reset or a restart. ``cvt_rx_port`` starts the timing loop's gear with it and
with the coarse unit's own ``restart``. A weak signal that returns after a
gap gives no signal step, and without this the timing loop met it in its
tracking gear and the first frame's timestamp was up to 0.8 samples off.

The hold keeps the phase loop from winding its integrator up while the
residual offset is still large and moving. Each acquisition block is a step
of up to 0.5 % of the symbol rate, far outside the phase loop's lock-in range
(0.21 % in its gear, see Where the bounds come from), and without the hold
the integrator was often left 0.5 % away from the residual when acquisition
ended, from where the loop pulls in only after many frames. With the hold the
proportional path alone follows the phase during acquisition, and the
integrator starts from zero when the residual is within the coarse loop's
accuracy.

Hand-over from the phase loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the held gear the integrator I of the phase loop carries the residual
frequency, including any Doppler ramp. When ``|I|`` exceeds 2^19 units
(1.2e-4 cycle per sample, 0.05 % of the symbol rate) the phase loop offers
its value D to the coarse word, and the two units move D from one NCO to the
other without a step in the total phase:

======================== ========= ==========================================
signal                   direction meaning
======================== ========= ==========================================
``transfer_request``     ffc->cfc  an amount is offered
``transfer_amount``      ffc->cfc  D in 2^-32 cycle per sample, captured
                                   when the offer is made and stable until
                                   it is taken
``m_transfer``           cfc->ffc  with ``m_valid``, the sample that took the
(``s_transfer``)                   transfer
======================== ========= ==========================================

``cvt_cfc`` takes an offer with an input sample n, in the held gear only:
W becomes W + D in the cycle of ``s_valid``. The NCO has already stepped from
sample n to n + 1 with the old word, so the coarse phase grows by D from
sample n + 2 on, by 2D from n + 3, and so on. Sample n leaves with
``m_transfer`` high. When ``cvt_ffc`` receives it, it lowers I by D ahead of
the loop update of sample n, so the step v(n), which takes the fine phase from
sample n + 1 to n + 2, and every later step are lower by D. The sum of the two
phases is the same for every sample as without the transfer, and only the
split between the two NCOs moves. Because each NCO addresses its own 10-bit
sine table, the derotated samples after a transfer differ by the table's
quantization, at most two steps of 0.35 degrees. An offer that would take W
past its limit is left pending, because a saturated transfer would break the
continuity, and the phase loop withdraws its offer while ``hold`` is high.

The test ``ffc_transfer`` runs the two units in a chain at 20 dB under a
Doppler ramp of 1e-6 cycle per symbol squared, with and without transfers, and
compares the total derotation phase of every sample. It must be equal up to
three samples after the first transfer and stay within 1 degree afterwards
(twice the table step with the peak of the loop's closed-loop response, about
1.3). The run stops after 3,200 symbols, because later the chain without
transfers sees the ramp pass the coarse limit and returns to acquisition,
after which the two runs part. With ``SEED=7`` it gave 6 transfers and a
largest difference of 0.11 degrees.

Choice of M
~~~~~~~~~~~

We chose M with a floating-point study (``dv/unit/cfc/lag_study.py``). It builds the
matched-filter output of 30,000 random symbols at Eb/N0 6 dB with a carrier
offset of +-1 % of the symbol rate, a 30 degree phase and a delay of 1.3 samples,
and reports the bias and spread of the open-loop per-block estimate, in percent
of the symbol rate (+1 % and -1 %):

============ ======= ===== ======== ================ ================
power        lags    M     range    bias             spread
============ ======= ===== ======== ================ ================
4, QPSK      1       3     25 %     -0.79, +0.55     1.75, 1.91
4, QPSK      4       3     6.25 %   -0.02, +0.06     0.94, 1.12
4, QPSK      4       8     2.78 %   -0.05, -0.01     0.30, 0.31
4, QPSK      4       10    2.27 %   -0.04, -0.01     0.26, 0.24
4, QPSK      4       12    1.92 %   -0.02, +0.01     0.27, 0.30
4, QPSK      4       14    1.67 %   -0.03, +0.02     0.34, 0.29
4, OQPSK     4       10    2.27 %   +0.01, -0.04     0.41, 0.47
4, OQPSK     4       12    1.92 %   -0.01, -0.04     0.43, 0.38
2, BPSK      4       10    4.55 %   +0.02, -0.02     0.07, 0.07
============ ======= ===== ======== ================ ================

The sample-spaced lags of the reference are biased towards zero and spread six
times wider, because the matched filter correlates the noise of neighbouring
samples. With symbol-spaced lags the spread is flat from M = 10 to 12 and grows
beyond, while the range keeps shrinking. A longer run of 468 blocks at +1 %
gave a spread of 0.28 % for M = 10 and 0.29 % for M = 12 (QPSK), with 0.9 % and
0.6 % of the blocks more than 1 % off. We use M = 10, which keeps more range
(+-2.27 %) around the +-1 % that the acquisition target needs, for Doppler and for
the estimator's tails. A companion study of the floating-point reference model
also found M = 10 to 12 best, with M = 10 slightly better for OQPSK.

OQPSK needs no rail alignment ahead of the power. Delaying the in-phase rail by
two samples lines the rails up only when the carrier phase is already a
multiple of 90 degrees. Under an unknown phase it mixes the rails, and the
study gave a bias of -0.30 and +0.28 % and a spread of 0.60 % at M = 10. The
plain fourth power of the OQPSK four-sample stream has the same spectral line
as QPSK (the mean of ``x^4`` differs by 6 % at 6 dB), and gave the unbiased figures
in the table. The same holds for the phase detector of ``cvt_ffc``, whose
S-curve slope with aligned rails was 30 % lower.

Acquisition study
~~~~~~~~~~~~~~~~~

The runs of this section were made on the earlier revision that went on
tracking with a quarter of the CFC gain after acquisition, and with the phase
loop at 1 % of the symbol rate. They have not been repeated on the held word.

We ran the whole chain (``cvt_cfc``, ``cvt_ffc``, ``cvt_tim``) from reset at +-1 %
offset, with phase and delay drawn from the seed, and counted from which frame
of 141 symbols on every frame had few wrong rail decisions
(``dv/unit/tim/lock_frames.py``, with the phase ambiguity resolved per frame as
frame synchronization does). The first rows were run at 7.65 dB per information
bit with the phase-loop gains of an earlier revision (a quarter of today's),
and a frame counted as bad above 3 % wrong decisions:

========================================== ======= ================================
configuration                              runs    holding lock by the 8th frame
========================================== ======= ================================
QPSK, g = 0.5 throughout                   40      100 %, all by the 6th frame
QPSK, g = 0.75 throughout                  40      82.5 %, late slips after steps
OQPSK, g = 0.5 throughout                  60      91.7 %, late slips after steps
QPSK, g = 0.5 then 0.125                   40      100 %
OQPSK, g = 0.5 then 0.125                  40      100 %
========================================== ======= ================================

The remaining rows are at 6 dB per information bit with M = 10, the limited
tracking estimate and today's gains, from ``make run-tim_acquire SEED=n`` for
n = 100 to 139, with a frame counted as bad above 4 % (the raw error rate is
about 1 % there):

========================================== ======= ================================
configuration                              runs    holding lock by the 8th frame
========================================== ======= ================================
QPSK, 4 acquisition blocks, timing gear    40      97.5 %
OQPSK, 4 acquisition blocks, timing gear   38      94.7 %
QPSK, 2 acquisition blocks, timing gear    35      91.4 %
OQPSK, 2 acquisition blocks, timing gear   34      79.4 %
QPSK, defaults (all gears)                 40      100 %
OQPSK, defaults (all gears)                40      97.5 %
========================================== ======= ================================

The misses lock early and then lose a frame or two to a slip of the phase loop
while the coarse loop is still taking large steps. With OQPSK a 90 degree slip
also moves the symbol instants by half a symbol, because the quadrature symbols
then fall on the other interpolants, so the timing loop slips with it. These
runs stop at the timing loop's output and do not include the frame
synchronizer's own verify frame, so they only bound what the acquisition
target can reach.

At the top level, through the converter and channel models and the frame
synchronizer, the first revision found a good frame within eight frames in
64 % of the trials at +1 %. Traces of the loops showed three causes. The step
detector fired on noise and restarted acquisition, blocks without a signal
then moved W, and the phase loop's integrator wound up during acquisition and
was left up to 0.6 % away from the residual, from where the loop did not pull
in within the trial. The line test, the higher step threshold and the hold of
the integrator remove them. A fourth cause lay in the channel model, which
then drove the converter at full scale, so that at 6 dB about a sixth of the
rail samples clipped and the coarse estimate read about 0.2 % of the symbol
rate short (see Known limits). The runs now back the converter off to a
quarter of full scale RMS unless ``GAIN`` is given. ``make sim BUILD=large
TEST=acq FOFF=<offset> SEEDS=40 JOBS=1 [GAIN=<gain>]`` gives:

============== ================= ==================================
offset         channel gain      good frame within eight frames
============== ================= ==================================
+1 %           back-off          39 of 40 (97.5 %)
-1 %           back-off          40 of 40 (100 %)
+1 %           0.5               39 of 40 (97.5 %)
-1 %           0.5               40 of 40 (100 %)
+1 %           1, clipping       33 of 40 (82.5 %)
-1 %           1, clipping       30 of 40 (75 %)
============== ================= ==================================

The rows with a gain of 1 were run before the timing loop's gear was tied to
``acquire_start``, and the others after.

The settling rule (see Settling) moved the lock behind the end of the coarse
loop's acquisition. With four blocks at half gain and the 64 settled symbols
counted after them, ``make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200
JOBS=1`` decoded the first good frame within eight frames in 198 of 200
trials (99.0 %), at frame 5 in 140 trials, 6 in 51, 7 in 7 and 11 and 12 in
one each, and at ``FOFF=-0.01`` in 198 of 200, at frame 5 in 152. With the
fixed wait alone an earlier revision had its first good frame at frame 3 or 4
in 128 of 200 trials.

Today's acquisition (three blocks as a running mean, the first block started
at the signal's appearance, the settling count overlapping the last block)
gives with ``make sim BUILD=large TEST=acq FOFF=<offset> SEEDS=200 JOBS=2``:

======= ================= ====================================================
offset  within eight      first good frame
======= ================= ====================================================
+1 %    198 of 200 (99 %) frame 4 in 101 trials, 5 in 77, 6 in 17, 7 in 3,
                          11 in 1, none in 12 frames in 1
-1 %    198 of 200 (99 %) frame 4 in 105 trials, 5 in 72, 6 in 20, 7 in 1,
                          11 in 2
======= ================= ====================================================

In traces of 16 trials at +1 % and 6 dB (small build) the held word missed
the offset by 0.20 % of the symbol rate RMS with three blocks, 0.17 % with
four blocks as a running mean and 0.15 % with four blocks at half gain and a
first block that the signal filled only in part. Over 16 trials these
differences lie within the spread of the measure. Four blocks would put the
lock about a frame later.

Latency
~~~~~~~

The derotated sample leaves 4 cycles after it arrives (``m_valid`` in step 4 of
the sample, ``s_valid`` being step 0). A block's estimate reaches W at most 64
cycles after the block's last sample, and the NCO phase advances at every
``s_valid``, so the new frequency applies from the sample after that. The lag
sums reach back into the previous block, which was derotated with the old
frequency, so the first 40 of the 512 products after an update still see part
of the old residual. This only slows the loop slightly.

Fine frequency and phase, cvt_ffc
---------------------------------

The phase-locked loop derotates each sample by its phase register and measures
the phase error of the derotated sample y with the P-th power:

::

  e = -Im(y^4)   (QPSK, OQPSK)      e = Im(y^2) / 4   (BPSK)

scaled as a Q3.13 number (``e_f = e_int / 2^13``, y in Q1.15). The quarter for
BPSK is an arithmetic shift by two. Near lock the mean of e is ``Kd phi`` for a
residual phase of phi radians, with ``Kd`` about 0.051 for QPSK and OQPSK and
0.048 for BPSK at Eb/N0 6 dB (0.069 and 0.060 at 8 dB). The square of a BPSK
sample has about four times the slope of the fourth power of a QPSK sample at
the AGC's level, and the quarter gives both the same loop bandwidth for the
same gain codes. The loop filter is
proportional plus integral, and the NCO is a phase accumulator:

::

  v(k)        = kp e_f(k) + I(k - 1)
  I(k)        = I(k - 1) + ki e_f(k)
  theta(k+2)  = theta(k+1) + v(k)        (cycles)

so the error of sample k reaches the derotator two samples later. The
integrator I is the residual frequency in cycles per input sample. v and I are
32-bit numbers in units of 2^-32 cycle and saturate at +-2^31.

The default gains give a loop noise bandwidth of 0.5 % of the symbol rate
(B_L T_s = 0.00125 per input sample) with a damping of 0.707 for QPSK at 6 dB:
``kp`` = 0.01034 cycles per unit error (code 0x32A6) and ``ki`` = 1.726e-5
(code 0x7A43), from ``K1 = 2 pi kp Kd = 0.00332`` and
``K2 = 2 pi ki Kd = 5.5e-6``. The bandwidth scales with Kd, so it is 0.7 % at
8 dB, and BPSK runs about 0.93 times as wide as QPSK.

The phase jitter of the fourth-power detector at the code's working point
sets this bandwidth. The floating-point study ``dv/unit/ffc/bandwidth_study.py``
runs the loop alone on OQPSK at 4.15 dB (the AGC and matched filter of the
chain model, ideal timing, 150 frames, seed 3) and compares the rail SNR at the
symbol instants with that of an ideal derotation:

========================= ============= =============
loop bandwidth            phase RMS     rail SNR loss
========================= ============= =============
1 % of the symbol rate    7.3 degrees   0.25 dB
0.5 %                     4.7 degrees   0.11 dB
0.25 %                    2.9 degrees   0.04 dB
========================= ============= =============

A bandwidth of 1 % was the first default. The narrower loop follows less of
a frequency ramp: the phase lags a ramp of r cycles per sample squared by
``2 pi r / omega_n^2`` radians, 4.1 degrees for the ``ffc_lock`` ramp of
1e-6 cycle per symbol squared where the first default lagged by 1.0 degree.
Doppler rates of a satellite link are many orders of magnitude below that
ramp. A quarter of the first bandwidth could not pull in the residual that
acquisition leaves at 4 dB, and the top-level FER run lost whole links to
slips with it.

While ``hold`` is high the integrator is held at zero, so v = kp e_f (see
Leaving and restarting acquisition). For the first 4,096 input samples after
reset or a ``restart`` (about seven frames) the loop runs in an acquisition
gear. Its first 1,024 samples are four times as wide as tracking, 2 % of the
symbol rate (the shift of kp two less and that of ki four less, kp times 4
and ki times 16, the same damping), with a lock-in range of 0.21 % of the
symbol rate. The rest of the gear is twice as wide (kp doubled, ki times 4).
Shifts stop at zero. The integrator carries over, so each change of gains is
smooth. ``restart`` is the coarse unit's ``acquired``, so the gear starts
again at the end of every acquisition of the coarse loop, and its first part
pulls in the residual that the held word carries. A second-order loop pulls
in an offset of 0.4 % of the symbol rate in about 70 samples at 2 % and in
about 4,000 at 1 %.

The top-level runs below chose this gear (``SEED=7``). ``acq`` is ``make sim
BUILD=large TEST=acq FOFF=0.01 SEEDS=60`` and counts trials with a good frame
within eight frames, and ``FER`` is ``make sim BUILD=small TEST=fer EBN0=4.25
FRAMES=2000``:

=========================================== ============ ==============
acquisition gear of the phase loop          acq          FER at 4.25 dB
=========================================== ============ ==============
twice as wide for 4,096 samples             53 of 60     0.014
four times as wide for 4,096 samples        59 of 60     0.034
four times for 1,024, then twice            59 of 60     0.012
=========================================== ============ ==============

With four times for the whole gear most errors fell in the frames of the gear
itself, where the phase jitter of a 2 % loop spoils frames at 4 dB. With twice
as wide the loop pulled the residual in slowly, slipping on the way, and the
first good frame came late.

While ``coast`` is high the phase error is taken as zero, so the
proportional path is silent, the integrator keeps its value and the NCO turns
at the frequency that the integrator holds. ``cvt_rx_port`` drives it while no
signal is present, so that the loop neither wanders on noise in a silent slot
nor loses the residual frequency that it had learnt.

The sample leaves 4 cycles after it arrives, as in ``cvt_cfc``.

Symbol timing, cvt_tim
----------------------

Interpolation control
~~~~~~~~~~~~~~~~~~~~~

A modulo-1 counter eta (32 bits) decrements by W = 1/2 + v at every input
sample, v being the loop filter output. When the counter underflows at the
sample that arrives as n, the interpolant lies between basepoint b = n - 2 and
b + 1, at ``mu = 2 eta`` (eta before the decrement). The exact fraction would be
eta/W; the difference is at most ``2 |v|`` of a sample, which shifts where the
interpolant is taken but not its stated time, because the time is computed from
the mu that the interpolator uses. mu is kept as 11 fractional bits and clipped
at 2047/2048. Two interpolants fall in each symbol, and they take turns being a
symbol (strobe) and a midpoint interpolant.

Farrow interpolator
~~~~~~~~~~~~~~~~~~~

Each rail is interpolated with the cubic Lagrange polynomial through x(b-1),
x(b), x(b+1) and x(b+2), in Farrow form,

::

  s3 = -x(b-1) + 3 x(b) - 3 x(b+1) + x(b+2)
  s2 =  x(b-1) - 2 x(b) + x(b+1)
  s1 = -2 x(b-1) - 3 x(b) + 6 x(b+1) - x(b+2)
  y  = x(b) + (mu/6) (s1 + mu (3 s2 + mu s3))

The s terms are formed from ``x >>> 3`` and saturated to 16 bits, each multiply by
mu keeps 11 fractional bits, and 1/6 is the constant 683/4096. The interpolant
keeps the scale of the input.

Timing error detector and loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At each strobe interpolant the zero-crossing detector forms, with ``d = sign``,

::

  e = I(k-1/2) (d_I(k) - d_I(k-1)) / 2 + Q(k-1/2) (d_Q(k) - d_Q(k-1)) / 2     (QPSK)
  e = I(k-1/2) (d_I(k) - d_I(k-1)) / 2 + Q(k-1) (d_Q(k-1/2) - d_Q(k-3/2)) / 2  (OQPSK)
  e = I(k-1/2) (d_I(k) - d_I(k-1)) / 2                                          (BPSK)

where k - 1/2 is the midpoint interpolant before strobe k. For OQPSK the
quadrature symbols sit on the midpoint interpolants, so the quadrature term
uses them. e is kept in Q2.14 (``e_f = e_int / 2^14``) and is positive when the
strobes are late, with a slope ``Kd`` of 0.74 per symbol for QPSK and OQPSK and
0.46 for BPSK at 8 dB (0.62 and 0.38 at 6 dB). The loop filter runs once per symbol:

::

  v(k) = kp e_f(k) + I(k - 1)
  I(k) = I(k - 1) + ki e_f(k)
  W    = 1/2 + v                      (cycles of eta per input sample)

A change of v by dv moves the strobes by 2 dv symbols per symbol. The counter
takes the new v at step 14 of every sample, so a strobe at sample k steers the
counter from sample k + 2 whatever the sample spacing. The default
gains give a noise bandwidth B_n T = 0.005 (0.5 % of the symbol rate) with a
damping of 0.707 for QPSK at 8 dB: ``kp`` = 0.008995 (code 0x3C9B) and
``ki`` = 5.996e-5 (code 0x73EE), from ``K1 = 2 kp Kd = 0.01324`` and
``K2 = 2 ki Kd = 8.83e-5``. The timing loop has the same acquisition gear as the
phase loop, twice as wide for the first 4,096 input samples after reset or a
``restart`` (the coarse unit's ``restart`` or ``acquire_start``). v
and I are in units of 2^-32 and saturate at +-2^28.

For OQPSK the integrator is also held at zero while the coarse loop acquires
(``acquiring``). The OQPSK detector works only while the carrier sits at a
multiple of 90 degrees. A turning carrier mixes the offset rails, and the
biased error then wound the integrator up to 0.3 % of the symbol rate in the
top-level traces. The loop drifted on it well after the carrier had locked,
and the first frame in lock could carry an arrival time half a sample off. The
integrator is cleared rather than frozen, because a restart means a new signal.
A first version froze it, and in ``tb_rec_unlocked_far`` the value learnt on
the old signal then held the first stamp of the new one 0.46 samples off. The
proportional path still follows the timing during the hold, and a clock error
of 200 ppm leaves it only 0.03 to 0.06 samples off without the integrator.
An earlier revision held the integrator for a fixed 2,048 input samples from
the coarse loop's first block. The coarse loop, then of four blocks, ended its
acquisition 1,536 samples after that block, so the fixed hold kept the
integrator at zero for another block and delayed the settling described below
by as much.

The same bias comes back after a carrier transient in lock, where the coarse
loop does not acquire again and only the phase loop pulls the carrier back. For
OQPSK the integrator is therefore also held, at its value, while the slip
detector reads the rails as mixed (``steady`` low, see Half-symbol slips). In
``tb_rec_freq_transient`` the integrator had wound up to 1e-3 of a cycle per
sample in the 600 samples after the carrier came back, and the overshoot that
followed stamped a frame 0.48 samples off (large build, seed 4). With the hold
every frame of that test stayed within 0.4 samples at seeds 1 to 8 of both
builds, the flagged ones below included. The proportional path keeps pulling during the hold,
so a loop that starts a quarter of a symbol off still comes in.

Signal presence
~~~~~~~~~~~~~~~

The AGC holds the magnitude estimate ahead of the matched filter at 0.5 of
full scale whatever the input is. Noise alone fills the whole band at the
filter's input, and the filter keeps only its own band of it, while a signal
passes whole. We use that to tell a signal from noise. The timing unit keeps a
running mean of the magnitude estimate ``max(|I|, |Q|) + 0.3125 min(|I|, |Q|)``
of its input samples over N samples,

::

  P = P - P / N + m               (P is N times the mean)

and declares a signal present when the mean rises above the upper threshold
and absent when it falls below the lower one:

=========== ===== ======== ========
modulation  N     upper    lower
=========== ===== ======== ========
QPSK, OQPSK 64    9,216    8,704
BPSK        128   8,960    8,448
=========== ===== ======== ========

The measure follows the power of a symbol, and a BPSK symbol carries half the
energy of a QPSK symbol at the same Eb/N0, so BPSK at 3 dB reads about what
QPSK reads at 0 dB. BPSK first used the QPSK rule, under which its mean at 3 dB
sat only 1.5 standard deviations above the lower threshold. In the small
build's FER run at 4.15 dB (``make sim BUILD=small TEST=fer MOD=BPSK EBN0=4.15
FRAMES=1000``) the mean then dipped below that threshold about once every two
frames, for 1.1 % of the symbols in lock. The loops coasted through every dip,
and a data header in a dip had to reach the search threshold, which a BPSK
header at that Eb/N0 misses about a third of the time. Eight of the run's 21
frame errors were such headers. Twice the samples halve the variance of the
mean, and the lower thresholds split the gap between noise and signal more
evenly. With that the same run saw no dip in lock, and its frame errors fell
to 12.

The study ``dv/unit/tim/presence_study.py`` (floating point, the unit tests'
model of the AGC and the filter's taps, 20,000 symbols, seed 3) gives the mean
over each modulation's N and its spread, the share of the time that the rule
reads the wrong way (a signal for noise alone, noise for a signal), and the
symbols that it took to see the end of a signal in 20 trials:

============ ====== ======= ======== ====== ======= ======= ======== ==========
input        Eb/N0  samples mean     std    min     max     wrong %  end
============ ====== ======= ======== ====== ======= ======= ======== ==========
noise alone  --     64      7,456    645    5,357   10,180  0.83     --
noise alone  --     128     7,456    458    5,880   9,321   0.33     --
QPSK         3 dB   64      11,013   712    8,466   13,756  0.15     3 to 29
QPSK         3.5 dB 64      11,218   701    8,707   13,912  0.00     7 to 31
QPSK         4 dB   64      11,421   690    8,950   14,058  0.00     9 to 31
QPSK         6 dB   64      12,172   634    9,830   14,558  0.00     12 to 45
QPSK         10 dB  64      13,216   509    11,300  15,207  0.00     13 to 45
OQPSK        3 dB   64      11,031   709    8,682   13,599  0.02     5 to 29
OQPSK        3.5 dB 64      11,238   699    8,848   13,794  0.00     7 to 30
OQPSK        4 dB   64      11,443   688    9,031   13,981  0.00     9 to 31
OQPSK        6 dB   64      12,208   629    9,887   14,621  0.00     12 to 37
OQPSK        10 dB  64      13,290   488    11,469  15,264  0.00     14 to 45
BPSK         3 dB   128     9,795    533    7,706   11,936  1.52     0 to 61
BPSK         3.5 dB 128     9,981    533    7,882   12,119  0.75     8 to 61
BPSK         4 dB   128     10,174   532    8,072   12,301  0.28     10 to 62
BPSK         6 dB   128     10,977   518    8,965   13,020  0.00     21 to 64
BPSK         10 dB  128     12,419   456    10,723  14,103  0.00     32 to 75
============ ====== ======= ======== ====== ======= ======= ======== ==========

The study models F = 1 only. At higher rate factors the halfband stages remove
the noise above their passband ahead of the AGC, so noise alone reaches the
matched filter with more of its power in band. Passing white noise through the
receive halfband stages in floating point gave a mean of 8,070 at F = 2 and
8,057 at F = 4, 8 % above F = 1, so every threshold is raised by a sixteenth
when LOG2F is not zero (QPSK and OQPSK to 9,792 and 9,248, BPSK to 9,520 and
8,976). Noise alone then passes the QPSK upper threshold 0.8 to 1 % of the
time, and a signal reads higher too, since less noise comes with it. The
top-level trace of ``tb_probe_silent_slots`` showed the same levels, 6,300 to
8,400 in silent slots and 11,600 to 13,800 with a QPSK signal at 10 dB. The mean
crosses the upper threshold about eight symbols after a QPSK signal appears and
the lower one about 20 symbols after it stops (up to 45 in the study). The
longer BPSK mean takes up to 75 symbols in the study and about 100 at 40 dB,
and the short gap of the interface specification ("Receive") allows 128
symbols for every modulation.

In lock a BPSK header does not wait for the measure. The BPSK mean rises a
median 13 symbols after the signal returns at 8 dB and 29 at 3 dB, so it
often misses the first header after silent slots, and that header would need
the search threshold. The frame synchronizer therefore also treats a BPSK
header position as carrying a signal when the EVM sum of the 13-symbol window
that ends there (both rails, in the units of the frame's EVM sums) is below
``SIGNAL_WINDOW_BPSK`` = 5,500,000. In the study
``dv/unit/fsync/window_study.py`` (floating point, the presence study's AGC
and filter, 100,000 symbols, seed 3) noise alone falls below that bound in
about 0.1 % of windows, and a signal stays above it in under 0.05 % of windows
at 8 dB, 2.4 % at 6 dB and 24 % at 4 dB. The window only sets the threshold
of the held metric, and the loops and the failure count still follow the
measure.

While no signal is present the timing error is taken as zero, so the counter
runs at the rate that the integrator holds, and the slip detector's mean and
arming count are held. The last symbols of a burst pull the detector one way
as their pulses die out, and in ``tb_probe_silent_slots`` (large build, port 2)
this moved the integrator by 0.9e-4 of a cycle per sample in the 20 symbols
that the measure takes to see the end, which then put the first frame after
the silence 0.46 samples off. The unit therefore copies the integrator every
32 symbols (64 for BPSK) while a signal is present. Each copy enters a
running mean over eight copies one period after it was taken
(``R = R - R / 8 + copy``), so a copy taken in the tail has not reached the
mean when the signal ends, and the integrator is then set to the mean. We
first restored a single copy, but the BPSK integrator wanders by up to 1e-4 of
a cycle per sample at 8 dB, and held through three silent slots such a copy
put the first frame after them up to 0.14 symbol off in ``tb_bpsk_gaps``. The
same signal holds the phase loop (``coast``) and the coarse loop's blocks
(``hold``). Without the hold the loops drifted on noise through silent slots,
and in ``tb_probe_silent_slots`` the first frame after two silent slots
carried an arrival time up to 1.07 samples off. The chain model
(``dv/model/cvt_chain.py``) measures presence in the same way on the timing
unit's input, and while it reads noise its loops coast and its headers in
lock need the search threshold.

After a signal has ended, the integrator is also held for the first 511
symbols of every later signal, and the proportional path alone pulls the
strobes in. A stream that comes back with its strobes off winds the
integrator up as the loop pulls them in, and the BPSK loop rings for about
three slots, longer than a short stream lasts. The wound-up rate was then
carried into the next gap, and the strobes drifted the other way. In
``tb_bpsk_gaps`` (small build, SEED=3) this lost a stream of three frames after
a three-slot gap and stamped first frames up to 0.33 symbol off. A restart
of the loops ends the hold, so acquisition is unchanged.

Settling
~~~~~~~~

The frame synchronizer locks only after the timing unit reports ``settled``,
so that the first frame in lock is stamped by a loop that has finished its
pull-in. The unit keeps a running mean of the detector's error at every strobe,

::

  E = E - E / 32 + e               (E is 32 times the mean)

and counts the symbols in a row at which ``|E| / 32`` lies below a settling
level. The count runs from the coarse loop's last acquisition block on
(``acquire_last``) and is cleared by any symbol above the level, by the
earlier blocks of an acquisition, by the absence of a signal and by a
restart. ``settled`` is set at the 64th such symbol, but not before
``acquiring`` has fallen, so a loop that has been quiet through the last block
reports settled one symbol after it. Near lock the mean error is ``Kd`` times
the timing offset in symbols, so the level follows from the bound on the
arrival time of a frame, 0.1 of a symbol. With ``Kd`` = 0.62 for QPSK and OQPSK at 6 dB the level is
0.062, which is 1,024 in the units of e (Q2.14), and with 0.38 for BPSK it is
640. At 8 dB the same levels stand for 0.084 of a symbol. In the trace of the
acquisition test at 6 dB the error has a standard deviation of 2,300 per
symbol, so the mean over 32 symbols has about 290 (440 with the pull-in
transients), and the level lies 3.5 standard deviations away from a settled
loop. A loop that is still pulling in shows a mean of 1,200 to 2,000 for a
hundred symbols or more, as in the trace of the first frame of
``tb_zero_payload`` that was stamped 1.36 samples off before this rule.

A frame's arrival time is flagged with TDRIFT when the mean error leaves the
level at any symbol from the frame's header up to the header that closes it
(see the specification, Decoded packet). A flag decided at the header alone
missed frames in ``tb_bpsk_gaps``. In a gap the link partner can send a QPSK
frame off the BPSK sample grid, which the loop follows, and the next BPSK
header then meets strobes up to 0.33 symbol off. The loop rings for a few
slots as it pulls them back, and the 32-symbol mean rises only after the
13 header symbols. The signal also returns after a silence with the count
already cleared, so we count it as an excursion when ``settled`` has not come
back 72 symbols after the signal did.

The count of 64 symbols keeps a single quiet stretch of a loop still moving
from passing. A mean that is near zero because the strobes sit half a symbol
off is unstable for QPSK and BPSK, and for OQPSK the slip detector moves the
strobes at once.

The frame synchronizer also keeps the fixed wait of 512 symbols after a
reset, a receive enable, a restart or a loss, and of 192 symbols after the
coarse loop's first applied block, and it locks only when both have passed.
Most of the time is the coarse loop's acquisition. Its three blocks take
1,536 samples (about 2.7 slots) from the signal's appearance, so after a
restart with a signal present the 512 symbols end later and set the lock.
The count of 64 quiet symbols overlaps the last block, because its step is a
third of that block's estimate and rarely disturbs a timing loop that has been
quiet through it. An earlier revision counted the 64 symbols only after four
blocks at half gain and locked about two frames later than the fixed wait
alone, which short tests that send few frames felt.

Half-symbol slips
~~~~~~~~~~~~~~~~~

A timing jump of half a symbol puts the strobes on the zero crossings, where
the detector has no pull. With OQPSK the same happens when the phase loop slips
by 90 degrees, because the quadrature symbols then peak where the in-phase
symbols did. Left alone, the loop waits there until noise pushes it off and then
slides half a symbol at the rate that its gains allow, which took 100 to 250
symbols in the traces, with an overshoot from the integrator that had wound up
on the way. Frames stamped during the slide were up to 1.5 samples off.

For OQPSK a slip detector therefore compares the interpolants on time with
those half a symbol away. At each symbol it forms, from strobe k and the
midpoint after it,

::

  x = |I(k+1/2)| + |Q(k)| - |I(k)| - |Q(k+1/2)|

and keeps the running mean ``L = L - L / 16 + x``. On time, x averages about a
fifth of the rail amplitude per rail, negative, and half a symbol off it is as
large and positive. When L exceeds 32,768 (a mean of 2,048) the next strobe
interpolant is taken as a strobe again, so that the symbol instants move by
half a symbol at once, and L changes sign because the two roles have traded
places. One symbol is left out of the output at that point, and the frame
synchronizer finds the next header one symbol early. A swap inside a payload
therefore spoils that frame, which a slow slide might have let through. In
``tb_range_short`` this cost the first frame in lock of one port (see the
verification plan's known issues). The timing detector of the
next strobe already sees the new roles, so no wrong error reaches the loop. The
integrator is cleared at the swap, because it has wound up while the loop began
to slide, and it would otherwise push the timing back the way it came.

Noise alone gives a mean near zero, and with a lock that coasts through silent
slots a swap on noise would shift the symbol count against the slot grid. The
mean and the arming count are therefore held while no signal is present (see
Signal presence), and a swap is armed only for 511 symbols after L / 16 was
last below -3,072, which a well-timed signal reaches at 6 dB and above. A swap
disarms it, so a signal whose timing has not come back after a swap cannot
swap again at once. A disarmed detector still swaps when L / 16 rises above
3,072, as far above zero as the arming level lies below it, because the
timing is then plainly half a symbol off. The window is long because after a carrier transient the
phase loop may settle 90 degrees away only a few hundred symbols after the
mean last looked well timed. With 63 symbols, ``tb_rec_freq_transient`` failed
at two of eight seeds of the small build, where the loop slid instead. We also
tried an arming level of -2,560. It let the small build at seed 6 swap a
second time and stamp the first frame after the transient in bound, but in
the large build at seed 7 the detector then swapped back and forth five times
while the phase loop pulled in, and the port lost its lock. Swaps made while
the carrier was 4 % away in that test had used up the arming, and at seed 6 of
the large build L / 16 then stayed above 3,400 for 40 symbols without a swap
while the loop slid, which stamped the first frame 1.3 samples off. The swap
at 3,072 cuts that slide short.

The detector also tells the frame synchronizer whether a frame's arrival time
can be trusted. ``steady`` is low for 16 symbols after any symbol at which L
was above zero or a swap was made, and it stays high for BPSK and QPSK. A
positive mean means mixed rails, either a timing more than a quarter of a
symbol off or a carrier part way through a quarter turn, and the frame
synchronizer then flags the frame with TDRIFT (see the specification, Decoded
packet). Well timed, L / 16 lies 2.6 standard deviations below zero at 3.5 dB
and more at higher Eb/N0. We first set the level at -1,024, and
``tb_fer_short`` at 4.15 dB then flagged 40 % of its frames, because the phase
loop's jitter mixes the rails at that Eb/N0 and held the mean near -1,500 in
the trace of the large build.

A phase excursion that stops short of a slip can also mislead the stamp. In the
range run at +200 ppm (port 3, trial 10) the phase loop swung towards a quarter
turn just after the lock and came back. The header of the second frame was
taken at a rotation a quarter turn from the first, which selected the rail half
a symbol from the loop's lock point, and the frame decoded with a time 2.2
samples off while the loop's mean error stayed small and L / 16 rose only to
-460. The frame synchronizer therefore also flags an OQPSK frame whose header
turns the rotation by a quarter in lock. After a true 90 degree slip the swap
comes first and the flag is not needed, but the slip is rare and we accept the
lost time.

The floating-point study ``dv/unit/tim/slip_study.py`` (cubic interpolation of
the unit tests' stimulus, 20,000 symbols, no carrier offset, seed 3) gives the
mean and standard deviation of L / 16, in the units of the interpolants:

============ ====== ============================= =============================
modulation   Eb/N0  on time                       half a symbol off
============ ====== ============================= =============================
OQPSK        3.5 dB -2,220, 838                   +2,220, 840
OQPSK        6 dB   -3,226, 881                   +3,226, 884
OQPSK        8 dB   -3,987, 911                   +3,987, 914
============ ====== ============================= =============================

On time the swap threshold lies 5 or more standard deviations away. Taken as
Gaussian, with the correlation of the running mean, that gives a false swap
about once in 3 million symbols at 3.5 dB and far more rarely at 6 dB, and at
3.5 dB the detector is seldom armed anyway. After a clean jump of half a symbol
the mean crosses the threshold after about 23 symbols at 8 dB and 27 at 6 dB.
We tried a mean over 32 symbols first. It was safer against noise, but in
``tb_rec_oqpsk_pairing`` the loop had often slid half a sample before the swap,
and the frame after the jump was still stamped off. BPSK and QPSK keep the
plain loop. Their detectors do not depend on the carrier phase, and for them a
swap on noise in silent slots cost frames in ``tb_probe_silent_slots``.

Output and alignment
~~~~~~~~~~~~~~~~~~~~

``m_valid`` pulses once per symbol, at the midpoint interpolant that follows a
strobe, except that a half-symbol swap of OQPSK leaves one symbol out. For BPSK and QPSK ``m_i`` and ``m_q`` are the two rails of the strobe
interpolant, and both tags are its time. For OQPSK the pair is aligned: ``m_i``
is the in-phase rail of strobe k and ``m_q`` the quadrature rail of the
midpoint interpolant half a symbol later, which is where the transmitter's
quadrature symbol of the same pair peaks. ``m_tag_i``/``m_frac_i`` is the time
of the in-phase interpolant and ``m_tag_q``/``m_frac_q`` that of the quadrature
interpolant. When the phase loop has locked OQPSK at 90 or 270 degrees the
transmitter's in-phase symbols arrive on ``m_q``, and ``cvt_fsync`` takes that
rail's time.

The output scale is the input scale, so a QPSK symbol sits near +-9,500 per
rail at 8 dB (see Conventions).

An interpolant is ready 14 cycles after the sample that completes its window
(``s_valid`` of sample b + 2), and the symbol leaves one cycle after its
midpoint interpolant. The latency does not enter the timestamp, which comes
from the tags alone.

The time of an interpolant with basepoint b is ``tag(b) + mu F`` converter
samples, with mu in 11 fractional bits:

::

  m_tag  = tag(b) + (mu_11 >> (11 - LOG2F))
  m_frac = (mu_11 << (5 + LOG2F)) mod 2^16

Timestamp budget
~~~~~~~~~~~~~~~~

The specification allows a timestamp bias of 1 % of a symbol. The loops and
the front end spend it as follows at 8 dB. The timing loop's own lock point
(``tim_stamp``, QPSK) is within 0.04 %, and OQPSK's within 0.45 %. The AGC
gave about -0.5 % before the fault described in filters.rst (AGC) was fixed,
and gives no bias that the range runs can resolve now. The range run
``make sim BUILD=large TEST=range EBN0=8 PPM=-180 DELAY=37.42 JOBS=1
GAIN=<gain>`` (20 trials from reset on each of the four ports, about 1,400
timestamps in all) gave, at three input powers, before the timing loop's gear
was tied to ``acquire_start``:

============== ============ ============ ===============================
channel gain   bias         RMS          clipping
============== ============ ============ ===============================
0.25           +0.11 %      1.84 %       none
0.5            +0.07 %      1.87 %       a few samples
1              +0.05 %      2.49 %       about a sixth of the samples
============== ============ ============ ===============================

The AGC is multiplicative, so the loops see the same signal at every input
power as long as the converter neither clips nor loses the signal in its
quantization. The RMS error is larger with a gain of 1 because the
clipped converter adds distortion, and one port of four then exceeded 3 %
(3.12 %). Most of the RMS comes from the first frames after reset, while the
timing loop is still settling. Before the AGC fix, four trials at a gain of
0.25 gave a bias of -0.52 %, and on the design before these changes four
trials at a gain of 1 gave +0.21 % and an RMS of 3.09 %.

Reset
-----

``rst`` and a cleared ``enable`` hold all three units in reset. The NCO phases,
the frequency word, the loop integrators, the lag sums and the block count
return to zero, the timing counter step to 1/2, and no output is given. The
first sample after the enable returns is taken in that cycle. Lag history
written before the reset is masked until it has been overwritten, so nothing
depends on the contents of the history RAM.

Ports
-----

The three units share the input ports below. ``cvt_tim`` replaces ``m_tag`` by
``m_tag_i``, ``m_frac_i``, ``m_tag_q`` and ``m_frac_q``.

============ ===== ====== =====================================================
signal       dir   width  meaning
============ ===== ====== =====================================================
enable       in    1      receive half enabled; low holds the unit in reset
cfg          in    128    committed configuration (MOD, LOG2F and loop gains)
s_valid      in    1      one sample, at least 15 cycles after the last
s_i, s_q     in    16     sample, Q1.15
s_tag        in    32     time of the sample at the ADC pins
m_valid      out   1      one output sample (one symbol for ``cvt_tim``)
m_i, m_q     out   16     output, Q1.15
============ ===== ====== =====================================================

``cvt_cfc`` also has the input ``hold`` and the outputs ``acquire_start``,
``acquiring`` and ``acquired``, and ``cvt_ffc`` the inputs ``hold`` and
``coast`` (see Leaving and restarting acquisition). The two carrier units are
joined by ``transfer_request``, ``transfer_amount`` and
``m_transfer``/``s_transfer`` (see Hand-over from the phase loop).
``cvt_tim`` has the input ``acquiring`` and the outputs ``present`` and
``settled`` (see Signal presence and Settling). In ``cvt_ffc`` and ``cvt_tim``
the ``restart`` input starts only the acquisition gear, and in ``cvt_tim`` it
also clears the settling count.

Default gains
-------------

============= ======= =============== =========================================
register      code    gain            meaning
============= ======= =============== =========================================
CFC           0x0200  0.5             sets the acquisition gear, which applies
                                      1, 1/2 and 1/3 of the three block
                                      estimates
FFC kp        0x32A6  1.034e-2        cycles per unit phase error
FFC ki        0x7A43  1.726e-5        cycles per sample per unit phase error
TIM kp        0x3C9B  8.995e-3        eta cycles per sample per unit error
TIM ki        0x73EE  5.996e-5        the same, integral path
============= ======= =============== =========================================

Verification
------------

Each unit has a testbench that reads a matched-filter stimulus written by
``dv/unit/cfc/gen_sync_stim.py`` from known parameters (random symbols, the
root-raised-cosine pulse with rolloff 0.35, carrier offset, phase, Doppler ramp,
fractional delay, clock error and AWGN at Eb/N0 per information bit). The
front end is modelled by a static gain at its AGC reference ahead of the
matched filter and by the matched filter's own 12-bit taps, which reproduces the
front end's noise-free levels (11,224 against 11,180 for QPSK). The truth for
each check comes from the channel parameters. The simulation dumps the block
estimates, the NCO phase or the output symbols, and a script of the unit folder
checks them. The timing tests run the whole chain ``cvt_cfc``, ``cvt_ffc``,
``cvt_tim``. The bound checkers assert the sample spacing, the pass-through
latency, known outputs, the limits of the loop registers, the reset values,
that every loop update finishes before the next sample can use it, and that a
half-symbol swap holds the strobe role for exactly one interpolant. The timing
testbench takes a gap of one and a half symbols between output symbols as a
swap and counts it, and any other gap outside 3 to 5 samples fails.

============= ========================================================== =============================================
test          cases                                                      bounds
============= ========================================================== =============================================
cfc_offset    open-loop estimates (CFC gain 0), 80 blocks, 6 dB:         QPSK bias 0.08 %, spread 0.2 % of the symbol
              QPSK +1 % and -1 %, BPSK +1 %, OQPSK -1 %                  rate, BPSK 0.05 % and 0.1 %, OQPSK 0.12 % and
                                                                         0.3 %
cfc_loop      default CFC gain, QPSK +-1 %, OQPSK -1 %, 6 dB, blocks 7   bias 0.2 %, spread 0.1 %
              to 40
ffc_lock      QPSK at 0, 30 and 60 degrees with +-0.2 % residual         RMS 6 degrees, mean 2 degrees (6 degrees
              offset, QPSK with a ramp of 1e-6 cycle per symbol          under the ramp), and no slip (the span of
              squared, BPSK and OQPSK, 6 dB, after 1,000 symbols         the error stays below half a lock spacing)
ffc_slip      QPSK, carrier phase steps by 180 degrees after 2,500       as ffc_lock
              symbols, 6 dB
tim_lock      chain, QPSK at 0, 45 and 90 degrees with +-0.5 % offset,   at most 1 decision error, time bias 1 %, RMS
              QPSK under a ramp of 1e-6, BPSK at 45 degrees, 12 dB,      3 % of a symbol
              after 1,500 symbols
tim_stamp     chain, 8 dB, delay drawn from the seed, after 1,000        at most 39 decision errors, time bias 1 %,
              symbols: QPSK +200 ppm at F = 1, QPSK -200 ppm at F = 4,   RMS 3 % of a symbol, taken from the rail that
              OQPSK +200 ppm locked at 0 degrees, OQPSK -200 ppm         carries the transmitted in-phase symbols
              locked at 90 degrees
tim_oqpsk     chain, OQPSK at 0 and 90 degrees, 12 dB                    as tim_lock
tim_acquire   chain from reset, 6 dB, phase and delay from the seed:     after eight frames (1,128 symbols) at most 68
              QPSK at +1 % and OQPSK at -1 %                             decision errors, time bias 1 %, RMS 3 %
tim_reset     chain, receive disable for two samples after 2,000         as tim_lock over the last 1,500 symbols; the
              symbols, 12 dB                                             checkers assert the reset values
tim_farrow    interpolator alone, 4,000 random windows of up to a        24 LSB from the cubic Lagrange value in real
              quarter of full scale, random mu and both end values       arithmetic, the worst case of the x / 8
                                                                         truncation
============= ========================================================== =============================================

Where the bounds come from
~~~~~~~~~~~~~~~~~~~~~~~~~~

The time bias of 1 % and RMS of 3 % of a symbol are the specification's
timestamp target, and every timing test holds them, including acquisition,
because the lock point must not move with the carrier phase or the start.

The decision errors come from the receiver's implementation-loss budget. The
FER target lets the receiver lose 0.3 dB against the floating-point model, so
a correct chain makes rail decisions at no worse than the raw error rate of
AWGN at Eb/N0 - 0.3 dB (one coded bit of energy Eb * 175/256 per rail). The
bound is the count that such a chain exceeds with a probability of at most
1e-3 (Poisson). ``dv/unit/tim/error_bounds.py`` computes it:

================================ ================ ============ =======
case                             raw error rate   mean count   bound
================================ ================ ============ =======
12 dB, 3,516 symbols, two rails  3.5e-6           0.02         1
8 dB, 5,018 symbols, two rails   2.3e-3           22.8         39
6 dB, 1,888 symbols, two rails   1.2e-2           45.7         68
================================ ================ ============ =======

The bias of the closed frequency loop must stay inside the lock-in range of
the phase loop, so that the phase loop takes over the remaining offset without
slipping cycles. With the first default bandwidth, B_L T_s = 0.0025 and a
damping of 0.707, the natural frequency is ``8 zeta B_L / (1 + 4 zeta^2) =
0.0047`` rad per sample and the lock-in range ``2 zeta omega_n = 0.0067`` rad
per sample in the fourth-power phase, which is 0.106 % of the symbol rate on
the carrier. The loop test therefore allows a bias of 0.1 %. Today's tracking
gear is half as wide (lock-in 0.053 %), and its acquisition gear, which starts
when the coarse word is held, has 0.21 %. The word is now held from the
fourth applied block, so over blocks 7 to 40 the test sees a single held word,
whose error the phase loop's integrator carries in the chain. With the CFC
gain of 0.5 that error is the mean of three estimates, about 0.58 times the
spread of one block estimate,
0.15 % for QPSK at 6 dB. What the chain needs is a held word inside the
lock-in range of the phase loop's first acquisition gear. That gear runs four
times as wide as tracking (kp times 4, ki times 16), so its natural frequency
and lock-in range are four times those of tracking, 4 x 0.053 = 0.21 % of the
symbol rate, and the loop test allows a bias of 0.2 %. Because the held
word's own spread is close to that range, a seed now and then gives a word
outside it, and the chain then pulls in with a slip or two (see Known
limits). The spread bound of 0.1 % stays, and with a held word it catches
any movement of the word after acquisition.

The ramp case of ``ffc_lock`` allows the tracking loop's lag of 4.1 degrees
(see Fine frequency and phase) plus the 2 degrees of the static cases, so
its mean may reach 6 degrees.

The cfc_loop spread and the open-loop and phase-loop bounds are the first
values chosen for these tests, at a time when the stimulus took Eb/N0 per coded bit (1.65 dB easier than
today). The QPSK open-loop spread now exceeds its bound (see Known limits and
the verification plan's known issues). The fault lies with neither the design
nor the stimulus. ``dv/unit/cfc/offset_study.py`` rebuilds the test's stimuli
without quantization from the same seeds and runs the estimator in double
precision. At ``SEED=7`` it gives a QPSK spread of 0.229 % and 0.263 % where
the hardware gives 0.233 % and 0.258 %, and over seeds 1 to 10 the twenty QPSK
cases spread 0.20 to 0.36 % (mean 0.27 %), none of them below 0.2 %. The
stimulus has an Es/N0 of 7.33 dB at the symbol peaks, against 7.36 dB for
6 dB per information bit. The bound of 0.2 % is therefore below what this
estimator (ten lags, blocks of 512 samples) reaches at 6 dB.

Results with ``SEED=7`` (``make run-<test> OUT=build/sync SEED=7``):

=================== ======================================================================
measurement         result
=================== ======================================================================
open-loop estimate  QPSK +1 %: bias -0.000 %, spread 0.233 %, which fails the bound; the
                    test stops there. Before the bounds were restored: QPSK -1 %: 0.034 %,
                    0.258 %. BPSK: 0.030 %, 0.062 %. OQPSK -1 %: -0.111 %, 0.254 %
closed loop         held word: QPSK +1 %: bias -0.081 %, spread 0 %. QPSK -1 %: 0.140 %.
                    OQPSK -1 %: 0.122 %
phase loop          static cases: QPSK RMS 2.9 to 4.0 degrees, OQPSK 3.7, BPSK 2.9,
                    mean within 1.0 degree, span at most 22.8 degrees, also across the
                    180 degree step (2.9 degrees). Ramp: mean 5.08 degrees, RMS 4.26
hand-over           6 transfers, total phase equal at the first, within 0.11 degrees after
timing lock, 12 dB  no decision errors, bias within 0.41 %, RMS 0.77 to 1.29 % of a symbol
timestamps, 8 dB    QPSK F = 1, +200 ppm: bias 0.057 %, RMS 1.51 %, 20 errors. QPSK F = 4,
                    -200 ppm: 0.009 %, 1.41 %, 13. OQPSK at 0 degrees: 0.37 %, 1.46 %, 18.
                    OQPSK at 90 degrees: 0.38 %, 1.53 %, 15
acquisition, 6 dB   QPSK: bias -0.02 %, RMS 1.80 %, 45 wrong decisions. OQPSK: -0.75 %,
                    2.20 %, 46
interpolator        worst error 18.7 LSB
=================== ======================================================================

The figures above were taken before the signal-presence hold and the
settling measure were added. The timing tests (``tim_lock``, ``tim_stamp``,
``tim_oqpsk``, ``tim_acquire``, ``tim_reset``) and the phase-loop tests pass on
the committed RTL, but their figures were not taken again.

The top-level runs of the held word and the current gains (``SEED=7``), taken
before the signal-presence hold and the settling measure joined them, gave:

================================ ===========================================
run                              result
================================ ===========================================
FER, small build                 1e-2 at 4.27 dB, model 3.86 dB, gap 0.40 dB
FER, large build                 1e-2 at 4.31 dB, gap 0.45 dB
acquisition at +1 %, 6 dB        191 of 200 trials within eight frames
acquisition at -1 %, 6 dB        190 of 200 trials within eight frames
================================ ===========================================

The small build's FER comes from ``make sim BUILD=small TEST=fer
EBN0=4.25:0.25:4.5 FRAMES=2000`` (0.011 and 0.0030) with ``EBN0=3.75:0.25:4.0
FRAMES=1000`` (0.051 and 0.015), the two results merged with
``dv/tb/fer_table.py``. The large build's is ``make sim BUILD=large TEST=fer
EBN0=4.25:0.25:4.5 FRAMES=2000`` (0.0195 and 0.0010), against the same model
crossing. The acquisition runs are ``make sim BUILD=large TEST=acq
FOFF=<offset> SEEDS=200``. Both FER gaps miss the 0.3 dB of the
specification. Of the 39 errors of the large build at 4.25 dB, 29 fell in one
link of eight, whose first good frame came while the phase loop was still
pulling in, and which then lost lock and acquired again. Without that link
the rate was 0.006. The range and throughput runs were not repeated on this
design.

Each unit was also synthesized alone for the ASAP7 slow corner with the
project's constraints, and each met the 1,666 ps clock by the layout estimate
(``cvt_cfc`` 11,258 cells, ``cvt_ffc`` 4,558, ``cvt_tim`` 5,317). Place and
route was not run. The testbenches also build and run in Verilator 5.052 with assertions on,
and the chain gave the same results from a random initial state of the three
units.

The tests were also run with seeds 3 and 11 before the bounds above were
restored, and those runs have not been repeated.

Known limits
------------

* The phase loop at 0.5 % of the symbol rate lags a frequency ramp of r cycles
  per sample squared by ``2 pi r / omega_n^2`` radians, 4.1 degrees at the
  ``ffc_lock`` ramp. A link whose Doppler rate comes near that ramp needs the
  wider gains of the first default (FFC 0x6A43_2AA6), which cost about 0.15 dB
  at the code's working point.
* The word held after acquisition is the mean of three block estimates
  (about 0.58 times the spread of one, 0.3 % of the symbol rate for OQPSK at
  4 dB). The phase loop's acquisition gear pulls it in, and at 4 dB this often
  takes a few slips, so the first frames after the first good frame of a link
  fail more often than later ones.
* The estimator has rare wild blocks at 6 dB (one in about 100 for QPSK and one
  in 40 for OQPSK more than 1 % off). During the three acquisition blocks such a
  block keeps a third of its error in the held word and can cost a frame. The
  first block after a signal appears has read far off more often than that
  (2.3 % with no offset in ``tb_fer_short``, and 18 % low on average in 16
  acquisition trials at +1 %), which the running mean weighs as any other.
* A new signal at the same power with an offset more than 0.25 % away from the
  old one, taken without a restart, needs eight tracking blocks to send the
  loop back to acquisition, about seven frames. An offset more than 2.27 % away from
  the old W reads aliased and never sends it back.
* Clipping at the converter biases the coarse estimate towards zero in the
  converter's own frame. Clipping each rail separately leaves the rails nearly
  uniform, and the fourth power of such noise has a line at zero frequency.
  With a fifth of the samples clipped at 6 dB, a 1 % offset read about 0.8 %.
  The converter must therefore be kept out of clipping by the gain ahead of it.
* A block that holds a weak carrier line fails the line test now and then (see
  the table above), which delays acquisition by a block.
* The phase detector gain follows ``|y|^4``, which the AGC ahead of the matched
  filter lets fall with the SNR, so the phase loop is 35 % wider at 8 dB than at
  6 dB.
* With OQPSK a 90 degree slip of the phase loop also costs the timing loop half
  a symbol. The slip detector takes it in one step when the slip is abrupt, but
  a phase loop that pulls in slowly after a carrier transient can drag the
  timing through a slide of its own. Frames stamped during the slide carry
  TDRIFT.
* In the study BPSK still reads noise for 1.5 % of the time at 3 dB and 0.75 %
  at 3.5 dB, and QPSK for 0.15 % at 3 dB. The loops coast through such a dip,
  and a header that falls in it must reach the search threshold. Noise alone
  passes the upper threshold now and then (0.3 % of the time for BPSK and
  0.8 % for QPSK at F = 1, up to 1 % above), and the loops then follow it for
  a few symbols. The thresholds above F = 1 rest on the
  floating-point check of the halfband stages alone, not on a study with a
  signal.
* The longer BPSK mean sees the end of a signal up to about 100 symbols late,
  against about 20 for QPSK. In a shorter gap inside a BPSK stream a header
  position can therefore be judged at the lock threshold on noise and open a
  frame, which then fails its syndrome check (see the short gap in the
  interface specification, "Receive").
* BPSK reaches FER 1e-2 at 4.00 dB in the small build on the committed RTL,
  against 3.86 dB for the model with ideal synchronization, a gap of 0.13 dB
  (``make sim BUILD=small TEST=fer MOD=BPSK EBN0=3.75:0.25:4.25
  FRAMES=2000``). The run that first measured the header rule, before the
  drift flag and the integrator's hold after a silence were merged, gave
  3.93 dB (``EBN0=3.5:0.25:4.5``). Before the header
  thresholds in lock were split by kind (see the receive back end, Header
  correlators) the crossing was 4.33 dB, and in the FER run at 4.15 dB above
  6 of the 12 frame errors were data headers with three symbol errors, below
  the lock threshold, and 5 were data headers taken as idle headers one symbol
  early. By the packet counts of the new run, 3 of the 14 frame errors at
  4.0 dB and 3 of the 7 at 4.25 dB left no packet, and the others arrived
  with SYN_OK clear.
* The settling level holds a timing offset of 0.1 of a symbol at 6 dB. Below
  about 4 dB the detector's slope falls and its noise grows, so the wait for
  lock grows too.
* mu = 2 eta ignores the loop output in the fraction. The interpolant time stays
  exact, but the interpolants are spaced unevenly by up to ``2 |v|`` samples.
* The history of the lag sums has 40 entries, so its address counter wraps at
  39 rather than at a power of two.

Loss budget of the receive chain
--------------------------------

The small build reaches FER 1e-2 about 0.9 dB later than the model with ideal
synchronization, where the specification allows 0.3 dB, and the floating-point
chain model of the loops described here loses about as much. To find the
element that carries the loss, we ran the chain model
(``dv/model/cvt_chain.py``) with one element at a time replaced by its ideal.
The model contains the AGC loop, the front end's matched filter, the coarse,
phase and timing loops, frame synchronization with the frame close of the
interface specification ("Receive"), the bit-exact demapper and the decoder
of the small build (K = 2, 16 iterations).

Every run is OQPSK without carrier offset or clock error, as in the FER run.
A link starts from reset with the signal arriving 1,148 to 1,328 samples
later, carries 100 frames and ends with a closing idle header. As in the FER
run, frames are counted from the first good frame of each link, and a frame
that is never decoded with its own payload is an error. A point has 21 links,
so 2,100 frames are sent and about 1,900 to 2,060 are counted. Every case
uses the same seeds, so the cases see the same noise. These OQPSK runs were
made on an earlier revision of the loops, in which the coarse word went on
tracking at a quarter of its gain behind a phase loop at 1 % of the symbol
rate, and frame synchronization waited a fixed 512 symbols before it locked.
The script repeats them with ``--loops tracking``. The ideals are:

================ ==============================================================
element          ideal
================ ==============================================================
AGC              gain held at the loop's mean over the signal
coarse word      NCO word set to the true carrier frequency
carrier phase    derotation by the true carrier phase, in place of both NCOs
symbol timing    interpolation at the true symbol instants (for OQPSK half a
                 symbol later while the phase loop sits at 90 or 270 degrees)
header positions every data frame from symbol 512 on goes to the decoder at
                 its true header, with the rotation and pairing that correlate
                 best with the known header
demapper scale   4A/sigma^2 from the frame's own payload rails, with the
                 amplitude A and the noise variance measured against the
                 transmitted bits
================ ==============================================================

Each cell below gives the FER, then the counted frames lost before the decoder
(header missed, lock lost or discarded) and the frames that the decoder failed.
A dash marks a point that was not run.

================== ================= ================ ===============
case               3.75 dB           4.0 dB           4.25 dB
================== ================= ================ ===============
documented loops   0.191 (127 / 242) 0.077 (34 / 117) 0.057 (38 / 76)
AGC                \-                0.099 (62 / 131) \-
coarse word        0.114 (28 / 206)  0.051 (19 / 86)  0.033 (20 / 48)
carrier phase      0.023 (0 / 47)    0.0054 (0 / 11)  0.0029 (0 / 6)
symbol timing      \-                0.067 (20 / 114) \-
header positions   \-                0.074 (0 / 146)  \-
demapper scale     \-                0.079 (38 / 118) \-
frozen coarse word 0.142 (86 / 189)  0.050 (18 / 81)  0.036 (19 / 53)
================== ================= ================ ===============

The phase loop carries the loss. With the carrier phase exact the chain's FER
is that of ideal synchronization, and no other single ideal comes close. The
phase error left on the counted symbols of the documented loops is 11.1, 9.2
and 9.0 degrees RMS at 3.75, 4.0 and 4.25 dB (modulo 90 degrees), and the
loop slips by a quarter turn now and then (108, 29 and 42 slips in about
2,000 slots).
We count a slip as a change of the quadrant of the mean phase error from one
slot to the next. A slip spoils the frame that it falls in, a slip of 180
degrees also discards the frame before it, and slips in a row cost the lock.
Slips alone do not explain the decoder failures, though (29 slips against 117
failed frames at 4 dB), so most failed frames come from the phase error
itself, which is why ideal header positions do not help.
An exact coarse word removes about a third of the loss. Holding the AGC gain
fixed does not help (it lost the lock more often in these runs), and ideal
symbol timing and an ideal demapper scale move the FER by no more than the
spread between runs.

With ideal synchronization the fixed-point demapper and decoder lose nothing
measurable against the floating-point ones (4,000 frames a point, QPSK, which
equals OQPSK with ideal synchronization):

================================== ======= ====== =======
LLRs and decoder                   3.75 dB 4.0 dB 4.25 dB
================================== ======= ====== =======
exact LLRs, floating-point min-sum 0.019   0.0055 0.0010
exact LLRs in (5,1), fixed point   0.017   0.0067 0.0013
bit-exact demapper, fixed point    0.014   0.0047 0.0008
================================== ======= ====== =======

The demapper's running estimate sets the LLR scale about 12 % above 4A/sigma^2
at these points (its mean magnitude reads high and its variance low when the
SNR is low). Min-sum does not depend on the scale except through quantization
and saturation. With ideal synchronization at 4 dB the mean LLR code is about
15, no code of 300 frames reached the limit of 63, and about 1 % were zero, so
the (5,1) format has ample range here (``python3 dv/sim/loss_budget.py
--side``, which also gives the AGC ripple below).

Loop variants
~~~~~~~~~~~~~

We also modelled the usual arrangement of the two carrier loops as a variant
(``link(..., carrier="transfer")``). The coarse word is frozen when
acquisition ends. The phase loop's integrator then carries the residual
offset and any Doppler ramp, and when it grows past 2^-12 cycle per sample it
is moved whole into the coarse word at one sample, so the total frequency and
the phase stay continuous. In floating point such a transfer changes no
output, so the variant differs from the documented loops only in the frozen
word. The same table also gives the phase loop at half and at twice its
bandwidth (kp and ki scaled by 1/2 and 1/4, or by 2 and 4) and the AGC with a
quarter of its loop gain. The AGC's gain ripple at its default gain is
0.71 dB RMS at 4 dB (0.33 dB with a quarter of the gain).

=========================== ======= ====== ======= ====== ========= =====
case at 4.0 dB              FER     before decoder losses phase RMS slips
=========================== ======= ====== ======= ====== ========= =====
documented loops            0.077   34     117     7      9.2       29
frozen coarse word          0.050   18     81      6      8.0       14
phase loop at half          0.204   142    246     26     12.9      101
phase loop at twice         0.479   539    377     68     16.2      531
frozen word, phase at half  0.044   44     39      12     6.3       39
AGC at a quarter gain       0.062   25     98      3      8.7       26
ideal header positions      0.074   0      146     0      9.1       29
=========================== ======= ====== ======= ====== ========= =====

At 4.0 and 4.25 dB the frozen coarse word gains about what the exact word
gains. At 3.75 dB it loses more frames before the decoder than the exact word
(11 losses of lock against 2), which we have not traced. Widening the phase
loop lets more noise through and loses far more. Narrowing it alone loses far
more too, and we take it that the coarse loop's tracking steps then meet a
loop too slow to follow them, because with the word frozen the narrower loop
halves the decoder failures (phase error 6.3 degrees RMS). It loses the lock
more often, though, so the FER gains only a little more. A slower AGC gains a
little. None of these reaches the target. The most promising arrangement
found is a narrower phase loop behind a frozen coarse word, once its pull-in
and its losses of lock are understood.

The figures were produced by ``python3 dv/sim/loss_budget.py --cases <cases>
--ebn0 <points> --jobs 2 --seed 1`` (the case names are those of the script,
and its "scale" column gives the ratio of the demapper's scale to the true
one). The seeds depend only on the point and
the link, so any row can be rerun alone. The runs behind the table took about
3 to 14 minutes a row with two processes.

BPSK and QPSK
~~~~~~~~~~~~~

For BPSK and QPSK the chain model runs the loops as this document specifies
them (``--loops held``, the script's default). The coarse word is held after
three acquisition blocks, applied as their running mean, and takes the phase
loop's hand-overs, and the phase loop runs at 0.5 % of the symbol rate with
its graded gear. The presence measure of the timing unit, with the rule of
each modulation, makes the phase loop coast, holds the coarse blocks and sets
the timing integrator back when it reads absent. Frame synchronization locks
on settled loops after the fixed wait, restarts an unlocked port after three
slots and on a new signal while the word is held, and holds a header in lock
to the search threshold while the measure reads absent. The OQPSK slip
detector is not modelled. One more ideal, "presence", replaces the measure by
the truth, so that a signal is present from the first symbol sent to the last.

With ideal synchronization BPSK reaches FER 1e-2 at 3.84 dB (``python3
dv/sim/fer_model.py --mod BPSK --k 2 --ebn0 3.5:0.25:4.25 --frames 4000``,
the same for min-sum and the fixed-point decoder). Each coded bit rides on a
rail of its own, so QPSK has the same FER there. The cells give the FER, then
the frames lost before the decoder and the frames that the decoder failed,
over about 2,140 counted frames (22 links of 100 frames). The last rows give
the share of the sent symbols, from each link's first good frame on, at which
the presence measure read absent.

The first row, the presence ideal and the share read absent by the specified
loops were run on the model as described above (``python3
dv/sim/loss_budget.py --mod BPSK --cases documented,presence --ebn0 4.0,4.5
--links 22 --jobs 2 --seed 1``, 5.1 minutes with two processes). The other
rows come from an earlier revision of the model, with four acquisition blocks
at the CFC gain and the QPSK presence rule for BPSK, and have not been run
again.

==================== ===================== =====================
case                 BPSK 4.0 dB           BPSK 4.5 dB
==================== ===================== =====================
specified loops      0.0155 (21 / 12)      0.0070 (14 / 1)
presence             0.0150 (21 / 11)      0.0074 (15 / 1)
carrier phase        0.0215 (35 / 11)      0.0088 (18 / 1)
coarse word          0.0234 (37 / 13)      0.0098 (20 / 1)
symbol timing        0.0225 (39 / 9)       0.0084 (16 / 2)
header positions     0.0051 (0 / 11)       0.0005 (0 / 1)
demapper scale       0.0239 (37 / 14)      0.0098 (20 / 1)
AGC                  0.0342 (62 / 11)      0.0140 (30 / 0)
all but presence     0.0041 (0 / 9)        0 (0 / 0)
absent, specified    0.0000                0.0000
absent, AGC ideal    0.0410                0.0205
==================== ===================== =====================

BPSK loses its frames ahead of the decoder, and every one of them is a header
missed in lock. No cell lost the lock or discarded a frame, and with ideal
header positions the FER falls to about that of ideal synchronization. A
missing header starts no frame, so each miss costs the frame behind it. With
the BPSK presence rule the measure never read absent inside a stream at these
points, and the presence ideal no longer changes the FER. In the earlier
revision, under the QPSK rule, it read absent for 1.6 % of the sent symbols
at 4 dB, where a header must be perfect, and the specified loops lost 37
frames there against 21 now. The chain now reaches 1e-2 between the two
points, at about 4.3 dB by log-linear interpolation, where the earlier
revision reached it at 4.49 dB. The misses that remain come from the lock
threshold itself. A header with three or more wrong symbols of 13 fails it, which with independent decisions at the raw error
rate of ideal synchronization happens to 0.73 % of headers at 4 dB and 0.36 %
at 4.5 dB (16 and 8 frames of these runs, computed). The runs lost 21 and 14,
with a phase error of 3.5 degrees RMS and no slips, and we have not traced
the excess. These misses add about 1 % to the BPSK FER at 4 dB that the
decoder never sees. Even at the rate computed for ideal decisions, 0.61 % at
4.14 dB (0.3 dB after the crossing of ideal synchronization), they take most
of the 1e-2 there, so BPSK can meet the 0.3 dB of the specification only if
the loops add almost no symbol errors to the headers. In the earlier revision
none of the loop ideals moved the FER by more than the spread between runs,
and holding the AGC gain at its mean made the presence measure read absent
more often and lost more.

QPSK behaves as OQPSK did on the earlier loops. With ideal synchronization it
reaches 1e-2 at 3.85 dB (3.83 dB with the fixed-point decoder, ``python3
dv/sim/fer_model.py --mod QPSK --k 2 --ebn0 3.5:0.25:4.25 --frames 4000``).
The QPSK runs below come from the earlier revision of the model with four
acquisition blocks and have not been run again. At 4 dB the chain loses
nothing before the decoder, the presence measure never read absent inside a
stream, and the exact carrier phase alone brings the FER close to that of
ideal synchronization (0.005 there):

==================== ====================================
case at QPSK 4.0 dB  FER (before / decoder), phase RMS
==================== ====================================
specified loops      0.0147 (0 / 30), 5.0 degrees
presence             0.0152 (0 / 31), 5.0 degrees
carrier phase        0.0062 (0 / 13)
coarse word          0.0163 (0 / 34), 4.9 degrees
symbol timing        0.0151 (0 / 31), 5.0 degrees
header positions     0.1224 (4 / 253), 9.8 degrees
demapper scale       0.0157 (0 / 32), 5.0 degrees
AGC                  0.0137 (0 / 28), 4.8 degrees
all but presence     0.0046 (0 / 10)
==================== ====================================

The specified loops lost the lock three times in the 22 links and slipped
once. The header-position ideal loses far more, because it also takes away
the restart that a loss of lock gives the loops. In two of its links the
coarse word was held 0.29 % and 0.42 % of the symbol rate off, outside the
lock-in range of the phase loop's gear (0.21 %). The phase loop then slipped
a quarter turn in every slot to the end of the link, with both loops still
0.17 % and 0.13 % off after 100 frames. The block estimates, which see a
residual below their limit of 0.25 %, never sent the word back to
acquisition. With frame synchronization the same two links lost the lock
once each, acquired again and decoded nearly every later frame. Only the
loss of lock recovers such a link, which needs headers that fail or go
missing, so we count it as a weakness of the held word at 4 dB
(``--per-link`` prints each link's counts, its held word and its final
frequency).

At 4.15 dB, where the FER run of the small build measured BPSK 0.021 and
QPSK 0.0040 on about 1,000 frames each, the earlier revision of the chain
model gives 0.0150 (26 / 6) and 0.0082 (0 / 17).

The figures were produced by ``python3 dv/sim/loss_budget.py --mod <mod>
--cases <cases> --ebn0 <points> --links 22 --jobs 2 --seed 1``. A BPSK row of
nine cases took about 16 minutes at one point with two processes.
