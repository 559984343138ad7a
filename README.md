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
| decoder cycles per iteration, large / small | about 100 / 340 | @@ | `make run-dec_random` | @@ |
| decoder cycles per frame at 16 iterations, large / small | 2,115 / 8,460 | @@ | `make run-dec_random` | @@ |
| four ports of back-to-back frames at 16 iterations, 2,000 frames | no drop | @@ | `make sim BUILD=large TEST=throughput` | @@ |
| headers on their programmed sample | every frame | @@ | `make run-tb_launch_sweep` | @@ |
| arrival-time bias / RMS error at 8 dB, ±200 ppm, random delay, loop bandwidth 0.5% of the symbol rate | 1% / 3% of a symbol | @@ | `make sim BUILD=large TEST=range EBN0=8` | @@ |
| first good frame within eight frames at ±1% offset, 6 dB | 95% of 200 trials | @@ | `make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200` | @@ |
| FER 1e-2 against the model with ideal sync, OQPSK, small / large | within 0.3 dB | @@ | `make sim TEST=fer` | @@ |
| FER 1e-2 against the model with ideal sync, QPSK and BPSK | within 0.3 dB | @@ | `make sim TEST=fer MOD=QPSK` (and `MOD=BPSK`) | @@ |
| undetected frames (SYN_OK on a codeword not sent) per Eb/N0 | none set | @@ | `make sim TEST=fer` | @@ |
| regression, small / large | every test, apart from the known issues | @@ | `make test SEED=7` | @@ |
| first-frame and recovery tests at seeds 1 to 8, both builds | every run passes | @@ | `python3 dv/regress.py` | @@ |
| slipped frames after a cut, 300 trials per modulation and Eb/N0 | none delivered with SYN_OK and UNCONF clear | @@ | `make run-tb_rec_slip_cut SLIP_CUT_ARGS=+trials=300` | @@ |
| proofs of the encoder arbiter and the decoder job queue | every property | @@ | `make formal` | @@ |
| mutants caught | 30, at most two waived | @@ | `make mutants` | @@ |
| line / branch coverage, cover points | 90% / 90%, every bin | @@ | `make coverage` | @@ |
| clock, whole large build, synthesis estimate | 600 MHz | @@ | `make synth BUILD=large` | @@ |
| every unit after layout, slow and fast corners | every net routed, no router violation, no negative slack | @@ | `make pnr BUILD=small` | @@ |
| routed units equal to their RTL | 12 of 12 | @@ | `make pnr BUILD=small` | @@ |
| gate level, small build | every control output known after reset, one test | @@ | `make gate BUILD=small` | @@ |
| CI time | half an hour | @@ | `.ci/run` | @@ |

## Release status

@@RELEASE@@

## More

The interface specification, the design description, the verification plan
with its results and known issues, and the design review are in [doc/](doc/).
The register map for software is `include/cvt_regs.h`. The commands and
versions of the simulator, synthesis, the router and the equivalence checker
are kept in [tools/](tools/README.rst).
