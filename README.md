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
| `make gate BUILD=small` | the synthesized small build from unknown state through reset, then `tb_smoke` and `tb_launch_one_ahead` |

For example, `make sim BUILD=large TEST=range EBN0=8 PPM=-180 DELAY=37.42`
prints the timestamp bias and RMS error against the plant's true delay, and
`make sim TEST=fer EBN0=3.5:0.25:5.5` prints the frame error rate next to the
model's.

The small build synthesizes to far more than 40,000 cells, so `make pnr` lays
it out unit by unit. Each of the twelve unit modules is its own top, built
from one config (`syn/config.mk`) and one SDC (`syn/cvt.sdc`).

The reference model needs Python 3 with NumPy, SciPy and galois. `.ci/run`
installs them, then runs the tables check, lint, elab, the proofs, both
regressions, the mutants and the coverage run with as many jobs as `nproc`
gives, and prints each step's wall and processor time.

## Measured results

| quantity | target | measured | make target | commit |
|---|---|---|---|---|
| decoder cycles per iteration, large / small | about 100 / 340 | 89 / 331 | `make run-dec_random` | 86b7ac6 |
| decoder cycles per frame at 16 iterations, large / small | 2,115 / 8,460 | 1,696 / 5,568 | `make run-dec_random` | 86b7ac6 |
| four ports of back-to-back frames at 16 iterations, 2,000 frames | no drop | met: 1,997 of 2,000 per port decoded (the first three come before lock), no overflow, no host drop | `make sim BUILD=large TEST=throughput JOBS=1` | 86b7ac6 |
| headers on their programmed sample | every frame | met: 450 frames in the small build, 270 in the large | `make run-tb_launch_sweep BUILD=small`, and the large build in `make release-regress` | 86b7ac6 |
| arrival-time bias / RMS error at 8 dB, ±200 ppm, random delay, loop bandwidth 0.5% of the symbol rate | 1% / 3% of a symbol | met: 0.010% / 1.72% over 5,407 stamps at -200, -180, 0 and +200 ppm, every port within | `make sim BUILD=large TEST=range EBN0=8 PPM=-200,-180,0,200 SEEDS=20` | 86b7ac6 |
| first good frame within eight frames at ±1% offset, 6 dB | 95% of 200 trials | met: 97.5% at +1%, 99.0% at -1% | `make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200` and `FOFF=-0.01` | 86b7ac6 |
| FER 1e-2 against the model with ideal sync, OQPSK, small / large | within 0.3 dB | small missed: 4.20 dB, 0.33 dB from the model's 3.86 dB; large met: 4.12 dB, 0.26 dB | `make sim BUILD=small TEST=fer EBN0=3.75:0.25:4.5 FRAMES=2000` (and `BUILD=large`) | 86b7ac6 |
| FER 1e-2 against the model with ideal sync, QPSK and BPSK | within 0.3 dB | met: QPSK 0.27 / 0.29 dB, BPSK 0.19 / 0.11 dB (small / large) | `make sim BUILD=small TEST=fer MOD=QPSK EBN0=3.75:0.25:4.25 FRAMES=2000` (and `MOD=BPSK`, `BUILD=large`) | 86b7ac6 |
| undetected frames (SYN_OK on a codeword not sent) per Eb/N0 | no target, stated as a rate | 1 in 12,004 frames at 3.75 dB; none in 11,998 at 4.0, 12,025 at 4.25 and 3,994 at 4.5 dB | the six FER runs above, together | 86b7ac6 |
| regression, small / large | every test, apart from the known issues | 213 / 59 passed, 2 / 0 known issues | `make test BUILD=small SEED=7` (and `BUILD=large`), in `.ci/run` | 86b7ac6 |
| first-frame and recovery tests at seeds 1 to 8, both builds | every run passes | missed: 140 of 144 / 167 of 176 (known issues) | `python3 dv/regress.py --build B --set release --seed N TESTS` (the verification plan's Results) | 86b7ac6 |
| slipped frames after a cut, 300 trials per modulation and Eb/N0 | none delivered with SYN_OK and UNCONF clear | met in both builds, no good frame at 8 dB beyond the arrival bound | `make run-tb_rec_slip_cut SLIP_CUT_ARGS=+trials=300` | 86b7ac6 |
| proofs of the encoder arbiter and the decoder job queue | every property | 5 of 5 proved | `make formal` | 86b7ac6 |
| mutants caught | 30, at most two waived | 28 killed, 2 waived | `make mutants` | 86b7ac6 |
| line / branch coverage, cover points | 90% / 90%, every bin | 97.8% / 97.9%, 55 of 55 (98.9% / 99.1% over every test) | `make coverage` (and `make release-regress`) | 86b7ac6 |
| clock, whole large build, synthesis estimate | 600 MHz, no negative slack | missed by 24 ps (359,321 cells) | `make synth BUILD=large` | 86b7ac6 |
| every unit after layout, slow and fast corners | every net routed, no router violation, no negative slack | met: worst setup 22.3 ps, worst hold 7.2 ps | `make pnr BUILD=small` | 86b7ac6 |
| routed units equal to their RTL | 12 of 12 | 12 of 12 | `make pnr BUILD=small` | 86b7ac6 |
| gate level, small build | every control output known after reset, one test | met: 1,608 reset checks, two tests pass | `make gate BUILD=small` | 86b7ac6 |
| CI time | 30 minutes on eight cores, 90 on two | 824 s on eight cores (2,851 s of processor time, other runs loading the machine); 1,122 s on two cores (`taskset -c 0,1`) | `.ci/run` | 86b7ac6 |

## Release status

This is release 1.0, on commit 86b7ac6. Every feature of the requirements is
built, and the release runs of that commit found no frame delivered as good
with wrong data by a mechanism of the design, and no hang. Two mechanisms of
the frame format can still deliver wrong data with good status, and both are
stated as rates. The decoder can end on a codeword that was not sent (once in
about 40,000 frames of the FER runs, at 3.75 dB, and once on a test frame with
80 bits turned, the RTL ending on the model decoder's word both times). A BPSK
frame slipped by half a turn at its start, with the link cut right after it,
is confirmed as its complement about once in 450 such events at 4 dB (once in
the seed sweep, none in the 300-trial runs).

The release carries these known misses, each in the verification plan's known
issues:

- The whole large build misses its clock by 24 ps in the synthesis estimate
  after two rounds of restaging. Every unit meets both corners after its own
  layout.
- The small build's OQPSK FER reaches 1e-2 0.33 dB from the model, against
  0.3 dB. The large build and the QPSK and BPSK runs meet the target.
- 13 of the 320 seed-sweep runs fail, with lost or late frames, UNCONF on a
  good frame, a loss of lock after one failed frame and the two rates above.
- `make release-regress` passed 371 tests and failed 11 under Verilator that
  pass in the simulator. Five of them were checker and testbench defects,
  fixed after the release commit, and the other six are listed as known
  issues (four of them testbench defects of the same kind).
- `make sim TEST=fer` exits with an error when a frame ends on another
  codeword, although it prints its table.

The README's example commands were run as typed on the release commit. `make
test BUILD=small SEED=7` passed 213 tests with the 2 known issues, the range
run at 37.42 samples and -180 ppm printed a bias of 0.07% and an RMS error of
1.72% of a symbol, the acquisition run printed the frames each trial needed,
`make sim TEST=fer EBN0=3.5:0.25:5.5` printed the FER beside the model's (with
its default 1,000 frames a point the crossing came out at 4.35 dB), and `make
synth BUILD=large` and `make pnr BUILD=small` gave the figures above.

## More

The interface specification, the design description, the verification plan
with its results and known issues, and the design review are in [doc/](doc/).
The register map for software is `include/cvt_regs.h`. The commands and
versions of the simulator, synthesis, the router and the equivalence checker
are kept in [tools/](tools/README.rst).
