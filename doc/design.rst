Cavite-ISL design description
=============================

Cavite-ISL is one synchronous block on ``clk``. Each port has its own modulator
and its own receive chain, and all ports share the time base, the LDPC encoder,
the layered decoder and the register file. The converters present a sample on a
common strobe every 15 cycles, so every per-sample unit has 15 cycles of its own
to work through a sample, and we fold the filters and loops over them.

Units
-----

============ ========== ===================================================================
unit         instances  work
============ ========== ===================================================================
cvt_regs     1          AXI4-Lite registers, committed configuration, counters, interrupts
cvt_tbase    1          64-bit sample counter, time set, 1PPS capture, one compare channel per port
cvt_txq      1          transmit packet ingest, refusal at ingest, encoder arbitration, launch queues
cvt_enc      1          shared encoder, one parity bit per cycle
cvt_mod      per port   stream control, whitening, mapping, shaping, halfband interpolation
cvt_rxfe     per port   halfband decimation, DC removal, AGC, matched filter
cvt_cfc      per port   fourth-power coarse frequency estimate, NCO and derotator
cvt_ffc      per port   fourth-power phase-locked loop
cvt_tim      per port   zero-crossing timing loop, Farrow interpolator, OQPSK alignment
cvt_fsync    per port   header correlators, lock states, ambiguity resolution, timestamps, EVM
cvt_demap    per port   soft demapping to (5,1) LLRs, de-whitening
cvt_dec      1          LLR slots, job queue, layered min-sum core, output packets
============ ========== ===================================================================

The per-port receive units sit in ``cvt_rx_port``, which also holds the receive
half's active configuration. A newly committed mode is taken at the end of a
frame, or at once while the chain is not locked, so a frame is never demodulated
under two modes.

Time tags
---------

Every receive sample carries a tag, the low 32 bits of the time-base count of the
ADC sample it stands for. Each stage takes its own group delay out of the tag as
it goes, so the tag of a matched-filter output is the ADC-pin time of the signal
instant at its centre, and the interpolator's tag and fraction give the ADC-pin
time of an interpolant directly. The frame synchronizer extends the tag of the
header's in-phase interpolant to 64 bits against the current count. There is no
latency to add up by hand, which is what keeps the timestamps honest when a stage
changes.

Builds and budgets
------------------

============================== =========== ===========
quantity                       small       large
============================== =========== ===========
ports                          1           4
decoder edge lanes             4           16
decoder cycles per frame       8,460       2,115
cycles per converter sample    15          15
============================== =========== ===========

Storage
-------

All arrays are below 4,096 bits, so the RAM wrappers hold registers and no
macro is used.

.. include:: design/regs.rst

.. include:: design/tx_control.rst

.. include:: design/filters.rst

.. include:: design/sync.rst

.. include:: design/rx_back.rst

.. include:: design/decoder.rst
