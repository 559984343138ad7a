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
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the encoder arbiter and the decoder job queue |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, in Verilator over the tests of both builds |
| `make dec-planted-saturation BUILD=small` | a deliberate test bug on a copy of the tree, caught by the decoder state check |
| `make pnr BUILD=small` | synthesis, layout and equivalence of the small build, unit by unit |
| `make gate BUILD=small` | the synthesized small build from unknown state through reset, then `tb_smoke` |
| `make synth BUILD=large` | synthesis of the whole large build at the ASAP7 slow corner |
| `make sim TEST=range\|acq\|fer\|throughput ...` | measurement runs of the top-level testbench (`dv/tb/sim.mk`) |

`.ci/run` runs the tables check, lint, both regressions, elab, the proofs, the
mutants and the coverage run. The whole small build synthesizes to about 120,000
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
regressions with the bit-exact model checks of the encoder, demapper and
decoder (the decoder's posterior and check messages included). The figures
below were measured on the RTL as committed, unless the row says otherwise.

| quantity | target | measured | make target |
|---|---|---|---|
| decoder cycles per iteration, large / small | about 100 / 340 | 89 / 331 | `make test` (`dec_rate`) |
| decoder cycles per frame at 16 iterations, large / small | 2,115 / 8,460 | 1,696 / 5,568 | `make test` (`dec_rate`) |
| four ports back to back, 16 iterations, 2,000 frames | no drop | 1,997 of 2,000 packets per port (the first three arrive before lock), no RX_OVERFLOW and no DEC_HOSTDROP | `make sim TEST=throughput BUILD=large JOBS=1` |
| every header on its programmed sample | every frame | 450 frames per build, every event phase against the strobe, all on their samples | `make test` (`tb_launch_sweep`) |
| first good frame within eight frames at +1% / -1%, 6 dB, OQPSK | 95% of 200 | 99.0% / 99.0% (most at frame 5, since the lock waits for settled loops) | `make sim BUILD=large TEST=acq FOFF=0.01 SEEDS=200` (and `FOFF=-0.01`) |
| timestamp bias / RMS at 8 dB, -200 to +200 ppm, 20 random delays each, four ports | 1% / 3% of a symbol | 0.07% / 1.80% over 5,528 stamps; worst port and ppm value 0.31% / 2.51% | `make sim BUILD=large TEST=range EBN0=8 PPM=-200,-180,0,200 SEEDS=20` |
| FER 1e-2 against the model with ideal sync, small build | within 0.3 dB | missed: 1e-2 at 4.72 dB against the model's 3.86 dB, a gap of 0.87 dB | `make sim TEST=fer EBN0=3.5:0.25:5.5` |
| clock, whole large build, synthesis estimate | 600 MHz | missed by 191 ps, 343,049 cells (best figure, on earlier RTL: met with 0 ps to spare) | `make synth BUILD=large` |
| clock, every unit after layout, slow and fast corners | no negative slack | met; worst setup 21.2 ps (`cvt_ffc`, slow), worst hold 8.0 ps (`cvt_regs`, fast); every net routed, no router violation | `make pnr BUILD=small` |
| routed units proved equal to the RTL | 12 | 12 (the coarse frequency unit in five proofs, one of them with unknown RTL values free) | `make pnr BUILD=small` |
| gate level, small build | known control outputs after reset, one test | 1,608 reset checks and `tb_smoke` pass | `make gate BUILD=small` |
| line / branch coverage, test plan's cover points | 90% / 90%, every bin | 98.3% / 99.0%, every bin hit (launch tests swept to F = 4 under coverage) | `make coverage` |

## Release

This is not release 1.0. A 180 degree carrier slip within the first symbols of
a frame that is followed by two or more missing headers still delivers the
complement of the payload with SYN_OK. That includes the last frame of every
stream, which no header follows, so it is data corruption in normal use
(`tb_rec_slip_last_frame`). A frame before one missing header is now held for
the next header and caught. Closing the rest needs evidence from inside the
frame, such as a slip detector on the phase loop, or a header sent after the
last frame of a stream. The receiver's FER also misses its target by about
1 dB, and the whole large build misses the clock in the synthesis estimate.
The known issues of `doc/verification.rst` list these and the rest.
