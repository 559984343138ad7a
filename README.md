# Cavite-ISL

Cavite-ISL is a multi-port inter-satellite link modem for the baseband chip of a
formation-flying small-satellite cluster. Each port is a full-duplex link that
carries data frames and measures their launch and arrival times for two-way
ranging. The RTL is Verilog-2005 on one 600 MHz clock, the testbench is
SystemVerilog and the reference model is Python.

```
 s_axis_tx[p] --> cvt_txq <--> cvt_enc (shared)          cvt_tbase <-- pps_async
                    |  coded frames, launch times  <------'  time, compare channels
                    v
                  cvt_mod[p] ----------------------------------------------> dac_i/q[p]

 adc_strobe, adc_i/q[p] --> input registers (one strobe copy per unit half)
   --> cvt_rxfe --> cvt_cfc --> cvt_ffc --> cvt_tim --> cvt_fsync --> cvt_demap
                                                          ^  | stamps    | LLRs
                                        per-frame results |  v           v
                                           cvt_dec (shared): slots, job queue, core --> m_axis_rx
 s_axil <--> cvt_regs --> modes, enables, gains; counters and interrupts --> irq
```

## Features

- One to four full-duplex ports of BPSK, QPSK or OQPSK at 625 ksym/s to
  10 Msym/s, from 12-bit converters on a common 40 MS/s strobe.
- EG-LDPC(255,175) coding with one shared encoder and one shared layered
  min-sum decoder (up to 16 iterations, early termination on zero syndrome),
  bit-exact to the Python model.
- A continuous transmit stream on a fixed frame grid. Each frame's header
  leaves on its programmed sample, empty slots carry idle frames, and every
  stream ends with a closing header.
- Arrival timestamps of 64 bits and a 16-bit fraction of a sample, with status
  bits that mark frames whose rotation or arrival time is not confirmed.
- Per-port configuration over AXI4-Lite, shadowed and committed at frame
  boundaries, with counters, interrupts and a 1PPS capture.
- AXI4-Stream frame ingest per port and one decoded-packet stream. When the
  host stalls, whole packets are dropped and counted, and the receive chain
  never stalls.

## Builds

| build | ports | decoder lanes | make |
|---|---|---|---|
| small | 1 | 4 | `BUILD=small` |
| large | 4 | 16 | `BUILD=large` |

## Commands

| command | what it does |
|---|---|
| `make test BUILD=small SEED=7` | unit and top-level regression of one build |
| `make test BUILD=large SEED=7 REGRESS_SET=release` | the same with the tests of `dv/release_tests.txt`, which the release regression runs and CI does not |
| `make -s list-tests BUILD=small` | the names of the tests that `make test` runs |
| `make run-tb_smoke BUILD=small` | one test alone, by its name |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the encoder arbiter and the decoder job queue |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line and branch coverage and the test plan's cover points, over the tests that `dv/cov/left_out.txt` keeps |
| `make release-regress` | the coverage run over every test of both builds |
| `make tables` | checks the generated constant tables against their generators |
| `make sim TEST=range\|acq\|fer\|throughput ...` | measurement runs of the top-level testbench (options in `dv/tb/sim.mk`) |
| `make synth BUILD=large` | synthesis of the whole large build at the ASAP7 slow corner |
| `make pnr BUILD=small` | synthesis, layout and equivalence of the small build, unit by unit |
| `make top-timing BUILD=small` | after `make pnr`, timing of the whole small build from the routed units and the logic between them |
| `make top-layout BUILD=small` | after `make pnr`, layout of the small build's top with the routed units as blocks, and timing of the whole build from it |
| `make check-params` | each unit's layout parameters against its instance in the elaborated top |
| `make port-budgets`, `make check-budgets` | write, or check, the port budget table of `syn/cvt.sdc` from the elaborated connections and `syn/port_times.txt` |
| `make gate BUILD=small` | the synthesized small build from unknown state through reset, then `tb_smoke` and `tb_launch_one_ahead` |

For example, `make sim BUILD=large TEST=range EBN0=8 PPM=-180 DELAY=37.42`
prints the timestamp bias and RMS error against the plant's true delay, and
`make sim TEST=fer EBN0=3.5:0.25:5.5` prints the frame error rate next to the
model's.

`make pnr` lays the small build out unit by unit, `make top-timing` times
the whole small build from the routed units, and `make top-layout` lays out
the top around them. The verification plan (Layout,
equivalence and gate level) gives the port budgets and what each check
requires.

The reference model needs Python 3 with NumPy, SciPy and galois. `.ci/run`
installs them, then runs the tables check, lint, elab, the layout parameter
and port budget checks, the proofs, both regressions, the mutants and the coverage run with as many jobs as `nproc`
gives, and prints each step's wall and processor time.

## Measured results

Each row was measured at the commit it names. The RTL of ebbb8d6 and c522cc5
is that of the present tree; d8864ba lacks only the hold-off of the lock while
a restart of the loops is pending, and 86b7ac6 is release 1.0, whose decoder
RTL (`rtl/dec`) has not changed since.

| quantity | target | measured | make target | commit |
|---|---|---|---|---|
| decoder cycles per iteration, large / small | about 100 / 340 | 89 / 331 | `make run-dec_random` | 86b7ac6 |
| decoder cycles per frame at 16 iterations, large / small | 2,115 / 8,460 | 1,696 / 5,568 | `make run-dec_random` | 86b7ac6 |
| four ports of back-to-back frames at 16 iterations, 2,000 frames | no drop | met: 1,997 of 2,000 per port decoded (the first three come before lock), no overflow, no host drop | `make sim BUILD=large TEST=throughput JOBS=1` | c522cc5 |
| headers on their programmed sample | every frame | met: 450 frames in the small build | `make run-tb_launch_sweep BUILD=small` | aa18d1f |
| arrival-time bias / RMS error at 8 dB, ±200 ppm, random delay, loop bandwidth 0.5% of the symbol rate | 1% / 3% of a symbol | met: 0.002% / 1.71% over 5,391 stamps at -200, -180, 0 and +200 ppm (3 with TDRIFT left out), every port within | `make sim BUILD=large TEST=range EBN0=8 PPM=-200,-180,0,200 SEEDS=20` | c522cc5 |
| first good frame within eight frames at ±1% offset, 6 dB | 95% of 200 trials | met: 96.5% at +1%, 98.0% at -1% | `make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200` and `FOFF=-0.01` | c522cc5 |
| FER 1e-2 against the model with ideal sync, OQPSK, small / large | within 0.3 dB | met: 4.11 dB, 0.24 dB from the model's 3.86 dB / 4.16 dB, 0.29 dB | `make sim BUILD=small TEST=fer EBN0=3.75:0.25:4.5 FRAMES=2000` (and `BUILD=large`) | c522cc5 |
| FER 1e-2 against the model with ideal sync, QPSK, small / large | within 0.3 dB | met: 4.02 dB, 0.16 dB / 4.11 dB, 0.25 dB | `make sim BUILD=small TEST=fer MOD=QPSK EBN0=3.75:0.25:4.25 FRAMES=2000` (and `BUILD=large`) | c522cc5 / d8864ba |
| FER 1e-2 against the model with ideal sync, BPSK, small / large | within 0.3 dB | met: 3.98 dB, 0.11 dB / 3.95 dB, 0.09 dB | `make sim BUILD=small TEST=fer MOD=BPSK EBN0=3.75:0.25:4.25 FRAMES=2000` (and `BUILD=large`) | d8864ba |
| undetected frames (SYN_OK on a codeword not sent) per Eb/N0 | no target, stated as a rate | 1 in 12,003 frames at 3.75 dB; none in 12,013 at 4.0, 11,997 at 4.25 and 3,997 at 4.5 dB | the six FER runs above, together | c522cc5, d8864ba |
| regression, small / large | every test, apart from the known issues | 254 / 87 passed, 3 / 4 known issues | `make test BUILD=small SEED=7` (and `BUILD=large`), in `.ci/run` | aa18d1f |
| proofs of the encoder arbiter and the decoder job queue | every property | 5 of 5 proved | `make formal` | aa18d1f |
| mutants caught | 30, at most two waived | 28 killed, 2 waived | `make mutants` | aa18d1f |
| line / branch coverage, cover points | 90% / 90%, every bin | 98.4% / 98.8%, 55 of 55 (CI's set) | `make coverage` | aa18d1f |
| release regression, every test of both builds under coverage | every test, apart from the known issues | 449 of 481 pairs passed, 10 failed as known issues, 16 model pairs run no simulation; `tb_relock_long` cannot end within the two-hour limit per test under Verilator (known issue); the four random-start tests failed on a checker fault that aa18d1f mends, and pass there | `make release-regress` | c522cc5 |
| clock, whole large build, synthesis estimate | 600 MHz, no negative slack | missed by 47 ps (369,624 cells), latest path inside the phase loop's power stage | `make synth BUILD=large` | c522cc5 |
| every unit after layout, slow and fast corners, with its own port budgets | every net routed, no router violation, no negative slack | met by all twelve: worst setup 5.1 ps (`cvt_demap`, slow), worst hold 6.0 ps (`cvt_mod`, fast) | `make pnr BUILD=small` | ebbb8d6 |
| routed units equal to their RTL, each with its instance's parameters | 12 of 12 | 12 of 12 | `make pnr BUILD=small`, `make check-params` | ebbb8d6 |
| whole small build from the routed units, slow / fast corner | no negative slack | missed: setup -153.6 / +227.7 ps (register to register, from the receive port's active configuration into `cvt_fsync`), -100.0 ps from `rst` to `s_axil_bvalid`; hold -45.4 / -49.7 ps at the ADC input registers, which nothing repairs without a top layout | `make top-timing BUILD=small` | c522cc5 |
| layout of the small build's top around the routed units, slow / fast corner | every net routed, no router violation, no negative slack | missed: setup -220.6 / +155.9 ps (from `rst` to `s_axil_bvalid`; -210.4 ps register to register, the receive port's active configuration into `cvt_rxfe`); hold met, +68.6 / +4.9 ps; every net routed, 12 router violations at the edges of `cvt_cfc` and `cvt_ffc`; the units' supplies not connected | `make top-layout BUILD=small` | c522cc5 |
| gate level, small build | every control output known after reset, one test | met: 1,608 reset checks, `tb_smoke` and `tb_launch_one_ahead` pass (129,176 cells) | `make gate BUILD=small` | c522cc5 |
| CI time | 30 minutes on eight cores, 90 on two | met: 1,794 s on eight cores (11,575 s of processor time, with one other simulation running on the same cores for most of it), 4,284 s on two cores (8,233 s) | `.ci/run` | b0df3d1, aa18d1f |

## Release status

Release 1.0 is commit 86b7ac6. The present main is not a release. It mends
these defects of release 1.0: a locked port restarted its loops at the end of
a fade; the first frame in lock after a loss could carry an arrival time 0.14
symbol off with TDRIFT clear; a repeated frame with header copies in its
payload could hold a port in false locks past the recovery bound; a frame
failing the new-stream limit blocked the frame behind it, and after a refused
frame of another mode the limit counted from the last idle frame; a bar could
last three slots instead of four, and a commit from BPSK left the search, a
bar or a rival at positions past the shorter slot; and a restart cause in the
cycle of the verifying header let a port lock while its loops restarted. The
units are laid out with the parameters of their instances and with port
budgets that add up to the period, the logic between the units is timed, and
the top is laid out around them.

No frame delivered as good with wrong data by a mechanism of the design is
known. Two mechanisms of the frame format can still deliver wrong data with
good status, and both are stated as rates: the decoder can end on a codeword
that was not sent, and a BPSK frame slipped by half a turn at its start, with
the link cut right after it, is confirmed as its complement about once in 450
such events at 4 dB.

What keeps it from being a release, each in the verification plan's known
issues:

- The whole small build misses setup by 150 to 220 ps, in the timing of the
  routed units and in the layout of its top, on the fan-out of the receive
  port's configuration register and on the `rst` paths to the register
  interface. The top layout leaves router violations and unconnected unit
  supplies. The whole large build misses its clock by 47 ps in the synthesis
  estimate.
- In the simulator `cfc_offset`, `tb_fer_short` and `tb_rec_slip_last_frame`
  fail as known issues in the small build, and `tb_fer_short`,
  `tb_rules_decision_latency`, `tb_rec_slip_cut` and `tb_bpsk_gaps` in the
  large build. In `tb_rules_decision_latency` a BPSK noise window beside a
  header position, in a short gap, reaches the lock threshold more often than
  the specification's rate. None of them delivers a good frame with wrong
  data. Under Verilator's stimulus three frame sync unit tests fail as well,
  and `tb_relock_long` cannot end within the coverage run's two-hour limit.
- In the release test `tb_relock_long` (large build, simulator) one
  restart-path trial at OQPSK, F = 8 and +0.92% offset did not lock for 13
  slots after the signal returned, past the recovery bound of 12 slots. It
  was not traced.
- Two weaknesses could deliver a wrong arrival time with TDRIFT clear and
  were never seen: BPSK strobes settling about half a symbol off after a short
  gap, and a lock that outlives a cut while the returning signal's timing
  differs.

## More

The interface specification, the design description, the verification plan
with its results and known issues, and the design review are in [doc/](doc/).
The register map for software is `include/cvt_regs.h`. The commands and
versions of the simulator, synthesis, the router and the equivalence checker
are kept in [tools/](tools/README.rst).
