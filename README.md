# Cavite-ISL

Cavite-ISL is a multi-port inter-satellite link modem for the baseband chip of a
formation-flying small-satellite cluster. It has one to four full-duplex ports of
BPSK, QPSK or OQPSK at 625 ksym/s to 10 Msym/s, EG-LDPC(255,175) coding with a
shared layered min-sum decoder, and launch and arrival timestamps for two-way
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

## Builds

| build | ports | decoder lanes | make |
|---|---|---|---|
| small | 1 | 4 | `BUILD=small` |
| large | 4 | 16 | `BUILD=large` |

## Using it

| command | what it does |
|---|---|
| `make test BUILD=small SEED=7` | unit and top-level regression of one build |
| `make test BUILD=large SEED=7 REGRESS_SET=release` | the same with the tests of `dv/release_tests.txt`, which the release regression runs and CI does not |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the encoder arbiter and the decoder job queue |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, in Verilator over the tests that `dv/cov/left_out.txt` keeps (ranked by `dv/cov/rank.py` from a run of every test) |
| `make release-regress` | the coverage run over every test of both builds, those of `dv/release_tests.txt` and `dv/cov/left_out.txt` included |
| `make dec-planted-saturation BUILD=small` | a deliberate test bug on a copy of the tree, caught by the decoder state check |
| `make pnr BUILD=small` | synthesis, layout and equivalence of the small build, unit by unit |
| `make gate BUILD=small` | the synthesized small build from unknown state through reset, then `tb_smoke` and `tb_launch_one_ahead` with the bus checkers bound |
| `make synth BUILD=large` | synthesis of the whole large build at the ASAP7 slow corner |
| `make sim TEST=range\|acq\|fer\|throughput ...` | measurement runs of the top-level testbench (`dv/tb/sim.mk`) |

`.ci/run` runs the tables check, lint, elab, the proofs, both regressions, the
mutants and the coverage run, with as many jobs as `nproc` gives, and prints
each step's wall and processor time. The large build's regression in CI keeps
the tests in which its ports meet or that need its sixteen lanes, and the
release regression runs the rest (`doc/verification.rst` says which run where). The whole small build synthesizes to about 120,000
cells, so `make pnr BUILD=small` lays it out unit by unit: each of the twelve
unit modules is synthesized, placed and routed as its own top from one config
(`syn/config.mk`) and one SDC (`syn/cvt.sdc`).

Python 3 with NumPy, SciPy and galois runs the reference model (`.ci/run`
installs them). The commands of the simulator and of synthesis are kept in
[tools/](tools/README.rst).

## Documents

- `doc/interface.rst`: ports, registers, packets, frames, launch and arrival
- `doc/design.rst`: the microarchitecture unit by unit
- `doc/verification.rst`: the test plan, the results and the known issues
- `doc/design_review.rst`: the review cases and their tests
- `include/cvt_regs.h`: the register map for software

## Status and measured results

Every unit is built at its final microarchitecture, and both builds pass their
regressions (apart from the known issues) with the bit-exact model checks of
the encoder, demapper and decoder. Every stream ends with a closing header, so
the last frame of a stream is confirmed like any other, and a frame that no
header confirmed is delivered with UNCONF set. A frame whose arrival time the
receiver cannot vouch for, because its timing loop was off its settling level
or its OQPSK slip detector unsteady while the frame was received, is delivered
with TDRIFT set, and the arrival-time bound holds for the others. A header
confirms the frame before it only when its soft correlation with the header
found reaches a share of that frame's payload level, so noise after a cut in
the link does not confirm a frame. The figures below were measured at `SEED=7`
on commits 2472bfd, 209f267 and 5571513, whose RTL is the RTL as committed
(the commits between and after them change tests, test lists, the layout's
proof split and documents only).

| quantity | target | measured | make target |
|---|---|---|---|
| decoder cycles per iteration, large / small | about 100 / 340 | 89 / 331 | `make test` (`dec_rate`) |
| decoder cycles per frame at 16 iterations, large / small | 2,115 / 8,460 | 1,696 / 5,568 | `make test` (`dec_rate`) |
| four ports back to back, 16 iterations, 2,000 frames | no drop | 1,997 of 2,000 packets per port (the first three arrive before lock), no RX_OVERFLOW and no DEC_HOSTDROP | `make sim TEST=throughput BUILD=large JOBS=1` |
| every header on its programmed sample | every frame | 450 frames per build, every event phase against the strobe, all on their samples | `make test` (`tb_launch_sweep`; the large build's in the release set) |
| first good frame within eight frames at +1% / -1%, 6 dB, OQPSK | 95% of 200 | met: 97.5% / 99.0% (most at frame 4) | `make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200` (and `FOFF=-0.01`) |
| timestamp bias / RMS at 8 dB, -200 to +200 ppm, 20 random delays each, four ports | 1% / 3% of a symbol | met: 0.010% / 1.72% over 5,407 stamps, every port and ppm value met; 5 further stamps carried TDRIFT and were left out | `make sim BUILD=large TEST=range EBN0=8 PPM=-200,-180,0,200 SEEDS=20` |
| FER 1e-2 against the model with ideal sync, OQPSK, small build | within 0.3 dB | met: 1e-2 at 4.10 dB against the model's 3.86 dB, a gap of 0.24 dB, with about 4,000 frames at 4.0 and 4.25 dB from two runs merged (the half of the second run that repeats the first run's links is left out); the first run alone gave 4.20 dB (0.33 dB) | `make sim BUILD=small TEST=fer EBN0=3.75:0.25:4.5 FRAMES=2000` and `EBN0=4.0:0.25:4.25 FRAMES=4000`, merged by `dv/tb/fer_table.py` |
| FER 1e-2 against the model with ideal sync, OQPSK, large build | within 0.3 dB | met: 1e-2 at 4.12 dB against the model's 3.86 dB, a gap of 0.26 dB (about 2,000 frames a point from 3.75 to 4.5 dB) | `make sim BUILD=large TEST=fer EBN0=3.75:0.25:4.5 FRAMES=2000` |
| FER 1e-2 against the model with ideal sync, QPSK and BPSK | within 0.3 dB | small build: QPSK 4.14 dB (gap 0.27 dB) and BPSK 4.05 dB (gap 0.19 dB); large build: QPSK 4.15 dB (gap 0.29 dB) and BPSK 3.98 dB (gap 0.11 dB); the model reaches 1e-2 at 3.86 dB (about 2,000 frames a point at 3.75, 4.0 and 4.25 dB) | `make sim BUILD=small TEST=fer MOD=QPSK EBN0=3.75:0.25:4.25 FRAMES=2000` (and `MOD=BPSK`, and `BUILD=large`) |
| clock, whole large build, synthesis estimate | 600 MHz with 100 ps to spare | missed by 24 ps (358,386 cells), on a path inside the timing unit's multiplier whose RTL did not change; the run before the signal test met with 0 ps to spare (best figure 7 ps, on earlier RTL) | `make synth BUILD=large` |
| clock, every unit after layout, slow and fast corners | no negative slack | met; worst setup 22.5 ps (`cvt_cfc`, slow), worst hold 7.2 ps (`cvt_mod`, fast); every net routed, no router violation; `cvt_fsync`, the one unit whose RTL changed, was laid out again (worst setup 54.8 ps, hold 10.1 ps) | `make pnr BUILD=small` (unit by unit) |
| routed units proved equal to the RTL | 12 | 12, no unknown value of the RTL left free (the coarse frequency unit in five proofs, the frame synchronizer in three); `cvt_fsync` proved again | `make pnr BUILD=small` (unit by unit) |
| gate level, small build | known control outputs after reset, one test | 1,608 reset checks, `tb_smoke` and `tb_launch_one_ahead` pass with the bus checkers (126,375 cells) | `make gate BUILD=small` |
| line / branch coverage, test plan's cover points | 90% / 90%, every bin | 97.7% / 97.9%, every one of the 55 bins hit, from the 20 tests that the ranked list keeps and the unit tests added since (commit 5571513, in `.ci/run`); `make release-regress` was not run on this RTL | `make coverage` |
| CI on eight cores / two cores | 30 / 90 minutes | eight cores: 885 s (15 minutes) on commit 5571513, with about 5,360 s of processor time, other runs loading the machine; two cores: 37 minutes on commit 8b013cb, not measured again | `.ci/run` |

## Release

This is not release 1.0. Four paths to a frame delivered as good with wrong
data remain known. A BPSK frame whose first symbols slipped by half a turn,
with the link cut right after it, is confirmed by noise about once in 450 such
events at 4 dB, by a study of the signal test; none was seen at 8 dB or for
QPSK. The decoder can end on a codeword that was not sent, which the syndrome
cannot show and the frame format has no other check for: once in the FER runs
at 3.75 dB and once in the seed sweep on a frame with 80 bits turned, the RTL
matching the model's decoder both times. Near half a symbol off the BPSK
timing detector can read settled, so a first frame after a gap could carry a
wrong arrival time without TDRIFT; this is known by reasoning and was not seen.
A frame whose signal returns just before its header, after a cut, was once
stamped 0.108 of a symbol off without TDRIFT on RTL with the same timing
logic. The whole large build misses the clock by 24 ps in the synthesis estimate,
where 100 ps of spare are asked. The known issues of `doc/verification.rst`
list these and the rest.
