Decoder
=======

``cvt_dec`` is the LDPC decoder that all ports share. Each port writes its
frames of channel LLRs into two slots of its own, a finished frame becomes a
job in a single queue, and one core decodes the jobs in arrival order with
layered min-sum over the 80 rows of the cyclic parity-check matrix. Every
decoded frame leaves as a 12-word packet through an output FIFO, and when the
host does not keep up whole packets are dropped and counted, so the core never
waits.

============================ ===========================================================
module                       contents
============================ ===========================================================
``cvt_dec``                  top level, wiring only
``cvt_dec_slots``            slot states, metadata, one LLR RAM per port, sequence numbers
``cvt_dec_jobq``             job queue, up to NUM_PORTS pushes per cycle
``cvt_dec_core``             job sequencer, message RAM, load and iteration control
``cvt_dec_post``             posterior store (255 rotating registers)
``cvt_dec_rows``             row pipeline: Q, minima, scaling, deltas
``cvt_dec_syndrome``         syndrome of the hard decisions over rows 0 to 79
``cvt_dec_out``              packet writer, output FIFO, decoder events
============================ ===========================================================

Arithmetic
----------

The core, and the reference model's fixed-point decoder given the same K, are
bit-exact to this description. A channel LLR ``L[v]``, v = 0..254, is a 7-bit
code from -63 to 63 with one fractional bit. Index 255, the appended zero bit,
is written into the slot but never read. The posterior ``P[v]`` is 9 bits wide,
saturates at -255 and 255, and starts as ``L[v]``. Each row r keeps its
check-to-variable messages in compressed form:

========= ====== ================================================
field     bits   meaning
========= ====== ================================================
m1s       6      scaled smallest magnitude
m2s       6      scaled second smallest magnitude
idx       4      column index j of the smallest magnitude
sgn       16     sign of each message, 1 for negative
========= ====== ================================================

All fields are zero at the start of a job. The message of column j is
``R[j] = (sgn[j] ? -1 : +1) * (j == idx ? m2s : m1s)``. Row r connects the
columns ``col_j = (c_j + r) mod 255``, j = 0..15, with ``c_j`` the column table
of the interface specification (Coding). Processing row r takes ``R_old`` from
the stored message and ``P_read`` from the posterior store, and then:

* ``Q_j = P_read[col_j] - R_old[j]``, exact in 10 bits,
* ``q_j = (Q_j < 0)`` and ``a_j = min(|Q_j|, 63)``,
* ``min1`` is the smallest ``a_j``, ``idx`` the least j with ``a_j = min1``,
  and ``min2`` the smallest ``a_j`` over the other j,
* ``s`` is the XOR of all ``q_j``,
* ``m1s = (3 * min1) >> 2``, ``m2s = (3 * min2) >> 2``, ``sgn[j] = s XOR q_j``,
* the write-back is ``P[col_j] <- sat255(P_current[col_j] + R_new[j] - R_old[j])``.

For example, ``a = (5, 3, 3, 9, ...)`` with every other ``a_j`` above 9 gives
min1 = 3, idx = 1, min2 = 3 and m1s = m2s = 2.

Schedule and K
~~~~~~~~~~~~~~

An iteration runs rows 0 to 79 in order. The posterior that row r reads holds
every write-back of earlier iterations and of rows 0 to r-1-K of the current
one, and none of rows r-K to r-1. Write-backs are applied in row order, each to
the current posterior, so an update is never lost even when two rows in flight
share a column.

============ =========== ===================== ====
build        NUM_LANES   cycles per row        K
============ =========== ===================== ====
large        16          1                     6
small        4           4                     2
============ =========== ===================== ====

Hard decisions are 1 where ``P < 0`` (``L < 0`` for the channel decisions).
The syndrome covers rows 0 to 79. It is checked on the channel decisions before
the first iteration and on the posterior decisions after iteration i (counted
from 1). With early termination a zero syndrome ends the job with 0 or i
iterations, and otherwise the job runs MAX_ITER iterations. SYN_OK is 1 when
the last syndrome checked is zero. The payload is the hard decisions of
``P[0..174]``.

Core
----

Posterior store
~~~~~~~~~~~~~~~

The rows are cyclic shifts of one another, so we rotate the store instead of
addressing it. Position p of ``cvt_dec_post`` holds column ``(p + offset) mod
255``, every row rotates the store by one position, and the offset is r while
row r is read, so the 16 lanes read the fixed positions ``c_j``. The small
build picks one of four fixed positions per lane.

A write-back lands K rows after the read, with a rotation. Column ``c_j + r``
then sits at position ``c_j - K`` and is written to ``c_j - K - 1`` on its way
through the rotation, by one adder with saturation per lane that takes the
current register value. Two rows in flight share at most one column, and the
later write-back adds its delta to a register that already holds the earlier
one, so nothing stalls and nothing is lost.

After row 79 the core runs K drain rows, which rotate the store but process
nothing, so that the last write-backs land. A single jump cycle then moves
every register by 175 - K positions (169 in the large build, 173 in the small)
to bring the offset back to zero, where the syndrome and the payload are taken.
The rotate and jump enables reach all 2,295 posterior flops, so the sequencer
registers them a cycle ahead. Loading shares the rotation. The slot is read
from index 0 to 254, one LLR per cycle, each entering at position 254, so after
255 cycles ``P[v] = L[v]``. The message RAM is cleared during the first 81
cycles of the load.

Row pipeline
~~~~~~~~~~~~

``cvt_dec_rows`` takes NUM_LANES columns per cycle. Stage 1 is the cycle in
which the row reads the posterior store, and the message RAM (``cvt_ram_1r1w``,
80 x 32 bits) is read one cycle earlier.

======= =============================================================== ========================
stage   large build (one row per cycle)                                 small build (four cycles)
======= =============================================================== ========================
1       ``R_old`` from the message, ``Q = P - R_old``                   ``R_old`` and P of the
                                                                        group's 4 columns selected
1a      (none)                                                          ``Q = P - R_old``
2       ``|Q|`` clamped to 63, sign                                     the same
3       two tree levels, 16 values to 4 nodes                           two levels, 4 to 1
4       two tree levels, 4 nodes to the row's minima                    merge into the row's
                                                                        running minima
5       scale by 0.75, XOR of signs, new message written to the RAM     the same, once a row
6       16 deltas ``R_new - R_old``                                     the same
W       write-back with the next rotation                               waits for the rotation
                                                                        at the end of row r + 2
======= =============================================================== ========================

A tree node carries (min1, min2, idx), and two nodes merge with two 6-bit
compares and a select, the lower column indices winning ties. Two levels per
stage keep each stage near one 32-bit add, the budget of a 600 MHz cycle at the
ASAP7 slow corner. The small build's groups arrive in column order, so the same
merge builds the row's minima over four cycles, and its group multiplexer has a
register of its own (stage 1a) because the multiplexer and the subtraction
together were too slow.

K = ceil(D / G) for a delta ready D cycles after the row's last read and G
cycles per row. In the large build the delta is ready six cycles after the
read, at the next rotation, so K = 6. In the small build the last group is
read in the row's fourth cycle and its delta is ready seven cycles later, in
the middle of row r + 2, and waits for the rotation at the end of that row, so
K = 2. A write-back is committed only at the end of a row, so every group of a
row sees the same posterior.

Sequencer and budget
~~~~~~~~~~~~~~~~~~~~

``cvt_dec_core`` runs one job at a time.

========== =================================================================== ===============
state      work                                                                cycles
========== =================================================================== ===============
IDLE       take the job at the queue head, copy its slot metadata              1
LOAD       read LLRs 0 to 254, clear the message RAM                           255
TAIL       last LLR enters the store, slot released                            1
CHECK      syndrome registered                                                 1
DECIDE     end the job or start an iteration, read row 0's message             1
ROWS       80 rows and K drain rows                                            (80 + K) x 16 / NUM_LANES
JUMP       offset back to zero, iteration counted                              1
FINISH     result to the packet writer                                         1
========== =================================================================== ===============

An iteration is ROWS, JUMP, CHECK and DECIDE. A job of n iterations takes
``260 + n (3 + (80 + K) 16 / NUM_LANES)`` cycles from the take to FINISH, and
the packet writer needs 12 more, while the core already takes the next job. A
port delivers a frame every 8,460 cycles, which sets the budgets below at
16 iterations. ``dec_random`` checks them from the take to the last packet
word written, and the verification plan (Results) gives the measured cycles.

========= ========================= =========================
build     cycles per iteration      cycles per frame
          (budget)                  (budget)
========= ========================= =========================
large     100                       2,115
small     340                       8,460
========= ========================= =========================

LLR slots, job queue and output
-------------------------------

Each port has two slots in one ``cvt_ram_1r1w`` of 512 x 7 bits, the slot
index being the top address bit. The metadata (arrival time, TSET, MOD,
MAX_ITER, ET and sequence number from the header, the EVM sums, UNCONF and
TDRIFT from the frame end) sit in registers. A slot is free, filling, queued or
decoding.

* ``llr_start`` with the receive half enabled takes the lower free slot and
  captures the header metadata. It always takes the port's next sequence
  number. With no slot free the frame is dropped, ``ev_overflow`` pulses one
  cycle later, and its writes and ``llr_done`` are ignored.
* ``llr_valid`` writes ``llr_value`` at ``llr_index`` into the filling slot.
* ``llr_done`` queues the filling slot, captures the EVM sums, ``llr_unconf``
  and ``llr_drift``, and pushes a job (port, slot). ``ev_unconf`` pulses one
  cycle later when UNCONF is set.
* ``llr_abort``, a low ``rx_enable``, or a new ``llr_start`` while a slot is
  still filling releases that slot, and the new header can take it in the same
  cycle. A frame whose ``llr_done`` meets the next ``llr_start`` is queued.
* A queued slot stays queued until the core takes its job, so a complete frame
  is always decoded. The core copies the metadata at the take and frees the
  slot at the end of the load, so the next frame can fill it during decoding.
  The sequence counters are cleared only by ``rst``.

``cvt_dec_jobq`` is a ring of 2 x NUM_PORTS entries of (port, slot). The pushes
of one cycle get consecutive entries in port order. Each port has two slots and
a slot holds at most one job, so the queue never overflows.

When a job finishes, ``cvt_dec_out`` checks the level of its FIFO (``cvt_fifo``,
48 words of 35 bits, four packets). With at least 12 words free the packet is
written one word per cycle in the layout of the interface specification
(Decoded packet), and otherwise it is dropped. The FIFO only drains while the
packet is written, so it never fills under the writer. One cycle after FINISH,
on the job's port, ``ev_decoded`` pulses for every job, ``ev_synfail`` for SYN_OK
= 0 and ``ev_hostdrop`` for a dropped packet.

Verification
------------

``tb_dec`` (``dv/unit/dec``) drives the decoder's ports directly. It builds
codewords from random payloads with the encoder's mask table, maps them to
BPSK, adds noise at Eb/N0 from 1 to 6 dB and quantizes ``round(2 x LLR)`` to
-63..63. It also sends saturated frames (every LLR at +-63 with up to 24 of the
wrong sign), erased frames and frames of random codes, with MAX_ITER from 1 to
16 and ET on and off. The testbench checks the packet format, the metadata and
the sequence numbers against its scoreboard, which follows each frame from the
header to a packet, a host drop, an overflow, an abandon or a reset.
``dv/model/check_dec.py`` decodes every job with the model at the build's K and
compares the payload, the iteration count and SYN_OK, and compares the
posterior store and the message RAM after the load and after every iteration.
The state comparison matters, because a posterior that saturated at 254
instead of 255 would decode the same bits, with Q clamped to 63 far below.

============== ======================================================================================
test           content
============== ======================================================================================
dec_random     120 (small) or 240 (large) random frames, random backpressure, no drop allowed,
               budgets checked
dec_jobq       every port finishes a frame in the same cycle, 24 rounds, while the host stalls and
               resumes at random
dec_slots      aborts and receive disables at random points, then two frames per port that must both
               find a slot, then frames faster than the decoder, so slots are reused during decoding
               and some overflow
dec_reset      four resets in traffic, each followed by a header on every port in the first cycle
               after it
dec_rate       every port sends a frame every 8,448 cycles in step, MAX_ITER 16 and ET off, 12 frames
               a port, none dropped
============== ======================================================================================

Each test runs on both builds. The bound checkers assert the slot state
changes, the queue's capacity and order, the write-back timing (every delta
rides a rotation, none is overwritten, the pipeline is empty at the jump), the
AXI4-Stream rules and whole packets, that the queued slots equal the queue
level, and that a slot is decoding exactly while the core loads.

The job queue also has a formal proof (``dv/formal/dec_jobq``), whose
properties the verification plan (Formal proofs) lists.
