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

 adc_i/q[p] --> cvt_rxfe --> cvt_cfc --> cvt_ffc --> cvt_tim --> cvt_fsync --> cvt_demap
                                                                   | stamps     | LLRs
                                                                   v            v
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
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the encoder arbiter and the decoder job queue |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line and branch coverage of the RTL in Verilator over the same tests |
| `make pnr BUILD=small` | synthesis, layout and equivalence of the small build, unit by unit |
| `make synth BUILD=large` | synthesis at the ASAP7 slow corner |
| `make sim TEST=range\|acq\|fer ...` | measurement runs of the top-level testbench |

The whole small build synthesizes to about 118,000 cells, so `make pnr BUILD=small`
lays it out unit by unit: each of the twelve unit modules is synthesized, placed
and routed as its own top from one config (`syn/config.mk`) and one SDC
(`syn/cvt.sdc`).

Python 3 with NumPy, SciPy and galois runs the reference model (`.ci/run`
installs them). The commands of the simulator and of synthesis are kept in
[tools/](tools/README.rst).

## Documents

- `doc/interface.rst`: ports, registers, packets, frames, launch and arrival
- `doc/design.rst`: the microarchitecture unit by unit
- `doc/verification.rst`: the test plan and the known issues
- `doc/design_review.rst`: the review cases and their tests
- `include/cvt_regs.h`: the register map for software

## Status and measured results

Every unit is built at its final microarchitecture, and the small and large
builds pass their regressions (`make test`, unit and top-level tests with the
bit-exact model checks of the encoder, demapper and decoder). The receive
chain's acquisition and frame error rate still miss their targets; the
known-issues list in `doc/verification.rst` gives the details.

| quantity | target | measured | make target |
|---|---|---|---|
| decoder cycles per iteration, large / small | about 100 / 340 | 89 / 331 | `make test` (`dec_rate`, `dec_random`) |
| decoder cycles per frame at 16 iterations, large / small | 2,115 / 8,460 | 1,696 / 5,568 | `make test` (`dec_rate`) |
| four ports back to back, 16 iterations, 2,000 frames | no drop | no drop | `make sim TEST=throughput BUILD=large` |
| first good frame within eight frames at +1%, 6 dB | 95% of 200 | 64% | `make sim TEST=acq BUILD=large FOFF=0.01 SEEDS=200` |
| timestamp bias / RMS at 8 dB, -180 ppm, OQPSK | 1% / 3% of a symbol | 0.14% / 1.30% | `make sim TEST=range BUILD=large EBN0=8 PPM=-180 DELAY=37.42` |
| FER at 1e-2 against the model with ideal sync | within 0.3 dB | missed (FER 0.07 to 1 up to 5.5 dB) | `make sim TEST=fer EBN0=3.5:0.25:5.5` |
| clock, whole large build, synthesis estimate | 600 MHz | missed by 139 ps, 336,915 cells (paths from `rst` through the reset tree) | `make synth BUILD=large` |
| clock, every unit after layout, slow and fast corners | no negative slack | met, no router violation | `make pnr BUILD=small` |
| routed units proved equal to the RTL | 12 | 11 (one without an answer) | `make pnr BUILD=small` |
| line / branch coverage | 90% / 90% | 95.6% / 96.5% over 69 tests | `make coverage` |

The layouts, the coverage, the throughput and the FER were measured before the
last changes to the receive chain's acquisition (the restart on a signal step and
the pipelined stamp, gain and tag paths) and have not been measured again since.
